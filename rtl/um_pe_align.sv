// Operand alignment

module um_pe_align
  import um_pkg::*;
(
    input  logic          clk_i,
    input  um_flt_t       x_i,
    input  um_flt_t       y_i,
    input  logic          copy_i,
    input  logic          quad_i,
    output um_fix_t       x_o,
    output um_fix_t       y_o,
    output um_fix_t       neg_x_o,
    output um_fix_t       neg_y_o,
    output logic    [7:0] ref_x_o,
    output logic    [7:0] ref_y_o,
    output logic          zero_o
);

  localparam int unsigned SIG_W = FLT_FRAC_W + 1;
  localparam int unsigned SHIFTED_W = SIG_W + 5;

  // Find reference exponent and shifts
  logic [SIG_W-1:0] sig_x;
  logic [SIG_W-1:0] sig_y;
  logic [      8:0] diff_xy;
  logic [      7:0] diff_yx;
  logic [      7:0] dist_x;
  logic [      7:0] dist_y;
  logic [      7:0] ref_max;

  assign sig_x   = (x_i.exponent != '0 || copy_i) ? {x_i.exponent != '0, x_i.fraction} : '0;
  assign sig_y   = (y_i.exponent != '0 || copy_i) ? {y_i.exponent != '0, y_i.fraction} : '0;
  assign diff_xy = {1'b0, x_i.exponent} - {1'b0, y_i.exponent};
  assign diff_yx = y_i.exponent - x_i.exponent;

  always_comb begin
    if (copy_i) begin
      dist_x = '0;
      dist_y = '0;
    end else if (diff_xy[8]) begin
      dist_x = diff_yx;
      dist_y = '0;
    end else begin
      dist_x = '0;
      dist_y = diff_xy[7:0];
    end
  end

  assign ref_max = diff_xy[8] ? y_i.exponent : x_i.exponent;

  logic [SIG_W-1:0] sig_x_q1;
  logic [SIG_W-1:0] sig_y_q1;
  logic [      7:0] dist_x_q1;
  logic [      7:0] dist_y_q1;
  logic             sign_x_q1;
  logic             sign_y_q1;
  logic [      7:0] ref_x_q1;
  logic [      7:0] ref_y_q1;
  logic             zero_q1;

  always_ff @(posedge clk_i) begin
    sig_x_q1  <= sig_x;
    sig_y_q1  <= sig_y;
    dist_x_q1 <= dist_x;
    dist_y_q1 <= dist_y;
    sign_x_q1 <= x_i.sign && !copy_i;
    sign_y_q1 <= y_i.sign && !copy_i;
    ref_x_q1  <= copy_i ? x_i.exponent : ref_max;
    ref_y_q1  <= copy_i ? y_i.exponent : ref_max;
    zero_q1   <= ref_max == '0;
  end

  // Shift right, keep rounding bit
  logic [SHIFTED_W-1:0] shifted_x;
  logic [SHIFTED_W-1:0] shifted_y;

  assign shifted_x = (dist_x_q1 >= 8'(SHIFTED_W)) ? '0 : ({sig_x_q1, 5'b0} >> dist_x_q1);
  assign shifted_y = (dist_y_q1 >= 8'(SHIFTED_W)) ? '0 : ({sig_y_q1, 5'b0} >> dist_y_q1);

  logic [SHIFTED_W-1:0] shifted_x_q2;
  logic [SHIFTED_W-1:0] shifted_y_q2;
  logic                 sign_x_q2;
  logic                 sign_y_q2;
  logic [          7:0] ref_x_q2;
  logic [          7:0] ref_y_q2;
  logic                 zero_q2;

  always_ff @(posedge clk_i) begin
    shifted_x_q2 <= shifted_x;
    shifted_y_q2 <= shifted_y;
    sign_x_q2    <= sign_x_q1;
    sign_y_q2    <= sign_y_q1;
    ref_x_q2     <= ref_x_q1;
    ref_y_q2     <= ref_y_q1;
    zero_q2      <= zero_q1;
  end

  // Round, then apply sign and quadrant
  // Negating before the halving add folds the rounding and the negation into
  // one increment: -((T + 1) >> 1) equals (~T + 1) >>> 1. The negated pair
  // is formed the same way, so it is exactly the negation of the result.
  logic [FIX_W-1:0] wide_x;
  logic [FIX_W-1:0] wide_y;
  logic             flip_x;
  logic             flip_y;
  logic [FIX_W-1:0] sum_x;
  logic [FIX_W-1:0] sum_y;
  logic [FIX_W-1:0] neg_sum_x;
  logic [FIX_W-1:0] neg_sum_y;

  assign wide_x    = FIX_W'(shifted_x_q2);
  assign wide_y    = FIX_W'(shifted_y_q2);
  assign flip_x    = sign_x_q2 ^ quad_i;
  assign flip_y    = sign_y_q2 ^ quad_i;
  assign sum_x     = (flip_x ? ~wide_x : wide_x) + FIX_W'(1);
  assign sum_y     = (flip_y ? ~wide_y : wide_y) + FIX_W'(1);
  assign neg_sum_x = (flip_x ? wide_x : ~wide_x) + FIX_W'(1);
  assign neg_sum_y = (flip_y ? wide_y : ~wide_y) + FIX_W'(1);

  always_ff @(posedge clk_i) begin
    x_o     <= {sum_x[FIX_W-1], sum_x[FIX_W-1:1]};
    y_o     <= {sum_y[FIX_W-1], sum_y[FIX_W-1:1]};
    neg_x_o <= {neg_sum_x[FIX_W-1], neg_sum_x[FIX_W-1:1]};
    neg_y_o <= {neg_sum_y[FIX_W-1], neg_sum_y[FIX_W-1:1]};
    ref_x_o <= ref_x_q2;
    ref_y_o <= ref_y_q2;
    zero_o  <= zero_q2;
  end

endmodule
