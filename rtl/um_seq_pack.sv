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

  // Pad the table to a power of two so every 3-bit order index reads a row
  typedef logic [7:0][SEQ_LEN_MAX-1:0][GROUP_W-1:0] qrd_table_padded_t;
  localparam qrd_table_padded_t QRD_TABLE = qrd_table_padded_t'(build_qrd_table());

  um_group_idx_t                                 length;
  um_group_t     [MAX_GROUPS-1:0]                candidate;
  logic          [MAX_GROUPS-1:0]                exists;
  um_elem_mask_t [MAX_GROUPS-1:0]                touch;
  logic          [MAX_GROUPS-1:0][NUM_BANKS-1:0] vbanks;
  logic          [MAX_GROUPS-1:0][NUM_BANKS-1:0] lbanks;
  um_pe_count_t  [MAX_GROUPS-1:0]                vpes;
  um_pe_count_t  [MAX_GROUPS-1:0]                bpes;

  assign length = GROUP_IDX_W'(order_i) * GROUP_IDX_W'(order_i);
  assign done_o = (index_i >= length);

  // Look up the next groups
  always_comb begin
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      logic [GROUP_IDX_W-1:0] position;
      logic [            2:0] order_index;
      position = index_i + GROUP_IDX_W'(g);
      order_index = 3'(order_i - 4'(ORDER_MIN));
      exists[g] = (position < length);
      candidate[g] = QRD_TABLE[order_index][position[5:0]];
      touch[g] = group_touch(candidate[g], order_i);
      vbanks[g] = group_vbanks(candidate[g], order_i, wide_i);
      lbanks[g] = group_lbanks(candidate[g].kind, candidate[g].s, candidate[g].t, order_i, wide_i);
      vpes[g] = group_vpes(candidate[g].kind, candidate[g].k, order_i);
      bpes[g] = group_bpes(candidate[g].kind, order_i);
    end
  end

  // Take groups in order while they fit and are independent
  always_comb begin
    logic                          open;
    logic          [ PE_COUNT_W:0] vused;
    logic          [ PE_COUNT_W:0] bused;
    logic          [ PE_COUNT_W:0] vnext;
    logic          [ PE_COUNT_W:0] bnext;
    logic          [NUM_BANKS-1:0] vclaimed;
    logic          [NUM_BANKS-1:0] lclaimed;
    um_elem_mask_t                 written;
    logic                          fits;

    packed_o = '0;
    packed_o.kind = STEP_COMPUTE;
    open = 1'b1;
    vused = '0;
    bused = '0;
    vclaimed = '0;
    lclaimed = '0;
    written = '0;
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      vnext = vused + {1'b0, vpes[g]};
      bnext = bused + {1'b0, bpes[g]};
      fits = exists[g]
          && (vnext <= (PE_COUNT_W + 1)'(NUM_VPE))
          && (bnext <= (PE_COUNT_W + 1)'(NUM_BPE))
          && ((vbanks[g] & vclaimed) == '0)
          && ((lbanks[g] & lclaimed) == '0)
          && ((touch[g] & written) == '0);
      if (open && fits) begin
        packed_o.group[g] = candidate[g];
        packed_o.vbase[g] = vused[PE_COUNT_W-1:0];
        packed_o.bbase[g] = bused[PE_COUNT_W-1:0];
        packed_o.count = 3'(g + 1);
        vused = vnext;
        bused = bnext;
        vclaimed |= vbanks[g];
        lclaimed |= lbanks[g];
        written |= touch[g];
      end else begin
        open = 1'b0;
      end
    end
    packed_o.touch = written;
    packed_o.valid = !done_o;
    packed_o.last  = 1'b0;
  end

  assign next_index_o = index_i + GROUP_IDX_W'(packed_o.count);

endmodule
