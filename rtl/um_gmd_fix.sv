// Float to 32-bit fixed magnitude

module um_gmd_fix
  import um_pkg::*;
(
    input  logic                 clk_i,
    input  um_flt_t              x_i,
    output logic    [WIDE_W-1:0] magnitude_o,
    output logic    [WIDE_W-1:0] operand_o,
    output logic                 sign_o
);

  localparam int unsigned SIG_W = FLT_FRAC_W + 1;
  localparam int unsigned ALIGN_W = WIDE_W + 1;

  // Bound the exact and saturating ranges
  localparam logic [FLT_EXP_W-1:0] EXP_EXACT = 8'd123;
  localparam logic [FLT_EXP_W-1:0] EXP_SATURATE = 8'd136;
  localparam int unsigned LEFT_MAX = 32'(EXP_SATURATE - EXP_EXACT) - 1;
  localparam logic [FLT_EXP_W-1:0] EXP_TOP = EXP_SATURATE - 8'd1;

  // Align the significand with one rounding bit
  // One right shift from the top of the exact range covers both directions.
  // Its amount wraps above that range, where the value saturates instead.
  logic [SIG_W-1:0] sig;
  logic [ALIGN_W-1:0] top;
  logic [ALIGN_W-1:0] aligned;
  logic [4:0] down;

  assign sig  = (x_i.exponent != '0) ? {1'b1, x_i.fraction} : '0;
  assign top  = ALIGN_W'({sig, 1'b0}) << LEFT_MAX;
  assign down = 5'(EXP_TOP - x_i.exponent);

  always_comb begin
    if (x_i.exponent < EXP_TOP - 8'(ALIGN_W - 2)) begin
      aligned = '0;
    end else begin
      aligned = top >> down;
    end
  end

  logic [ALIGN_W-1:0] aligned_q;
  logic               saturate_q;
  logic               sign_q;

  always_ff @(posedge clk_i) begin
    aligned_q  <= aligned;
    saturate_q <= x_i.exponent >= EXP_SATURATE;
    sign_q     <= x_i.sign;
  end

  // Round half up on the magnitude and saturate
  // A negative value saturates at -2^31, one step further than a positive one.
  logic [WIDE_W-1:0] rounded;
  logic [WIDE_W-1:0] magnitude;

  assign rounded   = aligned_q[ALIGN_W-1:1] + WIDE_W'(aligned_q[0]);
  assign magnitude = saturate_q ? {1'b1, {(WIDE_W - 1) {1'b0}}} - WIDE_W'(!sign_q) : rounded;

  // Give the operand of an add of the signed value
  // A positive value is complemented here, so the add that follows needs only
  // its carry-in and not a select on the sign, whose fan-out is the whole word.
  always_ff @(posedge clk_i) begin
    magnitude_o <= magnitude;
    operand_o   <= sign_q ? magnitude : ~magnitude;
    sign_o      <= sign_q;
  end

endmodule
