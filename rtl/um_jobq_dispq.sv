// Job queue dispatch queue of one ring

module um_jobq_dispq
  import um_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned PTR_W   = $clog2(DEPTH) + 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    write_i,
    input logic    push_i,
    input um_job_t push_job_i,
    input logic    commit_i,
    input logic    rollback_i,

    output logic    head_valid_o,
    output um_job_t head_o,
    input  logic    pop_i,

    output logic [COUNT_W-1:0] count_o
);

  `include "um_assert.svh"

  localparam int unsigned IDX_W = PTR_W - 1;

  logic    [PTR_W-1:0] wr_ptr_q;
  logic    [PTR_W-1:0] commit_ptr_q;
  logic    [PTR_W-1:0] rd_ptr_q;
  logic                head_valid_q;
  logic    [PTR_W-1:0] wr_ptr_next;
  logic                read;
  um_job_t             rd_data;

  // Pull the next committed entry into the head
  assign read = (rd_ptr_q != commit_ptr_q) && (!head_valid_q || pop_i);
  assign wr_ptr_next = wr_ptr_q + PTR_W'(push_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      commit_ptr_q <= '0;
      rd_ptr_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (rollback_i) begin
        wr_ptr_q <= commit_ptr_q;
      end else begin
        wr_ptr_q <= wr_ptr_next;
      end
      if (commit_i) begin
        commit_ptr_q <= wr_ptr_next;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  um_ram_1r1w #(
      .WIDTH($bits(um_job_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (read),
      .rd_addr_i(rd_ptr_q[IDX_W-1:0]),
      .rd_data_o(rd_data),
      .wr_en_i  (write_i),
      .wr_addr_i(wr_ptr_q[IDX_W-1:0]),
      .wr_data_i(push_job_i)
  );

  assign head_valid_o = head_valid_q;
  assign head_o = rd_data;
  assign count_o = COUNT_W'(wr_ptr_q - rd_ptr_q) + COUNT_W'(head_valid_q);

  `UM_ASSERT(dispq_no_overflow, write_i |-> (count_o < COUNT_W'(DEPTH)))
  `UM_ASSERT(dispq_push_written, push_i |-> write_i)
  `UM_ASSERT(dispq_pop_valid, pop_i |-> head_valid_q)
  `UM_ASSERT(dispq_commit_xor_rollback, !(commit_i && rollback_i))

endmodule
