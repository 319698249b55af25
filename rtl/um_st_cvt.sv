// Output float conversion

module um_st_cvt
  import um_pkg::*;
(
    input  logic               clk_i,
    input  um_flt_t            value_i,
    input  um_scale_t          scale_i,
    input  um_out_fmt_e        fmt_i,
    output logic        [31:0] data_o,
    output logic               saturated_o,
    output logic               underflow_o
);

  localparam int unsigned EXP_W = 11;
  localparam int unsigned HALF_W = 11;
  localparam logic signed [EXP_W-1:0] B16_REBIAS = EXP_W'(FLT_BIAS - 15);
  localparam logic signed [EXP_W-1:0] B32_EXP_MAX = EXP_W'(254);
  localparam logic signed [EXP_W-1:0] B16_EXP_MAX = EXP_W'(30);
  localparam logic signed [EXP_W-1:0] EXP_MIN = EXP_W'(1);
  localparam logic [30:0] B32_MAX = 31'h7F7FFFFF;
  localparam logic [14:0] B16_MAX = 15'h7BFF;

  logic                         round_up;

  logic                         s1_sign;
  logic                         s1_zero;
  logic signed [     EXP_W-1:0] s1_exp;
  logic        [    HALF_W-1:0] s1_half;
  logic        [FLT_FRAC_W-1:0] s1_frac;
  um_out_fmt_e                  s1_fmt;

  logic                         s2_sign;
  logic                         s2_zero;
  logic        [           7:0] s2_exp;
  logic signed [     EXP_W-1:0] s2_exp16;
  logic        [           9:0] s2_half;
  logic        [FLT_FRAC_W-1:0] s2_frac;
  logic                         s2_sat32;
  logic                         s2_unf32;
  um_out_fmt_e                  s2_fmt;

  logic                         sat16;
  logic                         unf16;
  logic        [          31:0] single;
  logic        [          15:0] half;

  // Round the fraction to 10 bits, ties to even
  assign round_up = value_i.fraction[7] && (value_i.fraction[8] || (value_i.fraction[6:0] != '0));

  // Add the scale and the rounding increment
  always_ff @(posedge clk_i) begin
    s1_sign <= value_i.sign;
    s1_zero <= value_i.exponent == '0;
    s1_exp  <= $signed({3'b000, value_i.exponent}) + $signed({scale_i[SCALE_W-1], scale_i});
    s1_half <= {1'b0, value_i.fraction[17:8]} + HALF_W'(round_up);
    s1_frac <= value_i.fraction;
    s1_fmt  <= fmt_i;
  end

  // Rebias for binary16 and range-check binary32
  always_ff @(posedge clk_i) begin
    s2_sign  <= s1_sign;
    s2_zero  <= s1_zero;
    s2_exp   <= s1_exp[7:0];
    s2_exp16 <= s1_exp - B16_REBIAS + $signed({10'd0, s1_half[HALF_W-1]});
    s2_half  <= s1_half[9:0];
    s2_frac  <= s1_frac;
    s2_sat32 <= s1_exp > B32_EXP_MAX;
    s2_unf32 <= s1_exp < EXP_MIN;
    s2_fmt   <= s1_fmt;
  end

  // Range-check binary16 and select
  assign sat16 = s2_exp16 > B16_EXP_MAX;
  assign unf16 = s2_exp16 < EXP_MIN;

  always_comb begin
    if (s2_zero) begin
      single = '0;
    end else if (s2_sat32) begin
      single = {s2_sign, B32_MAX};
    end else if (s2_unf32) begin
      single = {s2_sign, 31'd0};
    end else begin
      single = {s2_sign, s2_exp, s2_frac, 5'd0};
    end

    if (s2_zero) begin
      half = '0;
    end else if (sat16) begin
      half = {s2_sign, B16_MAX};
    end else if (unf16) begin
      half = {s2_sign, 15'd0};
    end else begin
      half = {s2_sign, s2_exp16[4:0], s2_half};
    end
  end

  assign data_o = (s2_fmt == OUT_B32) ? single : {16'd0, half};
  assign saturated_o = !s2_zero && ((s2_fmt == OUT_B32) ? s2_sat32 : sat16);
  assign underflow_o = !s2_zero && ((s2_fmt == OUT_B32) ? s2_unf32 : unf16);

endmodule
