// Input conversion to the staging float

module um_ld_cvt
  import um_pkg::*;
#(
    localparam int unsigned PARTS  = 2 * 8,
    localparam int unsigned PART_W = 29
) (
    input logic clk_i,
    input logic rst_ni,

    // Beat, three cycles ahead of its parts
    input logic             valid_i,
    input um_in_fmt_e       fmt_i,
    input logic       [7:0] block_exp_i,
    input um_beat_t         data_i,

    // Parts in address order, with the non-finite flag of each
    output logic [PARTS-1:0][PART_W-1:0] part_o,
    output logic [PARTS-1:0]             nonfinite_o
);

  `include "um_assert.svh"

  // Staging part: nonzero flag, sign, 9-bit signed exponent, 18-bit fraction.
  // The exponent is kept wide because a fixed-point input with a small block
  // exponent converts below 1, and only normalization may flush it.
  typedef struct packed {
    logic                  nonzero;
    logic                  sign;
    logic signed [8:0]     exponent;
    logic [FLT_FRAC_W-1:0] fraction;
  } stage_part_t;

  localparam int unsigned HALVES = PARTS;
  localparam int unsigned SINGLES = PARTS / 2;

  // First stage, 16-bit parts
  logic        [ HALVES-1:0]       h1_direct_q;
  logic        [ HALVES-1:0]       h1_sign_q;
  logic        [ HALVES-1:0]       h1_nonfinite_q;
  logic        [ HALVES-1:0][15:0] h1_mag_q;
  logic        [ HALVES-1:0][ 8:0] h1_offset_q;
  logic        [ HALVES-1:0][ 8:0] h1_dexp_q;
  logic        [ HALVES-1:0][ 9:0] h1_dfrac_q;

  // Second stage, 16-bit parts
  logic        [ HALVES-1:0]       h2_direct_q;
  logic        [ HALVES-1:0]       h2_sign_q;
  logic        [ HALVES-1:0]       h2_nonfinite_q;
  logic        [ HALVES-1:0][15:0] h2_mag_q;
  logic        [ HALVES-1:0][ 3:0] h2_lz_q;
  logic        [ HALVES-1:0][ 8:0] h2_offset_q;
  logic        [ HALVES-1:0][ 8:0] h2_dexp_q;
  logic        [ HALVES-1:0][ 9:0] h2_dfrac_q;

  // Binary32 parts
  logic        [SINGLES-1:0]       s1_sign_q;
  logic        [SINGLES-1:0]       s1_zero_q;
  logic        [SINGLES-1:0]       s1_nonfinite_q;
  logic        [SINGLES-1:0][ 7:0] s1_exp_q;
  logic        [SINGLES-1:0][18:0] s1_round_q;
  stage_part_t [SINGLES-1:0]       s2_part_q;
  logic        [SINGLES-1:0]       s2_nonfinite_q;

  um_in_fmt_e                      fmt1_q;
  um_in_fmt_e                      fmt2_q;

  function automatic logic [3:0] leading_zeros(input logic [15:0] value);
    logic [3:0] count;
    count = 4'd15;
    for (int i = 0; i < 16; i++) begin
      if (value[i]) begin
        count = 4'(15 - i);
      end
    end
    return count;
  endfunction

  // Classify and take magnitudes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fmt1_q <= IN_B16;
      h1_direct_q <= '0;
      h1_sign_q <= '0;
      h1_nonfinite_q <= '0;
      h1_mag_q <= '0;
      h1_offset_q <= '0;
      h1_dexp_q <= '0;
      h1_dfrac_q <= '0;
      s1_sign_q <= '0;
      s1_zero_q <= '0;
      s1_nonfinite_q <= '0;
      s1_exp_q <= '0;
      s1_round_q <= '0;
    end else if (valid_i) begin
      fmt1_q <= fmt_i;
      for (int p = 0; p < HALVES; p++) begin
        logic [15:0] raw;
        logic [ 4:0] e16;
        raw = data_i[16*p+:16];
        e16 = raw[14:10];
        h1_sign_q[p] <= raw[15];
        if (fmt_i == IN_FIXED) begin
          h1_direct_q[p] <= 1'b0;
          h1_nonfinite_q[p] <= 1'b0;
          h1_mag_q[p] <= raw[15] ? 16'(~raw + 16'd1) : raw;
          h1_offset_q[p] <= 9'($signed(block_exp_i)) + 9'sd112;
        end else begin
          h1_direct_q[p] <= (e16 != 5'd0);
          h1_nonfinite_q[p] <= (e16 == 5'd31);
          h1_mag_q[p] <= {6'd0, raw[9:0]};
          h1_offset_q[p] <= 9'd103;
        end
        h1_dexp_q[p]  <= {4'd0, e16} + 9'd112;
        h1_dfrac_q[p] <= raw[9:0];
      end
      for (int p = 0; p < SINGLES; p++) begin
        logic [31:0] raw;
        logic        round_up;
        raw = data_i[32*p+:32];
        round_up = raw[4] && (raw[5] || (raw[3:0] != 4'd0));
        s1_sign_q[p] <= raw[31];
        s1_exp_q[p] <= raw[30:23];
        s1_zero_q[p] <= (raw[30:23] == 8'd0);
        s1_nonfinite_q[p] <= (raw[30:23] == 8'hff);
        s1_round_q[p] <= {1'b0, raw[22:5]} + 19'(round_up);
      end
    end
  end

  // Count leading zeros and apply the rounding carry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fmt2_q <= IN_B16;
      h2_direct_q <= '0;
      h2_sign_q <= '0;
      h2_nonfinite_q <= '0;
      h2_mag_q <= '0;
      h2_lz_q <= '0;
      h2_offset_q <= '0;
      h2_dexp_q <= '0;
      h2_dfrac_q <= '0;
      s2_part_q <= '0;
      s2_nonfinite_q <= '0;
    end else begin
      fmt2_q <= fmt1_q;
      h2_direct_q <= h1_direct_q;
      h2_sign_q <= h1_sign_q;
      h2_nonfinite_q <= h1_nonfinite_q;
      h2_mag_q <= h1_mag_q;
      h2_offset_q <= h1_offset_q;
      h2_dexp_q <= h1_dexp_q;
      h2_dfrac_q <= h1_dfrac_q;
      for (int p = 0; p < HALVES; p++) begin
        h2_lz_q[p] <= leading_zeros(h1_mag_q[p]);
      end
      for (int p = 0; p < SINGLES; p++) begin
        s2_nonfinite_q[p] <= s1_nonfinite_q[p];
        if (s1_zero_q[p] || s1_nonfinite_q[p]) begin
          s2_part_q[p] <= '0;
        end else begin
          s2_part_q[p].nonzero <= 1'b1;
          s2_part_q[p].sign <= s1_sign_q[p];
          s2_part_q[p].exponent <= $signed({1'b0, s1_exp_q[p]}) + 9'($unsigned(s1_round_q[p][18]));
          s2_part_q[p].fraction <= s1_round_q[p][17:0];
        end
      end
    end
  end

  // Normalize and select the format
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_o <= '0;
      nonfinite_o <= '0;
    end else begin
      for (int p = 0; p < PARTS; p++) begin
        stage_part_t half;
        logic [15:0] shifted;
        shifted = h2_mag_q[p] << h2_lz_q[p];
        half = '0;
        if (h2_nonfinite_q[p]) begin
          half = '0;
        end else if (h2_direct_q[p]) begin
          half.nonzero = 1'b1;
          half.sign = h2_sign_q[p];
          half.exponent = h2_dexp_q[p];
          half.fraction = {h2_dfrac_q[p], 8'd0};
        end else if (shifted[15]) begin
          half.nonzero = 1'b1;
          half.sign = h2_sign_q[p];
          half.exponent = h2_offset_q[p] + {5'd0, ~h2_lz_q[p]};
          half.fraction = {shifted[14:0], 3'd0};
        end

        if (fmt2_q == IN_B32) begin
          part_o[p] <= (p < SINGLES) ? s2_part_q[p%SINGLES] : '0;
          nonfinite_o[p] <= (p < SINGLES) ? s2_nonfinite_q[p%SINGLES] : 1'b0;
        end else begin
          part_o[p] <= half;
          nonfinite_o[p] <= h2_nonfinite_q[p];
        end
      end
    end
  end

  `UM_ASSERT(cvt_fmt_legal, valid_i |-> fmt_i != um_in_fmt_e'(2'd3))

endmodule
