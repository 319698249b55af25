// CORDIC micro-rotation stage

module um_pe_rot_stage
  import um_pkg::*;
#(
    parameter int          CIRC_SHIFT = 0,
    parameter int          ALT_SHIFT  = -1,
    parameter int          HYP_SHIFT  = -1,
    parameter int          CIRC_ANGLE = 0,
    parameter int          HYP_ANGLE  = 0,
    parameter int unsigned ANGLE_W    = WIDE_W
) (
    input  logic                           clk_i,
    input  um_fix_t                        x_i,
    input  um_fix_t                        y_i,
    input  logic signed [ANGLE_W-1:0]      z_i,
    input  logic        [        3:0]      sub_i,
    input  logic                           angle_dir_i,
    input  logic        [        1:0][2:0] shift_x_sel_i,
    input  logic        [        1:0][2:0] shift_y_sel_i,
    input  logic                           hyp_i,
    input  logic                           double_i,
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

  // Split each add at the half lane and select the upper sum by the lower
  // carry. Synthesis otherwise builds one ripple chain over all 26 bits,
  // which misses the clock once the wires are counted.
  function automatic um_fix_t add_select(um_fix_t a, um_fix_t b, logic carry_in);
    logic [HALF:0] low;
    logic [FIX_W-HALF-1:0] high_0;
    logic [FIX_W-HALF-1:0] high_1;
    low    = {1'b0, a[HALF-1:0]} + {1'b0, b[HALF-1:0]} + (HALF + 1)'(carry_in);
    high_0 = a[FIX_W-1:HALF] + b[FIX_W-1:HALF];
    high_1 = a[FIX_W-1:HALF] + b[FIX_W-1:HALF] + 1'b1;
    return {low[HALF] ? high_1 : high_0, low[HALF-1:0]};
  endfunction

  assign next_x = add_select(x_i, sub_x ^ shift_y, sub_i[0] ^ round_y);
  assign next_y = add_select(y_i, sub_y ^ shift_x, sub_i[2] ^ round_x);

  // Add the angle step
  // Both signed sums are formed and the angle direction picks one, so the
  // direction, which follows the sign of z, arrives after the adders. A wide
  // angle is split at its half like the lanes.
  logic [ANGLE_W-1:0] step;
  logic [ANGLE_W-1:0] up_z;
  logic [ANGLE_W-1:0] down_z;
  logic [ANGLE_W-1:0] next_z;

  always_comb begin
    if (HYPERBOLIC && hyp_i && double_i) begin
      step = ANGLE_W'(2 * HYP_ANGLE);
    end else if (HYPERBOLIC && hyp_i) begin
      step = ANGLE_W'(HYP_ANGLE);
    end else begin
      step = ANGLE_W'(CIRC_ANGLE);
    end
  end

  if (ANGLE_W > 2) begin : g_angle_split
    localparam int unsigned ANGLE_HALF = ANGLE_W / 2;

    function automatic logic [ANGLE_W-1:0] split_add(logic [ANGLE_W-1:0] a, logic [ANGLE_W-1:0] b,
                                                     logic carry_in);
      logic [ANGLE_HALF:0] low;
      logic [ANGLE_W-ANGLE_HALF-1:0] high_0;
      logic [ANGLE_W-ANGLE_HALF-1:0] high_1;
      low    = {1'b0, a[ANGLE_HALF-1:0]} + {1'b0, b[ANGLE_HALF-1:0]} + (ANGLE_HALF + 1)'(carry_in);
      high_0 = a[ANGLE_W-1:ANGLE_HALF] + b[ANGLE_W-1:ANGLE_HALF];
      high_1 = a[ANGLE_W-1:ANGLE_HALF] + b[ANGLE_W-1:ANGLE_HALF] + 1'b1;
      return {low[ANGLE_HALF] ? high_1 : high_0, low[ANGLE_HALF-1:0]};
    endfunction

    assign up_z   = split_add(z_i, step, 1'b0);
    assign down_z = split_add(z_i, ~step, 1'b1);
  end else begin : g_angle
    assign up_z   = z_i + step;
    assign down_z = z_i - step;
  end

  assign next_z = angle_dir_i ? up_z : down_z;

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
