// Gain multiplier and magnitude

module um_pe_gain
  import um_pkg::*;
#(
    parameter int unsigned WIDTH = FIX_W,
    parameter bit          GAIN  = 1'b1
) (
    input  logic                          clk_i,
    input  logic signed [WIDTH-1:0]       value_i,
    input  logic signed [WIDTH-1:0]       extra_i,
    input  logic        [      1:0][24:0] coef_i,
    input  logic                          sum_i,
    output logic        [WIDTH-1:0]       magnitude_o,
    output logic                          negative_o
);

  localparam int unsigned SCALE = 24;
  localparam int unsigned COEF_W = 25;
  localparam int unsigned PROD_W = WIDTH + SCALE;

  // Fold the sign-bit corrections of every row and the rounding into one
  // constant. A negative value also takes 2^24 off, so that the high half
  // of the sum is G(A) - 1 and its complement is |G(A)|.
  function automatic logic [PROD_W-1:0] base_row(logic subtract);
    logic [PROD_W-1:0] row;
    row = PROD_W'(1) << (SCALE - 1);
    for (int j = 0; j < COEF_W; j++) row = row - (PROD_W'(1) << (WIDTH - 1 + j));
    if (subtract) row = row - (PROD_W'(1) << SCALE);
    return row;
  endfunction

  localparam logic [PROD_W-1:0] BASE_PLAIN = base_row(1'b0);
  localparam logic [PROD_W-1:0] BASE_NEGATIVE = base_row(1'b1);

  logic negative;

  assign negative = value_i[WIDTH-1];

  if (GAIN) begin : g_gain
    localparam int unsigned HIGH_W = PROD_W - SCALE;
    localparam int unsigned ROW_HALF = WIDTH / 2;

    // Compress partial products of A x K
    // The value is multiplied as a signed number, so no fold or add sits
    // ahead of the tree. Each row carries its sign bit inverted and the
    // constant row takes the correction. Each coefficient bit comes in two
    // register copies, one for each half row.
    logic [COEF_W+1:0][PROD_W-1:0] rows;
    logic [PROD_W-1:0]             prod_sum;
    logic [PROD_W-1:0]             prod_carry;

    always_comb begin
      for (int j = 0; j < COEF_W; j++) begin
        rows[j] = '0;
        for (int b = 0; b < WIDTH - 1; b++) begin
          rows[j][b+j] = coef_i[b/ROW_HALF][j] && value_i[b];
        end
        rows[j][WIDTH-1+j] = !(coef_i[1][j] && value_i[WIDTH-1]);
      end
      rows[COEF_W] = sum_i ? (PROD_W'(extra_i) << SCALE) : '0;
      for (int b = 0; b < PROD_W; b++) begin
        rows[COEF_W+1][b] = negative ? BASE_NEGATIVE[b] : BASE_PLAIN[b];
      end
    end

    um_pe_csa_tree #(
        .ROWS (COEF_W + 2),
        .WIDTH(PROD_W)
    ) u_tree (
        .rows_i (rows),
        .sum_o  (prod_sum),
        .carry_o(prod_carry)
    );

    logic [PROD_W-1:0] prod_sum_q;
    logic [PROD_W-1:0] prod_carry_q;
    logic              negative_q;

    always_ff @(posedge clk_i) begin
      prod_sum_q   <= prod_sum;
      prod_carry_q <= prod_carry;
      negative_q   <= negative;
    end

    // Find the carry out of the dropped low half
    // The low half is added in kept parts of a third each, every part above
    // the first formed for both carries, and only the carries are used.
    localparam int unsigned DROP_PARTS = 3;
    localparam int unsigned DROP_W = SCALE / DROP_PARTS;

    logic [DROP_PARTS:0] drop;

    assign drop[0] = 1'b0;

    for (genvar p = 0; p < DROP_PARTS; p++) begin : g_drop
      localparam int unsigned LSB = p * DROP_W;

      if (p == 0) begin : g_first
        (* keep *) logic [DROP_W:0] first;

        assign first = {1'b0, prod_sum_q[LSB+:DROP_W]} + {1'b0, prod_carry_q[LSB+:DROP_W]};
        assign drop[p+1] = first[DROP_W];

        logic [DROP_W-1:0] unused_sum;

        assign unused_sum = first[DROP_W-1:0];
      end else begin : g_next
        (* keep *)logic [DROP_W:0] plain;
        (* keep *)logic [DROP_W:0] carried;

        assign plain = {1'b0, prod_sum_q[LSB+:DROP_W]} + {1'b0, prod_carry_q[LSB+:DROP_W]};
        assign carried = {1'b0, prod_sum_q[LSB+:DROP_W]} + {1'b0, prod_carry_q[LSB+:DROP_W]}
                         + (DROP_W + 1)'(1);
        assign drop[p+1] = drop[p] ? carried[DROP_W] : plain[DROP_W];

        logic [DROP_W-1:0] unused_sum;

        assign unused_sum = plain[DROP_W-1:0] ^ carried[DROP_W-1:0];
      end
    end

    logic drop_carry;

    assign drop_carry = drop[DROP_PARTS];

    // Add the result half in two parts
    // Each part is formed for both carries in and complemented for a
    // negative value before the carries pick, which keeps the complement off
    // the carry path. The parts are kept nets, or synthesis joins them into
    // one ripple chain.
    localparam int unsigned PART_W = HIGH_W / 2;

    (* keep *) logic [PART_W:0] lower_plain;
    (* keep *) logic [PART_W:0] lower_carried;
    (* keep *) logic [HIGH_W-PART_W-1:0] upper_plain;
    (* keep *) logic [HIGH_W-PART_W-1:0] upper_carried;
    logic [HIGH_W-1:0] flip;

    assign flip = {HIGH_W{negative_q}};
    assign lower_plain = {1'b0, prod_sum_q[SCALE+:PART_W]} + {1'b0, prod_carry_q[SCALE+:PART_W]};
    assign lower_carried = {1'b0, prod_sum_q[SCALE+:PART_W]} + {1'b0, prod_carry_q[SCALE+:PART_W]}
                           + (PART_W + 1)'(1);
    assign upper_plain = prod_sum_q[PROD_W-1:SCALE+PART_W] + prod_carry_q[PROD_W-1:SCALE+PART_W];
    assign upper_carried = prod_sum_q[PROD_W-1:SCALE+PART_W] + prod_carry_q[PROD_W-1:SCALE+PART_W]
                           + (HIGH_W - PART_W)'(1);

    // Pick the parts by the carries
    logic lower_carry;

    assign lower_carry = drop_carry ? lower_carried[PART_W] : lower_plain[PART_W];

    always_ff @(posedge clk_i) begin
      magnitude_o[PART_W-1:0] <= drop_carry ? (lower_carried[PART_W-1:0] ^ flip[PART_W-1:0])
                                            : (lower_plain[PART_W-1:0] ^ flip[PART_W-1:0]);
      magnitude_o[WIDTH-1:PART_W] <= lower_carry ? (upper_carried ^ flip[HIGH_W-1:PART_W])
                                                 : (upper_plain ^ flip[HIGH_W-1:PART_W]);
      negative_o <= negative_q;
    end
  end else begin : g_pass
    logic [WIDTH+50:0] unused_inputs;

    assign unused_inputs = {extra_i, coef_i, sum_i};

    // Take magnitude
    logic [WIDTH-1:0] magnitude_q;
    logic             negative_q;

    always_ff @(posedge clk_i) begin
      magnitude_q <= (negative ? ~value_i : value_i) + WIDTH'(negative);
      negative_q  <= negative;
    end

    // Match gain lane latency
    always_ff @(posedge clk_i) begin
      magnitude_o <= magnitude_q;
      negative_o  <= negative_q;
    end
  end

endmodule
