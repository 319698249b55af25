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

  // Subtract exponents
  // Only the differences are formed here, so the ports see one subtract. The
  // shift side is known right after it and is registered in copies, one for
  // each use, since it selects whole words.
  logic [SIG_W-1:0] sig_x;
  logic [SIG_W-1:0] sig_y;
  logic [      8:0] diff_xy;
  logic [      7:0] diff_yx;

  assign sig_x   = (x_i.exponent != '0 || copy_i) ? {x_i.exponent != '0, x_i.fraction} : '0;
  assign sig_y   = (y_i.exponent != '0 || copy_i) ? {y_i.exponent != '0, y_i.fraction} : '0;
  assign diff_xy = {1'b0, x_i.exponent} - {1'b0, y_i.exponent};
  assign diff_yx = y_i.exponent - x_i.exponent;

  logic [SIG_W-1:0] sig_x_q1;
  logic [SIG_W-1:0] sig_y_q1;
  logic [      7:0] diff_xy_q1;
  logic [      7:0] diff_yx_q1;
  logic [      7:0] exp_x_q1;
  logic [      7:0] exp_y_q1;
  logic             sign_x_q1;
  logic             sign_y_q1;
  logic             zero_q1;
  logic [      1:0] shift_x_q1;
  logic [      1:0] shift_y_q1;

  always_ff @(posedge clk_i) begin
    sig_x_q1   <= sig_x;
    sig_y_q1   <= sig_y;
    diff_xy_q1 <= diff_xy[7:0];
    diff_yx_q1 <= diff_yx;
    exp_x_q1   <= x_i.exponent;
    exp_y_q1   <= y_i.exponent;
    sign_x_q1  <= x_i.sign && !copy_i;
    sign_y_q1  <= y_i.sign && !copy_i;
    zero_q1    <= x_i.exponent == '0 && y_i.exponent == '0;
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    shift_x_q1 <= {2{diff_xy[8] && !copy_i}};
    shift_y_q1 <= {2{!diff_xy[8] && !copy_i}};
  end

  // Shift the smaller operand right, keep rounding bit
  // The reference is the larger exponent, or each operand's own for COPY.
  logic [SHIFTED_W-1:0] shifted_x;
  logic [SHIFTED_W-1:0] shifted_y;
  logic [SHIFTED_W-1:0] down_x;
  logic [SHIFTED_W-1:0] down_y;

  assign down_x = (diff_yx_q1 >= 8'(SHIFTED_W)) ? '0 : ({sig_x_q1, 5'b0} >> diff_yx_q1);
  assign down_y = (diff_xy_q1 >= 8'(SHIFTED_W)) ? '0 : ({sig_y_q1, 5'b0} >> diff_xy_q1);
  assign shifted_x = shift_x_q1[0] ? down_x : {sig_x_q1, 5'b0};
  assign shifted_y = shift_y_q1[0] ? down_y : {sig_y_q1, 5'b0};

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
    ref_x_q2     <= shift_x_q1[1] ? exp_y_q1 : exp_x_q1;
    ref_y_q2     <= shift_y_q1[1] ? exp_x_q1 : exp_y_q1;
    zero_q2      <= zero_q1;
  end

  // Round, then apply sign and quadrant
  // Negating before the halving add folds the rounding and the negation into
  // one increment: -((T + 1) >> 1) equals (~T + 1) >>> 1. Both increments
  // are kept nets and the quadrant bit only picks one, because it arrives
  // late. The negated pair takes the other, so it is exactly the negation of
  // the result.
  logic [FIX_W-1:0] wide_x;
  logic [FIX_W-1:0] wide_y;
  logic             flip_x;
  logic             flip_y;
  logic [FIX_W-1:0] sum_x;
  logic [FIX_W-1:0] sum_y;
  logic [FIX_W-1:0] neg_sum_x;
  logic [FIX_W-1:0] neg_sum_y;

  (* keep *)logic [FIX_W-1:0] plain_x;
  (* keep *)logic [FIX_W-1:0] plain_y;
  (* keep *)logic [FIX_W-1:0] flipped_x;
  (* keep *)logic [FIX_W-1:0] flipped_y;

  assign wide_x    = FIX_W'(shifted_x_q2);
  assign wide_y    = FIX_W'(shifted_y_q2);
  assign plain_x   = wide_x + FIX_W'(1);
  assign plain_y   = wide_y + FIX_W'(1);
  assign flipped_x = ~wide_x + FIX_W'(1);
  assign flipped_y = ~wide_y + FIX_W'(1);
  assign flip_x    = sign_x_q2 ^ quad_i;
  assign flip_y    = sign_y_q2 ^ quad_i;
  assign sum_x     = flip_x ? flipped_x : plain_x;
  assign sum_y     = flip_y ? flipped_y : plain_y;
  assign neg_sum_x = flip_x ? plain_x : flipped_x;
  assign neg_sum_y = flip_y ? plain_y : flipped_y;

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
