// Gain and normalization lane

module um_pe_post
  import um_pkg::*;
#(
    parameter int unsigned WIDTH = FIX_W,
    parameter bit          GAIN  = 1'b1
) (
    input  logic                          clk_i,
    input  logic signed [WIDTH-1:0]       value_i,
    input  logic signed [WIDTH-1:0]       extra_i,
    input  logic        [      1:0][24:0] coef_i,
    input  logic                          sum_i,
    input  logic signed [     11:0]       ref_i,
    input  logic                          zero_i,
    input  logic                          copy_i,
    input  logic                          copy_sign_i,
    output um_flt_t                       result_o
);

  logic [WIDTH-1:0] magnitude;
  logic             negative;

  um_pe_gain #(
      .WIDTH(WIDTH),
      .GAIN (GAIN)
  ) u_gain (
      .clk_i      (clk_i),
      .value_i    (value_i),
      .extra_i    (extra_i),
      .coef_i     (coef_i),
      .sum_i      (sum_i),
      .magnitude_o(magnitude),
      .negative_o (negative)
  );

  // Delay exponent and flags
  logic signed [11:0] ref_q       [2];
  logic        [ 1:0] zero_q;
  logic        [ 1:0] copy_q;
  logic        [ 1:0] copy_sign_q;

  always_ff @(posedge clk_i) begin
    ref_q[0]    <= ref_i;
    ref_q[1]    <= ref_q[0];
    zero_q      <= {zero_q[0], zero_i};
    copy_q      <= {copy_q[0], copy_i};
    copy_sign_q <= {copy_sign_q[0], copy_sign_i};
  end

  um_pe_norm #(
      .WIDTH(WIDTH)
  ) u_norm (
      .clk_i      (clk_i),
      .magnitude_i(magnitude),
      .negative_i (copy_q[1] ? copy_sign_q[1] : negative),
      .ref_i      (ref_q[1]),
      .zero_i     (zero_q[1]),
      .copy_i     (copy_q[1]),
      .result_o   (result_o)
  );

endmodule
