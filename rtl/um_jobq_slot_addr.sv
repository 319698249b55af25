// Ring slot addresses

module um_jobq_slot_addr
  import um_pkg::*;
#(
    parameter  int unsigned SLOT_SHIFT = 5,
    localparam int unsigned SIZE_W     = RING_IDX_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring bases and the slot of each ring
    input um_addr_t [NUM_RINGS-1:0]             base_i,
    input logic     [NUM_RINGS-1:0][SIZE_W-1:0] slot_i,

    // Byte address of each slot
    output um_addr_t [NUM_RINGS-1:0] addr_o
);

  // Keep the upper base bits plus one, so that the slot offset needs no long carry.
  // The base is locked while its ring is enabled or busy, so this is settled in use.
  localparam int unsigned LOW_W = 20;
  localparam int unsigned HIGH_W = AXI_ADDR_W - LOW_W;

  logic [HIGH_W-1:0] base_high_next_q[NUM_RINGS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        base_high_next_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        base_high_next_q[r] <= base_i[r][AXI_ADDR_W-1:LOW_W] + 1'b1;
      end
    end
  end

  // Add the slot offset to the low base bits
  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      logic [LOW_W:0] addr_low;
      addr_low = (LOW_W + 1)'(base_i[r][LOW_W-1:0]) + ((LOW_W + 1)'(slot_i[r]) << SLOT_SHIFT);
      addr_o[r] = {
        addr_low[LOW_W] ? base_high_next_q[r] : base_i[r][AXI_ADDR_W-1:LOW_W], addr_low[LOW_W-1:0]
      };
    end
  end

endmodule
