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
    input  logic                      clk_i,
    input  um_fix_t                   x_i,
    input  um_fix_t                   y_i,
    input  logic signed [ANGLE_W-1:0] z_i,
    input  logic                      dir_i,
    input  logic                      angle_dir_i,
    input  logic        [        1:0] hyp_i,
    input  logic        [        1:0] alt_i,
    input  logic                      double_i,
    input  logic        [        2:0] hold_i,
    output um_fix_t                   x_o,
    output um_fix_t                   y_o,
    output logic signed [ANGLE_W-1:0] z_o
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

  // Split the mode selects between the two updates to halve their load
  logic hyp_for_x;
  logic hyp_for_y;
  logic alt_for_x;
  logic alt_for_y;

  assign hyp_for_x = HYPERBOLIC && hyp_i[0];
  assign hyp_for_y = HYPERBOLIC && hyp_i[1];
  assign alt_for_x = alt_i[0];
  assign alt_for_y = alt_i[1];

  // Shift terms, keep rounding bits
  um_fix_t shift_x;
  um_fix_t shift_y;
  logic    round_x;
  logic    round_y;

  always_comb begin
    if (hyp_for_y) begin
      shift_x = shifted(x_i, HYP_SHIFT_J);
      round_x = round_bit(x_i, HYP_SHIFT_J);
    end else if (alt_for_y) begin
      shift_x = shifted(x_i, OTHER_SHIFT);
      round_x = round_bit(x_i, OTHER_SHIFT);
    end else begin
      shift_x = shifted(x_i, BASE_SHIFT);
      round_x = round_bit(x_i, BASE_SHIFT);
    end
    if (hyp_for_x) begin
      shift_y = shifted(y_i, HYP_SHIFT_J);
      round_y = round_bit(y_i, HYP_SHIFT_J);
    end else if (alt_for_x) begin
      shift_y = shifted(y_i, OTHER_SHIFT);
      round_y = round_bit(y_i, OTHER_SHIFT);
    end else begin
      shift_y = shifted(y_i, BASE_SHIFT);
      round_y = round_bit(y_i, BASE_SHIFT);
    end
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
  // The angle takes its own direction, so a lockstep bit never reaches the
  // angle adder of a rotation whose angle is discarded.
  logic [ANGLE_W-1:0] step;

  always_comb begin
    if (hyp_for_y && double_i) begin
      step = angle_dir_i ? ANGLE_W'(2 * HYP_ANGLE) : ANGLE_W'(-2 * HYP_ANGLE);
    end else if (hyp_for_y) begin
      step = angle_dir_i ? ANGLE_W'(HYP_ANGLE) : ANGLE_W'(-HYP_ANGLE);
    end else begin
      step = angle_dir_i ? ANGLE_W'(CIRC_ANGLE) : ANGLE_W'(-CIRC_ANGLE);
    end
  end

  // Hold lanes, z by its own select
  always_ff @(posedge clk_i) begin
    x_o <= hold_i[0] ? x_i : next_x;
    y_o <= hold_i[1] ? y_i : next_y;
    z_o <= hold_i[2] ? z_i : z_i + step;
  end

endmodule
