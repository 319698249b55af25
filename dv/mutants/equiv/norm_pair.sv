// Normalizer at both widths in use

module norm_pair
  import um_pkg::*;
(
  input  logic                      clk_i,
  input  logic [FIX_W-1:0]          fix_magnitude_i,
  input  logic [WIDE_W-1:0]         wide_magnitude_i,
  input  logic [1:0]                negative_i,
  input  logic signed [1:0][11:0]   ref_i,
  input  logic [1:0]                zero_i,
  input  logic [1:0]                copy_i,
  output um_flt_t [1:0]             result_o
);

  um_pe_norm #(
    .WIDTH (FIX_W)
  ) u_fix (
    .clk_i       (clk_i),
    .magnitude_i (fix_magnitude_i),
    .negative_i  (negative_i[0]),
    .ref_i       (ref_i[0]),
    .zero_i      (zero_i[0]),
    .copy_i      (copy_i[0]),
    .result_o    (result_o[0])
  );

  um_pe_norm #(
    .WIDTH (WIDE_W)
  ) u_wide (
    .clk_i       (clk_i),
    .magnitude_i (wide_magnitude_i),
    .negative_i  (negative_i[1]),
    .ref_i       (ref_i[1]),
    .zero_i      (zero_i[1]),
    .copy_i      (copy_i[1]),
    .result_o    (result_o[1])
  );

endmodule
