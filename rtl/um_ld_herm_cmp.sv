// Exact difference test against a power of two

module um_ld_herm_cmp
  import um_pkg::*;
#(
    localparam int unsigned MAG_W   = FLT_FRAC_W + 1,
    localparam int unsigned ALIGN_W = MAG_W + 2,
    localparam int unsigned SUM_W   = ALIGN_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Operands as sign, exponent and significand (zero has exponent 0)
    input logic                 valid_i,
    input logic                 a_sign_i,
    input logic [FLT_EXP_W-1:0] a_exp_i,
    input logic [    MAG_W-1:0] a_mag_i,
    input logic                 b_sign_i,
    input logic [FLT_EXP_W-1:0] b_exp_i,
    input logic [    MAG_W-1:0] b_mag_i,
    input logic [FLT_EXP_W-1:0] limit_exp_i,

    // |a - b| > 2^(limit_exp - 127), four cycles later
    output logic valid_o,
    output logic over_o
);

  // Order the operands by exponent
  logic                        s1_valid_q;
  logic                        s1_sub_q;
  logic        [    MAG_W-1:0] s1_big_q;
  logic        [    MAG_W-1:0] s1_small_q;
  logic        [FLT_EXP_W-1:0] s1_shift_q;
  logic signed [          9:0] s1_limit_q;

  // Align the smaller one, keeping a sticky bit
  logic                        s2_valid_q;
  logic                        s2_sub_q;
  logic        [  ALIGN_W-1:0] s2_big_q;
  logic        [  ALIGN_W-1:0] s2_small_q;
  logic                        s2_sticky_q;
  logic signed [          9:0] s2_limit_q;

  // Magnitude of the sum or difference
  logic                        s3_valid_q;
  logic                        s3_sub_q;
  logic        [    SUM_W-1:0] s3_mag_q;
  logic                        s3_sticky_q;
  logic signed [          9:0] s3_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_sub_q   <= 1'b0;
      s1_big_q   <= '0;
      s1_small_q <= '0;
      s1_shift_q <= '0;
      s1_limit_q <= '0;
    end else begin
      logic a_big;
      a_big = (a_exp_i >= b_exp_i);
      s1_valid_q <= valid_i;
      s1_sub_q <= (a_sign_i == b_sign_i);
      s1_big_q <= a_big ? a_mag_i : b_mag_i;
      s1_small_q <= a_big ? b_mag_i : a_mag_i;
      s1_shift_q <= a_big ? (a_exp_i - b_exp_i) : (b_exp_i - a_exp_i);
      s1_limit_q <= a_big ? (10'(limit_exp_i) + 10'sd20 - 10'(a_exp_i))
                          : (10'(limit_exp_i) + 10'sd20 - 10'(b_exp_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_sub_q <= 1'b0;
      s2_big_q <= '0;
      s2_small_q <= '0;
      s2_sticky_q <= 1'b0;
      s2_limit_q <= '0;
    end else begin
      logic [ALIGN_W-1:0] aligned;
      logic [        4:0] shift;
      aligned = {s1_small_q, 2'b00};
      shift   = (s1_shift_q > 8'd31) ? 5'd31 : s1_shift_q[4:0];
      s2_valid_q <= s1_valid_q;
      s2_sub_q <= s1_sub_q;
      s2_big_q <= {s1_big_q, 2'b00};
      s2_small_q <= aligned >> shift;
      s2_sticky_q <= (aligned & ~({ALIGN_W{1'b1}} << shift)) != '0;
      s2_limit_q <= s1_limit_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_sub_q <= 1'b0;
      s3_mag_q <= '0;
      s3_sticky_q <= 1'b0;
      s3_limit_q <= '0;
    end else begin
      logic [SUM_W-1:0] forward;
      logic [SUM_W-1:0] backward;
      forward  = SUM_W'(s2_big_q) - SUM_W'(s2_small_q);
      backward = SUM_W'(s2_small_q) - SUM_W'(s2_big_q);
      s3_valid_q <= s2_valid_q;
      s3_sub_q   <= s2_sub_q;
      if (!s2_sub_q) begin
        s3_mag_q <= SUM_W'(s2_big_q) + SUM_W'(s2_small_q);
      end else begin
        s3_mag_q <= forward[SUM_W-1] ? backward : forward;
      end
      s3_sticky_q <= s2_sticky_q;
      s3_limit_q  <= s2_limit_q;
    end
  end

  // A truncated subtrahend makes the true difference slightly smaller, and a
  // truncated addend slightly larger, than the magnitude computed here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      over_o  <= 1'b0;
    end else begin
      logic [SUM_W-1:0] limit;
      limit = SUM_W'(1) << s3_limit_q[4:0];
      valid_o <= s3_valid_q;
      if (s3_limit_q < 0) begin
        over_o <= (s3_mag_q != '0);
      end else if (s3_limit_q >= 10'sd22) begin
        over_o <= 1'b0;
      end else if (s3_sub_q) begin
        over_o <= (s3_mag_q > limit);
      end else begin
        over_o <= (s3_mag_q > limit) || (s3_mag_q == limit && s3_sticky_q);
      end
    end
  end

endmodule
