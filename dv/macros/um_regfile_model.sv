// Register-file macro behaviour

module um_regfile_model #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  // Words start unknown, as the macro has no reset
  logic [WIDTH-1:0] mem     [DEPTH];
  logic             collide;

  // Write the bits whose mask bit is high
  // An unknown enable or address spoils every word it might reach.
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < DEPTH; word++) begin
        mem[word] <= 'x;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read one cycle after the address
  // The data is unknown after a cycle without a read, and so is every bit that
  // the same edge writes. Both clock pins are tied to one clock net here, so
  // the write port's inputs at the read edge are those of the same cycle.
  assign collide = wen_in !== 1'b0 && waddr_in == raddr_in;

  always @(posedge rclk) begin
    if (ren_in !== 1'b1 || $isunknown(raddr_in)) begin
      rdata_out <= 'x;
    end else if (collide) begin
      rdata_out <= (mem[raddr_in] & ~wmask_in) | ({WIDTH{1'bx}} & wmask_in);
    end else begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
