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

  // Find shift against exponent 127
  logic [SIG_W-1:0] sig;
  logic [      8:0] up;
  logic [      7:0] down;

  assign sig  = (angle_i.exponent != '0) ? {1'b1, angle_i.fraction} : '0;
  assign up   = {1'b0, angle_i.exponent} - 9'(FLT_BIAS);
  assign down = 8'(FLT_BIAS) - angle_i.exponent;

  logic [SIG_W-1:0] sig_q1;
  logic             sign_q1;
  logic             left_q1;
  logic [      7:0] up_q1;
  logic [      7:0] down_q1;

  always_ff @(posedge clk_i) begin
    sig_q1  <= sig;
    sign_q1 <= angle_i.sign;
    left_q1 <= !up[8] && up != '0;
    up_q1   <= up[7:0];
    down_q1 <= down;
  end

  // Shift and compare with pi/2
  // Exponents above 129 wrap modulo 2^26 like the 26-bit fixed point does, so
  // the wrapped range also folds by pi. A wrapped magnitude of exactly 2^25
  // reads as -2^25 whatever the sign, which moves the fold boundary with it.
  logic [T_W-1:0] scaled;
  logic [T_W-1:0] shifted;

  assign scaled = T_W'({sig_q1, 5'b0});
  always_comb begin
    if (left_q1) begin
      shifted = (up_q1 >= 8'(T_W)) ? '0 : (scaled << up_q1);
    end else begin
      shifted = (down_q1 >= 8'(T_W)) ? '0 : (scaled >> down_q1);
    end
  end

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
