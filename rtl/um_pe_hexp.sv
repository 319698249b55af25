// Exponential range reduction

module um_pe_hexp
  import um_pkg::*;
(
    input  logic                     clk_i,
    input  um_flt_t                  x_i,
    input  logic                     active_i,
    output logic signed [WIDE_W-1:0] rest_o,
    output logic signed [      11:0] ref_o
);

  localparam int unsigned SIG_W = FLT_FRAC_W + 1;
  localparam int unsigned PROD_W = 56;
  localparam int unsigned QUOT_LSB = 46;
  localparam int unsigned QUOT_W = PROD_W - QUOT_LSB;
  localparam int unsigned CONST_W = 25;
  localparam int unsigned REST_W = FIX_W + 1;
  localparam int unsigned SMALL_W = SIG_W + 1;

  // Bound the exact and saturating ranges
  localparam logic [7:0] EXP_EXACT = 8'd123;
  localparam logic [7:0] EXP_SATURATE = 8'd136;

  // Form |Z|
  // The shift by e - 123 is taken as a shift by the low three exponent bits
  // followed by a fixed one, so no subtract sits ahead of the shifter. The
  // small path is formed a stage later from registered fields.
  logic [ SIG_W-1:0] sig;
  logic              exact;
  logic              saturate;
  logic [ FIX_W-1:0] partial;
  logic [WIDE_W-1:0] magnitude;

  assign sig = (x_i.exponent != '0) ? {1'b1, x_i.fraction} : '0;
  assign exact = x_i.exponent >= EXP_EXACT;
  assign saturate = x_i.exponent >= EXP_SATURATE;
  assign partial = FIX_W'(sig) << x_i.exponent[2:0];

  always_comb begin
    if (saturate) begin
      magnitude = x_i.sign ? WIDE_W'(64'd1 << (WIDE_W - 1)) : WIDE_W'((64'd1 << (WIDE_W - 1)) - 1);
    end else if (!exact) begin
      magnitude = '0;
    end else if (x_i.exponent[7]) begin
      magnitude = WIDE_W'(partial) << 5;
    end else begin
      magnitude = WIDE_W'(partial >> 3);
    end
  end

  // Find the shift of the small magnitude
  // The shift is registered with the operand, so the shifter next stage has
  // no subtract ahead of it.
  logic [7:0] down;

  assign down = EXP_EXACT - x_i.exponent;

  logic [WIDE_W-1:0] magnitude_q1;
  logic [ SIG_W-1:0] sig_q1;
  logic [       4:0] down_q1;
  logic              small_zero_q1;
  logic              sign_q1;
  logic              exact_q1;

  always_ff @(posedge clk_i) begin
    magnitude_q1  <= magnitude;
    sig_q1        <= sig;
    down_q1       <= down[4:0];
    small_zero_q1 <= exact || down >= 8'(SMALL_W);
    sign_q1       <= x_i.sign;
    exact_q1      <= exact;
  end

  // Shift the small magnitude
  logic [SMALL_W-1:0] small_mag;

  assign small_mag = small_zero_q1 ? '0 : ({sig_q1, 1'b0} >> down_q1);

  // Compress rows of |Z| x INVLN2
  // Ties round up for positive Z and down in magnitude for negative Z.
  logic [ CONST_W:0][PROD_W-1:0] rows;
  logic [PROD_W-1:0]             prod_sum;
  logic [PROD_W-1:0]             prod_carry;

  always_comb begin
    for (int j = 0; j < CONST_W; j++) begin
      rows[j] = INV_LN2[j] ? (PROD_W'(magnitude_q1) << j) : '0;
    end
    rows[CONST_W] = PROD_W'(64'd1 << (QUOT_LSB - 1)) - PROD_W'(sign_q1);
  end

  um_pe_csa_tree #(
      .ROWS (CONST_W + 1),
      .WIDTH(PROD_W)
  ) u_product (
      .rows_i (rows),
      .sum_o  (prod_sum),
      .carry_o(prod_carry)
  );

  logic [ PROD_W-1:0] prod_sum_q2;
  logic [ PROD_W-1:0] prod_carry_q2;
  logic [ REST_W-1:0] magnitude_q2;
  logic [SMALL_W-1:0] small_mag_q2;
  logic               sign_q2;
  logic               exact_q2;

  always_ff @(posedge clk_i) begin
    prod_sum_q2   <= prod_sum;
    prod_carry_q2 <= prod_carry;
    magnitude_q2  <= magnitude_q1[REST_W-1:0];
    small_mag_q2  <= small_mag;
    sign_q2       <= sign_q1;
    exact_q2      <= exact_q1;
  end

  // Carry into the quotient bits
  // Synthesis builds the 46-bit carry as one ripple chain unless it is cut,
  // so each block of twelve bits gives its carry and propagate in kept
  // nets, and the block carries are chained by a gate each.
  localparam int unsigned BLOCK_W = 12;
  localparam int unsigned BLOCKS = (QUOT_LSB + BLOCK_W - 1) / BLOCK_W;

  (* keep *)logic [BLOCKS-1:0] block_gen;
  (* keep *)logic [BLOCKS-1:0] block_prop;
  logic [  BLOCKS:0] block_carry;

  for (genvar k = 0; k < BLOCKS; k++) begin : g_block
    localparam int unsigned LSB = k * BLOCK_W;
    localparam int unsigned MSB = (LSB + BLOCK_W < QUOT_LSB) ? LSB + BLOCK_W - 1 : QUOT_LSB - 1;
    localparam int unsigned W = MSB - LSB + 1;

    logic [W:0] block_sum;

    assign block_sum = {1'b0, prod_sum_q2[MSB:LSB]} + {1'b0, prod_carry_q2[MSB:LSB]};
    assign block_gen[k] = block_sum[W];
    assign block_prop[k] = &(prod_sum_q2[MSB:LSB] ^ prod_carry_q2[MSB:LSB]);

    // Drop block sum bits
    logic [W-1:0] unused_sum;

    assign unused_sum = block_sum[W-1:0];
  end

  assign block_carry[0] = 1'b0;
  for (genvar k = 0; k < BLOCKS; k++) begin : g_chain
    assign block_carry[k+1] = block_gen[k] || (block_prop[k] && block_carry[k]);
  end

  // Add quotient bits for both carries
  (* keep *)logic [QUOT_W-1:0] quot_0;
  (* keep *)logic [QUOT_W-1:0] quot_1;

  assign quot_0 = prod_sum_q2[PROD_W-1:QUOT_LSB] + prod_carry_q2[PROD_W-1:QUOT_LSB];
  assign quot_1 = prod_sum_q2[PROD_W-1:QUOT_LSB] + prod_carry_q2[PROD_W-1:QUOT_LSB] + 1'b1;

  // Choose the operand rows a stage ahead
  // The quotient rows take their sign and range from a register of their
  // own each, since one register would drive every bit of every row.
  logic [QUOT_W-1:0] quot_q3;
  logic [REST_W-1:0] operand_q3;
  logic [REST_W-1:0] offset_q3;
  logic [QUOT_W-1:0] row_on_q3;
  logic [QUOT_W-1:0] row_flip_q3;
  logic              sign_q3;
  logic              exact_q3;

  always_ff @(posedge clk_i) begin
    quot_q3 <= block_carry[BLOCKS] ? quot_1 : quot_0;
    if (!exact_q2) begin
      operand_q3 <= sign_q2 ? ~REST_W'(small_mag_q2) : REST_W'(small_mag_q2);
      offset_q3  <= REST_W'(1);
    end else if (sign_q2) begin
      operand_q3 <= ~magnitude_q2;
      offset_q3  <= REST_W'(1);
    end else begin
      operand_q3 <= magnitude_q2;
      offset_q3  <= REST_W'(QUOT_W);
    end
    sign_q3  <= sign_q2;
    exact_q3 <= exact_q2;
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    row_on_q3   <= {QUOT_W{exact_q2}};
    row_flip_q3 <= {QUOT_W{exact_q2 && !sign_q2}};
  end

  // Form rows of r = Z - k x LN2
  logic        [QUOT_W+1:0][REST_W-1:0] rest_rows;
  logic        [REST_W-1:0]             rest_sum;
  logic        [REST_W-1:0]             rest_carry;
  logic signed [      11:0]             ref_exp;

  always_comb begin
    for (int j = 0; j < QUOT_W; j++) begin
      rest_rows[j] = (quot_q3[j] && row_on_q3[j]) ? (REST_W'(FIX_LN2) << j) : '0;
      if (row_flip_q3[j]) rest_rows[j] = ~rest_rows[j];
    end
    rest_rows[QUOT_W]   = operand_q3;
    rest_rows[QUOT_W+1] = offset_q3;
  end

  um_pe_csa_tree #(
      .ROWS (QUOT_W + 2),
      .WIDTH(REST_W)
  ) u_rest (
      .rows_i (rest_rows),
      .sum_o  (rest_sum),
      .carry_o(rest_carry)
  );

  assign ref_exp = sign_q3 ? 12'(FLT_BIAS) - 12'(quot_q3) : 12'(FLT_BIAS) + 12'(quot_q3);

  logic        [REST_W-1:0] rest_sum_q4;
  logic        [REST_W-1:0] rest_carry_q4;
  logic                     exact_q4;
  logic signed [      11:0] ref_q4;

  always_ff @(posedge clk_i) begin
    rest_sum_q4   <= rest_sum;
    rest_carry_q4 <= rest_carry;
    exact_q4      <= exact_q3;
    ref_q4        <= ref_exp;
  end

  // Add remainder rows
  // The small path still carries its rounding bit, the exact path wraps to
  // 26 bits like the fixed-point word.
  // It is split at the half word in kept parts, the upper half formed for
  // both carries, and the result is zero for other operations, so the chain
  // can take it by an OR.
  localparam int unsigned REST_HALF = REST_W / 2;

  logic [          REST_W-1:0] rest;
  (* keep *)logic [         REST_HALF:0] rest_low;
  (* keep *)logic [REST_W-REST_HALF-1:0] rest_high_0;
  (* keep *)logic [REST_W-REST_HALF-1:0] rest_high_1;

  assign rest_low = {1'b0, rest_sum_q4[REST_HALF-1:0]} + {1'b0, rest_carry_q4[REST_HALF-1:0]};
  assign rest_high_0 = rest_sum_q4[REST_W-1:REST_HALF] + rest_carry_q4[REST_W-1:REST_HALF];
  assign rest_high_1 = rest_sum_q4[REST_W-1:REST_HALF] + rest_carry_q4[REST_W-1:REST_HALF] + 1'b1;
  assign rest = {rest_low[REST_HALF] ? rest_high_1 : rest_high_0, rest_low[REST_HALF-1:0]};

  always_ff @(posedge clk_i) begin
    if (!active_i) begin
      rest_o <= '0;
    end else if (exact_q4) begin
      rest_o <= WIDE_W'($signed(rest[FIX_W-1:0]));
    end else begin
      rest_o <= WIDE_W'($signed(rest[REST_W-1:1]));
    end
    ref_o <= ref_q4;
  end

endmodule
