// Gain multiplier and magnitude

module um_pe_gain
  import um_pkg::*;
#(
    parameter int unsigned WIDTH = FIX_W,
    parameter bit          GAIN  = 1'b1
) (
    input  logic                    clk_i,
    input  logic signed [WIDTH-1:0] value_i,
    input  logic signed [WIDTH-1:0] extra_i,
    input  logic        [     24:0] coef_i,
    input  logic                    sum_i,
    output logic        [WIDTH-1:0] magnitude_o,
    output logic                    negative_o
);

  localparam int unsigned SCALE = 24;
  localparam int unsigned COEF_W = 25;

  logic             negative;
  logic [WIDTH-1:0] folded;

  assign negative = value_i[WIDTH-1];
  assign folded   = negative ? ~value_i : value_i;

  if (GAIN) begin : g_gain
    localparam int unsigned PROD_W = WIDTH + SCALE;
    localparam int unsigned HIGH_W = PROD_W - SCALE;

    // Compress partial products of |A| x K
    // For negative A the rows hold ~A, and the constant row adds K and moves
    // the rounding point, so the sum is already |G(A)|.
    logic [COEF_W+1:0][PROD_W-1:0] rows;
    logic [PROD_W-1:0]             prod_sum;
    logic [PROD_W-1:0]             prod_carry;
    logic [   SCALE:0]             low_sum;

    always_comb begin
      for (int j = 0; j < COEF_W; j++) begin
        rows[j] = coef_i[j] ? (PROD_W'(folded) << j) : '0;
      end
      rows[COEF_W] = sum_i ? (PROD_W'(extra_i) << SCALE) : '0;
      rows[COEF_W+1] = (negative ? PROD_W'(coef_i) : '0) + PROD_W'(1 << (SCALE - 1))
                       - PROD_W'(negative);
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

    // Add the result half in two parts
    // Each part is formed for both carries in. The carry out of the dropped
    // low half picks the lower part, and the lower part's carry the upper.
    // The parts are kept nets, or synthesis joins them into one ripple chain.
    localparam int unsigned PART_W = HIGH_W / 2;

    (* keep *) logic [PART_W:0] lower_plain;
    (* keep *) logic [PART_W:0] lower_carried;
    (* keep *) logic [HIGH_W-PART_W-1:0] upper_plain;
    (* keep *) logic [HIGH_W-PART_W-1:0] upper_carried;
    logic [PART_W:0] lower;

    assign low_sum = {1'b0, prod_sum_q[SCALE-1:0]} + {1'b0, prod_carry_q[SCALE-1:0]};
    assign lower_plain = {1'b0, prod_sum_q[SCALE+:PART_W]} + {1'b0, prod_carry_q[SCALE+:PART_W]};
    assign lower_carried = {1'b0, prod_sum_q[SCALE+:PART_W]} + {1'b0, prod_carry_q[SCALE+:PART_W]}
                           + (PART_W + 1)'(1);
    assign upper_plain = prod_sum_q[PROD_W-1:SCALE+PART_W] + prod_carry_q[PROD_W-1:SCALE+PART_W];
    assign upper_carried = prod_sum_q[PROD_W-1:SCALE+PART_W] + prod_carry_q[PROD_W-1:SCALE+PART_W]
                           + (HIGH_W - PART_W)'(1);
    assign lower = low_sum[SCALE] ? lower_carried : lower_plain;

    always_ff @(posedge clk_i) begin
      magnitude_o <= {lower[PART_W] ? upper_carried : upper_plain, lower[PART_W-1:0]};
      negative_o  <= negative_q;
    end

    logic [SCALE-1:0] unused_low;

    assign unused_low = low_sum[SCALE-1:0];
  end else begin : g_pass
    logic [WIDTH+25:0] unused_inputs;

    assign unused_inputs = {extra_i, coef_i, sum_i};

    // Take magnitude
    logic [WIDTH-1:0] magnitude_q;
    logic             negative_q;

    always_ff @(posedge clk_i) begin
      magnitude_q <= folded + WIDTH'(negative);
      negative_q  <= negative;
    end

    // Match gain lane latency
    always_ff @(posedge clk_i) begin
      magnitude_o <= magnitude_q;
      negative_o  <= negative_q;
    end
  end

endmodule
