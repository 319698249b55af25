// CORDIC micro-rotation stage

module um_pe_rot_stage
  import um_pkg::*;
#(
    parameter int unsigned STAGE      = 0,
    parameter bit          HYPERBOLIC = 1'b1,
    parameter int unsigned ANGLE_W    = WIDE_W,
    parameter bit          PRESHIFTED = 1'b0
) (
    input  logic                      clk_i,
    input  um_fix_t                   x_i,
    input  um_fix_t                   y_i,
    input  logic signed [ANGLE_W-1:0] z_i,
    input  logic                      dir_i,
    input  logic                      angle_dir_i,
    input  logic        [        1:0] hyp_i,
    input  logic                      double_i,
    input  logic                      hold_i,
    input  um_fix_t                   term_x_i,
    input  um_fix_t                   term_y_i,
    input  logic        [        1:0] term_round_i,
    output um_fix_t                   x_o,
    output um_fix_t                   y_o,
    output logic signed [ANGLE_W-1:0] z_o
);

  // Define shifts and angle tables
  localparam int unsigned HYP_SHIFT[CORDIC_ITERS] = '{
      1,
      2,
      3,
      4,
      4,
      5,
      6,
      7,
      8,
      9,
      10,
      11,
      12,
      13,
      13,
      14,
      15,
      16,
      17,
      18
  };
  localparam int unsigned ATAN[CORDIC_ITERS] = '{
      3294199,
      1944679,
      1027515,
      521583,
      261803,
      131029,
      65531,
      32767,
      16384,
      8192,
      4096,
      2048,
      1024,
      512,
      256,
      128,
      64,
      32,
      16,
      8
  };
  localparam int unsigned ATANH[CORDIC_ITERS] = '{
      2303957,
      1071279,
      527045,
      262486,
      262486,
      131115,
      65541,
      32769,
      16384,
      8192,
      4096,
      2048,
      1024,
      512,
      512,
      256,
      128,
      64,
      32,
      16
  };

  localparam int unsigned CIRC_SHIFT = STAGE;
  localparam int unsigned HYP_SHIFT_J = HYP_SHIFT[STAGE];

  // Shift terms, keep rounding bits
  um_fix_t shift_x;
  um_fix_t shift_y;
  logic    round_x;
  logic    round_y;

  um_fix_t circ_x;
  um_fix_t circ_y;
  logic    circ_round_x;
  logic    circ_round_y;

  assign circ_x = x_i >>> CIRC_SHIFT;
  assign circ_y = y_i >>> CIRC_SHIFT;
  if (CIRC_SHIFT == 0) begin : g_circ_exact
    assign circ_round_x = 1'b0;
    assign circ_round_y = 1'b0;
  end else begin : g_circ_round
    assign circ_round_x = x_i[CIRC_SHIFT-1];
    assign circ_round_y = y_i[CIRC_SHIFT-1];
  end

  // Split the mode select between the two updates to halve its load
  logic hyp_for_x;
  logic hyp_for_y;

  assign hyp_for_x = HYPERBOLIC && hyp_i[0];
  assign hyp_for_y = HYPERBOLIC && hyp_i[1];

  if (PRESHIFTED) begin : g_preshifted
    // Take the shifted terms from the previous stage, which chose the shift
    assign shift_x = term_x_i;
    assign shift_y = term_y_i;
    assign round_x = term_round_i[0];
    assign round_y = term_round_i[1];

    logic [2*FIX_W+1:0] unused_circ;

    assign unused_circ = {circ_x, circ_y, circ_round_x, circ_round_y};
  end else if (HYPERBOLIC) begin : g_hyp
    assign shift_x = hyp_for_y ? (x_i >>> HYP_SHIFT_J) : circ_x;
    assign shift_y = hyp_for_x ? (y_i >>> HYP_SHIFT_J) : circ_y;
    assign round_x = hyp_for_y ? x_i[HYP_SHIFT_J-1] : circ_round_x;
    assign round_y = hyp_for_x ? y_i[HYP_SHIFT_J-1] : circ_round_y;
  end else begin : g_circ
    assign shift_x = circ_x;
    assign shift_y = circ_y;
    assign round_x = circ_round_x;
    assign round_y = circ_round_y;
  end

  if (!PRESHIFTED) begin : g_no_terms
    logic [2*FIX_W+1:0] unused_terms;

    assign unused_terms = {term_x_i, term_y_i, term_round_i};
  end

  // Add with rounding bit as carry-in
  logic    sub_x;
  logic    sub_y;
  um_fix_t next_x;
  um_fix_t next_y;

  assign sub_x  = hyp_for_x ? dir_i : !dir_i;
  assign sub_y  = dir_i;

  assign next_x = x_i + (sub_x ? ~shift_y : shift_y) + FIX_W'(sub_x ^ round_y);
  assign next_y = y_i + (sub_y ? ~shift_x : shift_x) + FIX_W'(sub_y ^ round_x);

  // Pick signed angle step
  // The angle takes its own direction, so a late lockstep bit never reaches
  // the angle adder of a rotation whose angle is discarded.
  logic [ANGLE_W-1:0] step;

  always_comb begin
    if (hyp_for_y && double_i) begin
      step = angle_dir_i ? ANGLE_W'(2 * ATANH[STAGE]) : ANGLE_W'(-2 * int'(ATANH[STAGE]));
    end else if (hyp_for_y) begin
      step = angle_dir_i ? ANGLE_W'(ATANH[STAGE]) : ANGLE_W'(-int'(ATANH[STAGE]));
    end else begin
      step = angle_dir_i ? ANGLE_W'(ATAN[STAGE]) : ANGLE_W'(-int'(ATAN[STAGE]));
    end
  end

  always_ff @(posedge clk_i) begin
    x_o <= hold_i ? x_i : next_x;
    y_o <= hold_i ? y_i : next_y;
    z_o <= hold_i ? z_i : z_i + step;
  end

endmodule
