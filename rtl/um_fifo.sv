// Synchronous FIFO

module um_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_valid_i,
    output logic               push_ready_o,
    input  logic [  WIDTH-1:0] push_data_i,
    output logic               pop_valid_o,
    input  logic               pop_ready_i,
    output logic [  WIDTH-1:0] pop_data_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "um_assert.svh"

  logic [  WIDTH-1:0] data_q   [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               push;
  logic               pop;

  assign push_ready_o = (count_q != COUNT_W'(DEPTH));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = data_q[rd_ptr_q];
  assign count_o = count_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Advance pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Store data
  always_ff @(posedge clk_i) begin
    if (push) begin
      data_q[wr_ptr_q] <= push_data_i;
    end
  end

  `UM_ASSERT(fifo_no_overflow, push_valid_i && !push_ready_o |-> !push)
  `UM_ASSERT(fifo_count_range, count_q <= COUNT_W'(DEPTH))

endmodule
