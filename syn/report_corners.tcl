# Slack at each corner

# Record setup and hold slack per corner for the layout check
# The stage prefix (finish__) is added by the metrics writer.
foreach corner {WC BC} {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts "corner $corner: setup worst slack $setup, hold worst slack $hold"
  utl::metric_float "timing__setup__ws__corner:$corner" $setup
  utl::metric_float "timing__hold__ws__corner:$corner" $hold
}
