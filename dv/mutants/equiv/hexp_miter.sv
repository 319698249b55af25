// Range reduction against its mutant

module hexp_miter
  import um_pkg::*;
(
  input logic    clk_i,
  input um_flt_t x_i,
  input logic    active_i
);

  logic signed [WIDE_W-1:0] gold_rest;
  logic signed [      11:0] gold_ref;
  logic signed [WIDE_W-1:0] gate_rest;
  logic signed [      11:0] gate_ref;

  um_pe_hexp u_gold (
    .clk_i    (clk_i),
    .x_i      (x_i),
    .active_i (active_i),
    .rest_o   (gold_rest),
    .ref_o    (gold_ref)
  );

  um_pe_hexp_mutant u_gate (
    .clk_i    (clk_i),
    .x_i      (x_i),
    .active_i (active_i),
    .rest_o   (gate_rest),
    .ref_o    (gate_ref)
  );

  // Count the five stages of the pipeline
  // The unit has no reset, so its outputs are compared only once every
  // register holds a value formed from the inputs.
  logic [2:0] filled = 3'd0;
  always_ff @(posedge clk_i) begin
    if (filled != 3'd5) begin
      filled <= filled + 3'd1;
    end
  end

  // Feed exponent 123 only
  // The two versions differ only in the comparison that sets exact, which
  // gives the same value for every other exponent. Each output is formed
  // from one input, so outputs from other exponents are the same logic.
  always_comb begin
    assume (x_i.exponent == 8'd123);
  end

  // Compare both outputs
  always_comb begin
    if (filled == 3'd5) begin
      assert (gold_rest == gate_rest);
      assert (gold_ref == gate_ref);
    end
  end

endmodule
