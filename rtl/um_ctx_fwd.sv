// Context-memory write forwarding

module um_ctx_fwd #(
    parameter  int unsigned WIDTH   = 54,
    parameter  int unsigned PARTS   = 2,
    parameter  int unsigned DEPTH   = 64,
    parameter  int unsigned UPPER_W = 0,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Read, in its address cycle
    input logic              rd_en_i,
    input logic [ADDR_W-1:0] rd_addr_i,

    // Write half of the same cycle, which lands at the end of the next one
    input logic [ PARTS-1:0] next_en_i,
    input logic [ADDR_W-1:0] next_addr_i,
    input logic              next_upper_i,

    // Write registers, which land at the end of this cycle
    input logic [ PARTS-1:0] wr_en_i,
    input logic [ADDR_W-1:0] wr_addr_i,
    input logic [ WIDTH-1:0] wr_data_i,
    input logic              wr_upper_i,

    // Read data, in the cycle after the address
    input  logic [WIDTH-1:0] mem_data_i,
    output logic [WIDTH-1:0] rd_data_o
);

  `include "um_assert.svh"

  localparam int unsigned PART_W = WIDTH / PARTS;
  localparam int unsigned LOWER_W = ADDR_W - UPPER_W;

  if (PART_W * PARTS != WIDTH || UPPER_W >= ADDR_W) begin : g_bad_shape
    $error(
        "um_ctx_fwd: %0d bits in %0d parts, %0d of %0d address bits compared outside",
        WIDTH,
        PARTS,
        UPPER_W,
        ADDR_W
    );
  end

  logic             next_hit;
  logic             wr_hit;
  logic [PARTS-1:0] newer_d;
  logic [PARTS-1:0] newer_q;
  logic [PARTS-1:0] older_d;
  logic [PARTS-1:0] older_q;
  logic [PARTS-1:0] keep_q;
  logic [WIDTH-1:0] held_q;

  // Match the read against both writes
  // The upper address bits (the context number of the scalar file and the
  // direction store) are compared once for all banks by the caller, to keep
  // the issued context number off further loads. The write half is the newer
  // write and takes a part that both writes hold.
  always_comb begin
    next_hit = rd_en_i && next_upper_i && (rd_addr_i[LOWER_W-1:0] == next_addr_i[LOWER_W-1:0]);
    wr_hit   = rd_en_i && wr_upper_i && (rd_addr_i[LOWER_W-1:0] == wr_addr_i[LOWER_W-1:0]);
    newer_d  = {PARTS{next_hit}} & next_en_i;
    older_d  = {PARTS{wr_hit}} & wr_en_i & ~newer_d;
  end

  // Register the selects for the data cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newer_q <= '0;
      older_q <= '0;
      keep_q  <= '1;
    end else begin
      newer_q <= newer_d;
      older_q <= older_d;
      keep_q  <= ~(newer_d | older_d);
    end
  end

  // Keep the write that landed at the last edge
  always_ff @(posedge clk_i) begin
    held_q <= wr_data_i;
  end

  // Select each part
  // In the data cycle the write registers hold the newer write, and the
  // macro's word of an older match is undefined, so it is never passed on.
  always_comb begin
    for (int unsigned p = 0; p < PARTS; p++) begin
      rd_data_o[p*PART_W+:PART_W] = ({PART_W{newer_q[p]}} & wr_data_i[p*PART_W+:PART_W])
                                  | ({PART_W{older_q[p]}} & held_q[p*PART_W+:PART_W])
                                  | ({PART_W{keep_q[p]}} & mem_data_i[p*PART_W+:PART_W]);
    end
  end

  // Selects stay one-hot
  `UM_ASSERT(fwd_one_hot, (newer_q & older_q) == '0 && (keep_q ^ (newer_q | older_q)) == '1)

  // Cover both selects
  // A read that matches both writes needs one context to issue in two
  // consecutive cycles, which the sequencer never does, so only the
  // directed context-memory checks build it.
  `UM_COVER(fwd_newer, |newer_q)
  `UM_COVER(fwd_older, |older_q)

`ifndef SYNTHESIS
  // Upper bits compared by the caller
  if (UPPER_W > 0) begin : g_upper_check
    `UM_ASSERT(fwd_next_upper,
               rd_en_i && |next_en_i |-> next_upper_i == (rd_addr_i[ADDR_W-1:LOWER_W]
                                                          == next_addr_i[ADDR_W-1:LOWER_W]))
    `UM_ASSERT(fwd_wr_upper,
               rd_en_i && |wr_en_i |-> wr_upper_i == (rd_addr_i[ADDR_W-1:LOWER_W]
                                                      == wr_addr_i[ADDR_W-1:LOWER_W]))
  end

  // Every read returns the newest write that lands by the end of its data cycle
  // The record follows the writes at the edges, and a part counts only once
  // it was written since reset.
  logic [ WIDTH-1:0] record_q    [DEPTH];
  logic [ PARTS-1:0] recorded_q  [DEPTH];
  logic              read_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic [ WIDTH-1:0] expected;
  logic [ PARTS-1:0] known;
  logic [ PARTS-1:0] stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned a = 0; a < DEPTH; a++) begin
        recorded_q[a] <= '0;
      end
      read_q <= 1'b0;
    end else begin
      for (int unsigned p = 0; p < PARTS; p++) begin
        if (wr_en_i[p]) begin
          record_q[wr_addr_i][p*PART_W+:PART_W] <= wr_data_i[p*PART_W+:PART_W];
          recorded_q[wr_addr_i][p] <= 1'b1;
        end
      end
      read_q <= rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    read_addr_q <= rd_addr_i;
  end

  always_comb begin
    expected = record_q[read_addr_q];
    known = recorded_q[read_addr_q];
    stale = '0;
    for (int unsigned p = 0; p < PARTS; p++) begin
      if (wr_en_i[p] && wr_addr_i == read_addr_q) begin
        expected[p*PART_W+:PART_W] = wr_data_i[p*PART_W+:PART_W];
        known[p] = 1'b1;
      end
      if (read_q && known[p] && rd_data_o[p*PART_W+:PART_W] !== expected[p*PART_W+:PART_W]) begin
        stale[p] = 1'b1;
      end
    end
  end

  `UM_ASSERT(fwd_read_newest, stale == '0)
`endif

endmodule
