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

    // Add both halves, selecting the high sum by the low carry
    logic [HIGH_W-1:0] high_plain;
    logic [HIGH_W-1:0] high_carried;

    assign low_sum = {1'b0, prod_sum_q[SCALE-1:0]} + {1'b0, prod_carry_q[SCALE-1:0]};
    assign high_plain = prod_sum_q[PROD_W-1:SCALE] + prod_carry_q[PROD_W-1:SCALE];
    assign high_carried = prod_sum_q[PROD_W-1:SCALE] + prod_carry_q[PROD_W-1:SCALE] + HIGH_W'(1);

    always_ff @(posedge clk_i) begin
      magnitude_o <= low_sum[SCALE] ? high_carried : high_plain;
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
