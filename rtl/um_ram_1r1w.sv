// One-read one-write RAM wrapper

module um_ram_1r1w #(
    parameter  int unsigned WIDTH  = 54,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Keep small arrays in flops
  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    // Read before write on a same-address collision
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end
  end else begin : g_too_large
    // Arrays above the flop limit must be banked by the caller.
    $error("um_ram_1r1w: %0d x %0d exceeds the flop limit, bank it", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS
  ram_wr_addr_range :
  assert property (@(posedge clk_i) wr_en_i |-> int'(wr_addr_i) < DEPTH)
  else $error("%m: write address out of range");
  ram_rd_addr_range :
  assert property (@(posedge clk_i) rd_en_i |-> int'(rd_addr_i) < DEPTH)
  else $error("%m: read address out of range");
`endif

endmodule
