// Carry-save adder tree

module um_pe_csa_tree #(
    parameter int unsigned ROWS  = 3,
    parameter int unsigned WIDTH = 8
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] rows_i,
    output logic [WIDTH-1:0]            sum_o,
    output logic [WIDTH-1:0]            carry_o
);

  // Count rows left after a number of 3:2 levels
  function automatic int unsigned rows_after(int unsigned rows, int unsigned levels);
    int unsigned count;
    count = rows;
    for (int unsigned l = 0; l < levels; l++) begin
      if (count > 2) count = (count / 3) * 2 + (count % 3);
    end
    return count;
  endfunction

  function automatic int unsigned level_count(int unsigned rows);
    int unsigned levels;
    levels = 0;
    for (int unsigned l = 0; l < 32; l++) begin
      if (rows_after(rows, l) > 2) levels = l + 1;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count(ROWS);

  wire [ROWS-1:0][WIDTH-1:0] level[LEVELS+1];

  assign level[0] = rows_i;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN_ROWS = rows_after(ROWS, l);
    localparam int unsigned GROUPS = IN_ROWS / 3;
    localparam int unsigned OUT_ROWS = rows_after(ROWS, l + 1);

    // Compress groups of three rows
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      wire [WIDTH-1:0] a = level[l][3*g];
      wire [WIDTH-1:0] b = level[l][3*g+1];
      wire [WIDTH-1:0] c = level[l][3*g+2];
      wire [WIDTH-1:0] majority = (a & b) | (a & c) | (b & c);
      assign level[l+1][2*g] = a ^ b ^ c;
      wire unused_majority = majority[WIDTH-1];
      assign level[l+1][2*g+1] = {majority[WIDTH-2:0], 1'b0};
    end

    // Pass leftover rows
    for (genvar r = 0; r < IN_ROWS - 3 * GROUPS; r++) begin : g_pass
      assign level[l+1][2*GROUPS+r] = level[l][3*GROUPS+r];
    end

    for (genvar r = OUT_ROWS; r < ROWS; r++) begin : g_unused
      assign level[l+1][r] = '0;
    end
  end

  assign sum_o = level[LEVELS][0];
  if (ROWS > 1) begin : g_two
    assign carry_o = level[LEVELS][1];
  end else begin : g_one
    assign carry_o = '0;
  end

endmodule
