// Group packer

module um_seq_pack
  import um_pkg::*;
  import um_step_pkg::*;
(
    input  logic          [3:0] order_i,
    input  logic                wide_i,
    input  um_group_idx_t       index_i,
    output logic                done_o,
    output um_packed_t          packed_o,
    output um_group_idx_t       next_index_o
);

  // Build every pack at elaboration, since the fit of a group depends only on
  // order, width and group index. The stage then reads one table entry. Orders
  // outside ORDER_MIN to ORDER_MAX read an empty entry, because the job queue
  // rejects them before they reach the sequencer.
  localparam um_pack_table_t PACK_TABLE = build_pack_table();

  um_group_idx_t        length;
  logic           [2:0] order_index;
  um_pack_entry_t       entry;

  assign length = GROUP_IDX_W'(order_i) * GROUP_IDX_W'(order_i);
  assign done_o = (index_i >= length);

  // Read the pack of this group index
  assign order_index = 3'(order_i - 4'(ORDER_MIN));
  assign entry = done_o ? '0 : PACK_TABLE[order_index][wide_i][index_i[5:0]];

  always_comb begin
    packed_o = '0;
    packed_o.kind = STEP_COMPUTE;
    packed_o.count = entry.count;
    packed_o.group = entry.group;
    packed_o.vbase = entry.vbase;
    packed_o.bbase = entry.bbase;
    packed_o.touch = entry.touch;
    packed_o.valid = !done_o;
    packed_o.last = 1'b0;
  end

  assign next_index_o = done_o ? index_i : entry.next_index;

endmodule
