// EVD deflation test of one off-diagonal element

module um_evd_defl
  import um_pkg::*;
  import um_evd_pkg::*;
(
    input logic clk_i,

    // Operands, four cycles ahead of the results
    input um_flt_t    a_i,
    input um_flt_t    b_i,
    input um_flt_t    e_i,
    input logic [5:0] shift_i,

    // e is not zero, e deflates, and a < b as signed values
    output logic nonzero_o,
    output logic deflate_o,
    output logic rising_o
);

  localparam int unsigned KEY_W = FLT_W - 1;
  localparam int unsigned GAP_W = FLT_EXP_W + 1;
  localparam int unsigned REACH_W = FLT_EXP_W + 1;
  localparam int unsigned EXCESS_W = FLT_EXP_W + 2;
  localparam int unsigned SUM_W = EVD_SIG_W + 1;

  // Order the exponents and compare the signed values
  logic [    GAP_W-1:0] a_over_b;
  logic [FLT_EXP_W-1:0] b_over_a;
  logic                 a_top;
  logic [    KEY_W-1:0] key_a;
  logic [    KEY_W-1:0] key_b;
  logic                 neg_a;
  logic                 neg_b;
  logic                 rising;
  logic [EVD_SIG_W-1:0] sig_a;
  logic [EVD_SIG_W-1:0] sig_b;

  assign sig_a    = evd_significand(a_i.exponent, a_i.fraction);
  assign sig_b    = evd_significand(b_i.exponent, b_i.fraction);
  assign a_over_b = {1'b0, a_i.exponent} - {1'b0, b_i.exponent};
  assign b_over_a = b_i.exponent - a_i.exponent;
  assign a_top    = !a_over_b[GAP_W-1];
  assign key_a    = (a_i.exponent == '0) ? '0 : {a_i.exponent, a_i.fraction};
  assign key_b    = (b_i.exponent == '0) ? '0 : {b_i.exponent, b_i.fraction};
  assign neg_a    = a_i.sign && a_i.exponent != '0;
  assign neg_b    = b_i.sign && b_i.exponent != '0;

  always_comb begin
    case ({
      neg_a, neg_b
    })
      2'b00:   rising = key_a < key_b;
      2'b10:   rising = 1'b1;
      2'b01:   rising = 1'b0;
      default: rising = key_b < key_a;
    endcase
  end

  logic [FLT_EXP_W-1:0] top_q1;
  logic [EVD_SIG_W-1:0] big_q1;
  logic [EVD_SIG_W-1:0] small_q1;
  logic [FLT_EXP_W-1:0] gap_q1;
  logic [  REACH_W-1:0] reach_q1;
  logic [EVD_SIG_W-1:0] sig_e_q1;
  logic                 nonzero_q1;
  logic                 tiny_q1;
  logic                 rising_q1;

  always_ff @(posedge clk_i) begin
    top_q1     <= a_top ? a_i.exponent : b_i.exponent;
    big_q1     <= a_top ? sig_a : sig_b;
    small_q1   <= a_top ? sig_b : sig_a;
    gap_q1     <= a_top ? a_over_b[FLT_EXP_W-1:0] : b_over_a;
    reach_q1   <= REACH_W'(e_i.exponent) + REACH_W'(shift_i);
    sig_e_q1   <= evd_significand(e_i.exponent, e_i.fraction);
    nonzero_q1 <= e_i != '0;
    tiny_q1    <= e_i.exponent == '0;
    rising_q1  <= rising;
  end

  // Align the smaller magnitude and find g = x_e + d - E
  logic [EVD_SIG_W-1:0] aligned;
  logic [ EXCESS_W-1:0] excess;

  // A gap of 19 or more leaves nothing, so only five shift bits are used
  assign aligned = (gap_q1[FLT_EXP_W-1:5] != '0) ? '0 : small_q1 >> gap_q1[4:0];
  assign excess  = EXCESS_W'(reach_q1) - EXCESS_W'(top_q1);

  logic [EVD_SIG_W-1:0] big_q2;
  logic [EVD_SIG_W-1:0] aligned_q2;
  logic [ EXCESS_W-1:0] excess_q2;
  logic [EVD_SIG_W-1:0] sig_e_q2;
  logic                 nonzero_q2;
  logic                 tiny_q2;
  logic                 empty_q2;
  logic                 rising_q2;

  always_ff @(posedge clk_i) begin
    big_q2     <= big_q1;
    aligned_q2 <= aligned;
    excess_q2  <= excess;
    sig_e_q2   <= sig_e_q1;
    nonzero_q2 <= nonzero_q1;
    tiny_q2    <= tiny_q1;
    empty_q2   <= top_q1 == '0;
    rising_q2  <= rising_q1;
  end

  // Sum the magnitudes and sort g
  logic [    SUM_W-1:0] sum_q3;
  logic                 below_q3;
  logic                 level_q3;
  logic                 above_q3;
  logic [EVD_SIG_W-1:0] sig_e_q3;
  logic                 nonzero_q3;
  logic                 tiny_q3;
  logic                 empty_q3;
  logic                 rising_q3;

  always_ff @(posedge clk_i) begin
    sum_q3     <= SUM_W'(big_q2) + SUM_W'(aligned_q2);
    below_q3   <= excess_q2[EXCESS_W-1];
    level_q3   <= excess_q2 == '0;
    above_q3   <= excess_q2 == EXCESS_W'(1);
    sig_e_q3   <= sig_e_q2;
    nonzero_q3 <= nonzero_q2;
    tiny_q3    <= tiny_q2;
    empty_q3   <= empty_q2;
    rising_q3  <= rising_q2;
  end

  // Compare M_e, doubled when g = 1, with the sum
  logic [SUM_W-1:0] scaled;
  logic             fits;

  assign scaled = above_q3 ? {sig_e_q3, 1'b0} : {1'b0, sig_e_q3};
  assign fits   = scaled <= sum_q3;

  always_ff @(posedge clk_i) begin
    nonzero_o <= nonzero_q3;
    deflate_o <= tiny_q3 || (!empty_q3 && (below_q3 || ((level_q3 || above_q3) && fits)));
    rising_o  <= rising_q3;
  end

endmodule
