// Leading-zero counter

module um_pe_lzc #(
    parameter int unsigned WIDTH   = 26,
    parameter int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] value_i,
    output logic [COUNT_W-1:0] count_o
);

  // Count each half
  localparam int unsigned HIGH_W = WIDTH / 2;
  localparam int unsigned LOW_W = WIDTH - HIGH_W;

  if (WIDTH == 1) begin : g_leaf
    assign count_o = COUNT_W'(!value_i[0]);
  end else begin : g_split
    logic [$clog2(HIGH_W+1)-1:0] high_count;
    logic [ $clog2(LOW_W+1)-1:0] low_count;

    um_pe_lzc #(
        .WIDTH(HIGH_W)
    ) u_high (
        .value_i(value_i[WIDTH-1:LOW_W]),
        .count_o(high_count)
    );

    um_pe_lzc #(
        .WIDTH(LOW_W)
    ) u_low (
        .value_i(value_i[LOW_W-1:0]),
        .count_o(low_count)
    );

    // Take the low half only when the high half is empty
    assign count_o = (value_i[WIDTH-1:LOW_W] != '0) ? COUNT_W'(high_count)
                                                     : COUNT_W'(HIGH_W) + COUNT_W'(low_count);
  end

endmodule
