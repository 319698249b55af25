// CORDIC micro-rotation stage

module um_pe_rot_stage
  import um_pkg::*;
#(
    parameter int          CIRC_SHIFT = 0,
    parameter int          ALT_SHIFT  = -1,
    parameter int          HYP_SHIFT  = -1,
    parameter int          CIRC_ANGLE = 0,
    parameter int          HYP_ANGLE  = 0,
    parameter int unsigned ANGLE_W    = WIDE_W,
    parameter bit          BOTH_SUMS  = 1'b0
) (
    input  logic                           clk_i,
    input  um_fix_t                        x_i,
    input  um_fix_t                        y_i,
    input  logic signed [ANGLE_W-1:0]      z_i,
    input  logic        [        3:0]      sub_i,
    input  logic                           angle_dir_i,
    input  logic        [        1:0][2:0] shift_x_sel_i,
    input  logic        [        1:0][2:0] shift_y_sel_i,
    input  logic        [        1:0][2:0] step_sel_i,
    input  logic        [        4:0]      hold_i,
    output um_fix_t                        x_o,
    output um_fix_t                        y_o,
    output logic signed [ANGLE_W-1:0]      z_o
);

  // Fill in missing shift choices
  // A stage that lacks a mode never selects it, so the missing shift takes a
  // present one and synthesis shares the shifter.
  localparam int BASE_SHIFT = (CIRC_SHIFT >= 0) ? CIRC_SHIFT : ALT_SHIFT;
  localparam int OTHER_SHIFT = (ALT_SHIFT >= 0) ? ALT_SHIFT : BASE_SHIFT;
  localparam int HYP_SHIFT_J = (HYP_SHIFT >= 0) ? HYP_SHIFT : BASE_SHIFT;
  localparam bit HYPERBOLIC = HYP_SHIFT >= 0;

  if (BASE_SHIFT < 0) begin : g_shift_error
    $error("rotation stage needs a circular shift");
  end

  // Shift by a constant, rounding half up
  function automatic um_fix_t shifted(um_fix_t value, int amount);
    return value >>> amount;
  endfunction

  function automatic logic round_bit(um_fix_t value, int amount);
    return (amount == 0) ? 1'b0 : value[amount-1];
  endfunction

  // Shift terms, keep rounding bits
  // Each half of a lane takes a one-hot shift select from a register of its
  // own, so only an AND-OR level sits between the registers and the adder.
  localparam int unsigned HALF = FIX_W / 2;

  function automatic um_fix_t pick(um_fix_t value, logic [1:0][2:0] sel);
    um_fix_t base;
    um_fix_t other;
    um_fix_t hyp;
    um_fix_t result;
    base  = shifted(value, BASE_SHIFT);
    other = shifted(value, OTHER_SHIFT);
    hyp   = shifted(value, HYP_SHIFT_J);
    for (int b = 0; b < FIX_W; b++) begin
      result[b] = (sel[b/HALF][0] && base[b]) || (sel[b/HALF][1] && other[b])
                  || (sel[b/HALF][2] && hyp[b]);
    end
    return result;
  endfunction

  function automatic logic pick_round(um_fix_t value, logic [2:0] sel);
    return (sel[0] && round_bit(value, BASE_SHIFT)) || (sel[1] && round_bit(value, OTHER_SHIFT)) ||
        (sel[2] && round_bit(value, HYP_SHIFT_J));
  endfunction

  um_fix_t shift_x;
  um_fix_t shift_y;
  logic    round_x;
  logic    round_y;

  assign shift_x = pick(x_i, shift_x_sel_i);
  assign shift_y = pick(y_i, shift_y_sel_i);
  assign round_x = pick_round(x_i, shift_x_sel_i[0]);
  assign round_y = pick_round(y_i, shift_y_sel_i[0]);

  // Add with rounding bit as carry-in
  // Each half lane takes its own copy of the add/subtract bit.
  um_fix_t sub_x;
  um_fix_t sub_y;
  um_fix_t next_x;
  um_fix_t next_y;

  for (genvar b = 0; b < FIX_W; b++) begin : g_sub
    assign sub_x[b] = sub_i[b/HALF];
    assign sub_y[b] = sub_i[2+b/HALF];
  end

  // Add in half-lane parts
  // Each add is split at the half lane, and the upper part is formed for
  // both carries and picked by the lower carry. The parts are kept nets,
  // because synthesis otherwise joins them into one ripple chain over all 26
  // bits, which misses the clock once the wires are counted. Where the
  // direction arrives late, the sum and the difference are both formed and
  // the direction only picks one.
  localparam int unsigned SUMS = BOTH_SUMS ? 4 : 2;

  um_fix_t add_a    [SUMS];
  um_fix_t add_b    [SUMS];
  logic    add_carry[SUMS];
  um_fix_t add_sum  [SUMS];

  for (genvar n = 0; n < SUMS; n++) begin : g_add
    (* keep *) logic [HALF:0] low;
    (* keep *) logic [FIX_W-HALF-1:0] high_0;
    (* keep *) logic [FIX_W-HALF-1:0] high_1;

    assign low = {1'b0, add_a[n][HALF-1:0]} + {1'b0, add_b[n][HALF-1:0]}
                 + (HALF + 1)'(add_carry[n]);
    assign high_0 = add_a[n][FIX_W-1:HALF] + add_b[n][FIX_W-1:HALF];
    assign high_1 = add_a[n][FIX_W-1:HALF] + add_b[n][FIX_W-1:HALF] + 1'b1;
    assign add_sum[n] = {low[HALF] ? high_1 : high_0, low[HALF-1:0]};
  end

  if (BOTH_SUMS) begin : g_both
    assign add_a[0]     = x_i;
    assign add_b[0]     = shift_y;
    assign add_carry[0] = round_y;
    assign add_a[1]     = x_i;
    assign add_b[1]     = ~shift_y;
    assign add_carry[1] = !round_y;
    assign add_a[2]     = y_i;
    assign add_b[2]     = shift_x;
    assign add_carry[2] = round_x;
    assign add_a[3]     = y_i;
    assign add_b[3]     = ~shift_x;
    assign add_carry[3] = !round_x;
    assign next_x       = (sub_x & add_sum[1]) | (~sub_x & add_sum[0]);
    assign next_y       = (sub_y & add_sum[3]) | (~sub_y & add_sum[2]);
  end else begin : g_one
    assign add_a[0]     = x_i;
    assign add_b[0]     = sub_x ^ shift_y;
    assign add_carry[0] = sub_i[0] ^ round_y;
    assign add_a[1]     = y_i;
    assign add_b[1]     = sub_y ^ shift_x;
    assign add_carry[1] = sub_i[2] ^ round_x;
    assign next_x       = add_sum[0];
    assign next_y       = add_sum[1];
  end

  // Add the angle step
  // The step constant is picked per half word by a one-hot select from a
  // register. Both signed sums are formed in kept parts and the angle
  // direction, which follows the sign of z, only picks one.
  localparam int HYP_STEP = HYPERBOLIC ? HYP_ANGLE : CIRC_ANGLE;
  localparam int DOUBLE_STEP = HYPERBOLIC ? 2 * HYP_ANGLE : CIRC_ANGLE;

  logic [ANGLE_W-1:0] step;
  logic [ANGLE_W-1:0] next_z;

  // Pick the step bits
  // The select is one-hot, so a bit on which the three steps agree is a
  // constant and takes no select. A stage whose steps agree on every bit
  // reads no select at all.
  logic unused_step_sel;

  assign unused_step_sel = ^step_sel_i;

  for (genvar b = 0; b < ANGLE_W; b++) begin : g_step
    localparam int unsigned PART = (b < ANGLE_W / 2) ? 0 : 1;

    if (CIRC_ANGLE[b] == HYP_STEP[b] && CIRC_ANGLE[b] == DOUBLE_STEP[b]) begin : g_fixed
      assign step[b] = CIRC_ANGLE[b];
    end else begin : g_picked
      assign step[b] = (step_sel_i[PART][0] && CIRC_ANGLE[b])
                       || (step_sel_i[PART][1] && HYP_STEP[b])
                       || (step_sel_i[PART][2] && DOUBLE_STEP[b]);
    end
  end

  if (ANGLE_W > 2) begin : g_angle_split
    localparam int unsigned ANGLE_PARTS = 4;
    localparam int unsigned ANGLE_PART_W = ANGLE_W / ANGLE_PARTS;

    logic [ANGLE_W-1:0] angle_b    [2];
    logic               angle_carry[2];
    logic [ANGLE_W-1:0] angle_sum  [2];

    assign angle_b[0]     = step;
    assign angle_carry[0] = 1'b0;
    assign angle_b[1]     = ~step;
    assign angle_carry[1] = 1'b1;

    // Add in quarter-word parts
    // Each part above the first is formed for both carries and picked by the
    // carry of the part below, so no carry runs further than a quarter word
    // and no part carry drives more than a quarter word of selects.
    for (genvar n = 0; n < 2; n++) begin : g_add
      logic [ANGLE_PARTS:0] carry;

      assign carry[0] = angle_carry[n];

      for (genvar p = 0; p < ANGLE_PARTS; p++) begin : g_part
        localparam int unsigned LSB = p * ANGLE_PART_W;
        localparam int unsigned PART_W = (p == ANGLE_PARTS - 1) ? ANGLE_W - LSB : ANGLE_PART_W;

        if (p == 0) begin : g_first
          (* keep *) logic [PART_W:0] first;

          assign first = {1'b0, z_i[LSB+:PART_W]} + {1'b0, angle_b[n][LSB+:PART_W]}
                         + (PART_W + 1)'(carry[0]);
          assign angle_sum[n][LSB+:PART_W] = first[PART_W-1:0];
          assign carry[p+1] = first[PART_W];
        end else begin : g_next
          (* keep *)logic [PART_W:0] plain;
          (* keep *)logic [PART_W:0] carried;

          assign plain = {1'b0, z_i[LSB+:PART_W]} + {1'b0, angle_b[n][LSB+:PART_W]};
          assign carried = {1'b0, z_i[LSB+:PART_W]} + {1'b0, angle_b[n][LSB+:PART_W]}
                           + (PART_W + 1)'(1);
          assign angle_sum[n][LSB+:PART_W] = carry[p] ? carried[PART_W-1:0] : plain[PART_W-1:0];
          assign carry[p+1] = carry[p] ? carried[PART_W] : plain[PART_W];
        end
      end

      logic unused_carry;

      assign unused_carry = carry[ANGLE_PARTS];
    end

    assign next_z = angle_dir_i ? angle_sum[0] : angle_sum[1];
  end else begin : g_angle
    assign next_z = angle_dir_i ? z_i + step : z_i - step;
  end

  // Hold lanes, each half by its own select
  um_fix_t hold_x;
  um_fix_t hold_y;

  for (genvar b = 0; b < FIX_W; b++) begin : g_hold
    assign hold_x[b] = hold_i[b/HALF];
    assign hold_y[b] = hold_i[2+b/HALF];
  end

  always_ff @(posedge clk_i) begin
    x_o <= (hold_x & x_i) | (~hold_x & next_x);
    y_o <= (hold_y & y_i) | (~hold_y & next_y);
    z_o <= hold_i[4] ? z_i : next_z;
  end

endmodule
