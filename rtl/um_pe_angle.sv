// Angle operand alignment and reduction

module um_pe_angle
  import um_pkg::*;
(
    input  logic    clk_i,
    input  um_flt_t angle_i,
    output logic    quad_o,
    output um_fix_t angle_o
);

  localparam int unsigned SIG_W = FLT_FRAC_W + 1;
  localparam int unsigned T_W = FIX_W + 1;
  localparam logic [T_W-1:0] T_PI = T_W'(FIX_PI);
  localparam logic [T_W-1:0] T_WRAP_LIMIT = T_W'((64'd1 << T_W) - 64'(2 * FIX_HALF_PI));
  localparam logic [T_W-1:0] T_HALF = T_W'(64'd1 << FIX_W);

  // Shift by the low exponent bits
  // Both shift directions are taken as one right shift of sig x 2^37 by
  // 159 - e. Its low five bits are the inverted exponent bits, so no
  // subtract sits ahead of the shifter, and the two lowest are applied here
  // as a left shift by e[1:0]. Exponents outside 96 to 159 give zero.
  localparam int unsigned PART_W = SIG_W + 3;
  localparam int unsigned WIDE_SHIFT_W = PART_W + 34;

  logic [ SIG_W-1:0] sig;
  logic              in_range;
  logic [PART_W-1:0] part;

  assign sig = (angle_i.exponent != '0) ? {1'b1, angle_i.fraction} : '0;
  assign in_range = angle_i.exponent[7:5] inside {3'b011, 3'b100};
  assign part = in_range ? (PART_W'(sig) << angle_i.exponent[1:0]) : '0;

  logic [PART_W-1:0] part_q1;
  logic              sign_q1;
  logic [       3:0] step_q1;

  always_ff @(posedge clk_i) begin
    part_q1 <= part;
    sign_q1 <= angle_i.sign;
    step_q1 <= {!angle_i.exponent[7], ~angle_i.exponent[4:2]};
  end

  // Shift by steps of four and compare with pi/2
  // Exponents above 129 wrap modulo 2^26 like the 26-bit fixed point does, so
  // the wrapped range also folds by pi. A wrapped magnitude of exactly 2^25
  // reads as -2^25 whatever the sign, which moves the fold boundary with it.
  logic [WIDE_SHIFT_W-1:0] wide_shifted;
  logic [         T_W-1:0] shifted;

  assign wide_shifted = {part_q1, 34'b0} >> {step_q1, 2'b00};
  assign shifted = wide_shifted[T_W-1:0];

  // Drop bits shifted past the word
  logic [WIDE_SHIFT_W-T_W-1:0] unused_shifted;

  assign unused_shifted = wide_shifted[WIDE_SHIFT_W-1:T_W];

  // Fold the sign and pick the pi offset before the register
  // The adder of the next stage then sees the operand and one-hot offset
  // selects straight from registers, one copy for each half word.
  logic quad;
  logic lower;

  assign quad  = shifted >= T_PI && shifted < T_WRAP_LIMIT;
  assign lower = sign_q1 ? shifted <= T_HALF : shifted < T_HALF;

  logic [T_W-1:0] operand_q2;
  logic [    1:0] add_pi_q2;
  logic [    1:0] sub_pi_q2;

  always_ff @(posedge clk_i) begin
    operand_q2 <= sign_q1 ? ~shifted : shifted;
    quad_o     <= quad;
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    add_pi_q2 <= {2{quad && lower == sign_q1}};
    sub_pi_q2 <= {2{quad && lower != sign_q1}};
  end

  // Sign and fold by pi in one add
  // The offset is 1 + 2 PI, 1 - 2 PI or 1, the rounding half of the
  // halving add and twice the fold, negated with the operand.
  localparam logic [T_W-1:0] OFFSET_NONE = T_W'(1);
  localparam logic [T_W-1:0] OFFSET_ADD = T_W'(1) + (T_PI << 1);
  localparam logic [T_W-1:0] OFFSET_SUB = T_W'(1) - (T_PI << 1);
  localparam int unsigned T_HALF_W = T_W / 2;

  logic [T_W-1:0] offset;
  logic [T_W-1:0] sum;

  for (genvar b = 0; b < T_W; b++) begin : g_offset
    localparam int unsigned PART = (b < T_HALF_W) ? 0 : 1;

    assign offset[b] = (add_pi_q2[PART] && OFFSET_ADD[b]) || (sub_pi_q2[PART] && OFFSET_SUB[b])
                       || (!add_pi_q2[PART] && !sub_pi_q2[PART] && OFFSET_NONE[b]);
  end

  // Split the add at the half word in kept parts, the upper half formed for
  // both carries
  (* keep *)logic [      T_HALF_W:0] sum_low;
  (* keep *)logic [T_W-T_HALF_W-1:0] sum_high_0;
  (* keep *)logic [T_W-T_HALF_W-1:0] sum_high_1;

  assign sum_low    = {1'b0, operand_q2[T_HALF_W-1:0]} + {1'b0, offset[T_HALF_W-1:0]};
  assign sum_high_0 = operand_q2[T_W-1:T_HALF_W] + offset[T_W-1:T_HALF_W];
  assign sum_high_1 = operand_q2[T_W-1:T_HALF_W] + offset[T_W-1:T_HALF_W] + 1'b1;
  assign sum        = {sum_low[T_HALF_W] ? sum_high_1 : sum_high_0, sum_low[T_HALF_W-1:0]};

  // Drop halved-away bit
  logic unused_sum;

  assign unused_sum = sum[0];

  always_ff @(posedge clk_i) begin
    angle_o <= sum[T_W-1:1];
  end

endmodule
