// Step format and memory layout

package um_step_pkg;

  import um_pkg::*;

  // Memories
  localparam int unsigned NUM_MEMS = 3;
  localparam int unsigned ELEMS = 64;
  localparam int unsigned SCALAR_BANK_W = 3;
  localparam int unsigned DIR_BANK_W = 2;
  localparam int unsigned SCALAR_HI_W = SCALAR_IDX_W - SCALAR_BANK_W;
  localparam int unsigned DIR_HI_W = DIR_IDX_W - DIR_BANK_W;

  typedef enum logic [1:0] {
    MEM_V = 2'd0,
    MEM_L = 2'd1,
    MEM_P = 2'd2
  } um_mem_e;

  typedef logic [BANK_W-1:0] um_bank_t;
  typedef logic [WORD_W-1:0] um_word_t;
  typedef logic [ELEMS-1:0] um_elem_mask_t;

  typedef enum logic [1:0] {
    STEP_COMPUTE = 2'd0,
    STEP_LOAD    = 2'd1,
    STEP_STORE   = 2'd2
  } um_step_kind_e;

  // Operand source
  typedef enum logic [2:0] {
    SRC_ZERO   = 3'd0,
    SRC_ONE    = 3'd1,
    SRC_V      = 3'd2,
    SRC_L      = 3'd3,
    SRC_P      = 3'd4,
    SRC_SCALAR = 3'd5
  } um_src_kind_e;

  typedef struct packed {
    um_src_kind_e kind;
    um_bank_t     bank;
    logic         im;
  } um_src_t;

  // Result select for one part of a word
  typedef enum logic [2:0] {
    WS_X    = 3'd0,
    WS_Y    = 3'd1,
    WS_Z    = 3'd2,
    WS_ZERO = 3'd3,
    WS_ONE  = 3'd4,
    WS_LOAD = 3'd5
  } um_wsrc_e;

  typedef struct packed {
    logic       en;
    um_wsrc_e   src;
    logic       basis;
    um_pe_idx_t pe;
  } um_wsel_t;

  // Issue half: reads and PE controls
  typedef struct packed {
    logic     en;
    um_word_t word;
  } um_bank_rd_t;

  typedef struct packed {
    logic                   en;
    logic [SCALAR_HI_W-1:0] hi;
  } um_scalar_rd_t;

  typedef struct packed {
    logic                en;
    logic [DIR_HI_W-1:0] hi;
  } um_dir_rd_t;

  typedef struct packed {
    um_vop_t               ctrl;
    um_src_t               x;
    um_src_t               y;
    um_src_t               z;
    logic [DIR_BANK_W-1:0] dir_bank;
  } um_vpe_step_t;

  typedef struct packed {
    um_bop_t               ctrl;
    um_src_t               x;
    um_src_t               y;
    logic [DIR_BANK_W-1:0] dir_bank;
  } um_bpe_step_t;

  typedef struct packed {
    um_ctx_id_t                                ctx;
    um_step_kind_e                             kind;
    um_step_idx_t                              index;
    logic                                      last;
    um_bank_rd_t [NUM_MEMS-1:0][NUM_BANKS-1:0] bank;
    um_scalar_rd_t [SCALAR_BANKS-1:0]          scalar;
    um_dir_rd_t [DIR_BANKS-1:0]                dir;
    um_vpe_step_t [NUM_VPE-1:0]                vpe;
    um_bpe_step_t [NUM_BPE-1:0]                bpe;
  } um_step_issue_t;

  // Write half: result crossbar and write ports
  typedef struct packed {
    um_word_t word;
    um_wsel_t re;
    um_wsel_t im;
  } um_bank_wr_t;

  typedef struct packed {
    logic [SCALAR_HI_W-1:0] hi;
    um_wsel_t               sel;
  } um_scalar_wr_t;

  typedef struct packed {
    logic                en;
    logic [DIR_HI_W-1:0] hi;
    um_pe_idx_t          pe;
  } um_dir_wr_t;

  typedef struct packed {
    logic                                      valid;
    um_ctx_id_t                                ctx;
    um_step_kind_e                             kind;
    um_bank_wr_t [NUM_MEMS-1:0][NUM_BANKS-1:0] bank;
    um_scalar_wr_t [SCALAR_BANKS-1:0]          scalar;
    um_dir_wr_t [DIR_BANKS-1:0]                dir;
  } um_step_write_t;

  // A step as it leaves the sequencer. The issue half belongs to the step
  // issued in this cycle (qualified by step_valid). The write half belongs to
  // the step issued STEP_WB_OFFSET - 1 cycles earlier, so that the write
  // controls need no long delay line in the context memory.
  typedef struct packed {
    um_step_issue_t issue;
    um_step_write_t write;
  } um_step_t;

  // Writeback bus, one cycle per written step
  typedef struct packed {
    logic          valid;
    um_ctx_id_t    ctx;
    um_step_kind_e kind;
  } um_wb_t;

  // Element layout
  function automatic um_bank_t elem_bank(logic [2:0] row, logic [2:0] col, logic wide);
    logic [2:0] diag;
    diag = row + col;
    if (wide) begin
      return {row[0], diag};
    end
    return {row[1:0], col[1:0]};
  endfunction

  // Word of row pair (row >> 1)
  function automatic um_word_t elem_word(logic [1:0] pair, um_quarter_t quarter, logic wide);
    if (wide) begin
      return {quarter[QUARTER_W-1:2], pair};
    end
    return quarter;
  endfunction

  // Groups and the QRD sequence
  localparam int unsigned MAX_GROUPS = 4;
  localparam int unsigned GROUP_IDX_W = 7;
  localparam int unsigned PE_COUNT_W = 5;
  localparam int unsigned NUM_ORDERS = ORDER_MAX - ORDER_MIN + 1;
  localparam int unsigned SEQ_LEN_MAX = ORDER_MAX * ORDER_MAX;

  typedef logic [GROUP_IDX_W-1:0] um_group_idx_t;
  typedef logic [PE_COUNT_W-1:0] um_pe_count_t;

  typedef enum logic [0:0] {
    GROUP_C2R = 1'b0,
    GROUP_R2Z = 1'b1
  } um_group_kind_e;

  // C2R(s, k) uses s only. R2Z(s, t, k) nulls row t against pivot s.
  typedef struct packed {
    um_group_kind_e kind;
    logic [2:0]     k;
    logic [2:0]     s;
    logic [2:0]     t;
  } um_group_t;

  localparam int unsigned GROUP_W = $bits(um_group_t);

  typedef logic [NUM_ORDERS-1:0][SEQ_LEN_MAX-1:0][GROUP_W-1:0] um_qrd_table_t;

  // Context phases
  typedef enum logic [3:0] {
    PH_IDLE     = 4'd0,
    PH_LOAD     = 4'd1,
    PH_COMPUTE  = 4'd2,
    PH_DECIDE   = 4'd3,
    PH_RESV     = 4'd4,
    PH_RESV_OUT = 4'd5,
    PH_STORE    = 4'd6,
    PH_DRAIN    = 4'd7,
    PH_FREE     = 4'd8
  } um_phase_e;

  // Pre-packed next step of a context
  typedef struct packed {
    logic                          valid;
    um_step_kind_e                 kind;
    um_step_idx_t                  index;
    logic                          last;
    logic [2:0]                    count;
    um_group_t [MAX_GROUPS-1:0]    group;
    um_pe_count_t [MAX_GROUPS-1:0] vbase;
    um_pe_count_t [MAX_GROUPS-1:0] bbase;
    um_elem_mask_t                 touch;
  } um_packed_t;

  // Groups that one pack takes, with their PE bases and touched elements
  typedef struct packed {
    logic [2:0]                    count;
    um_group_t [MAX_GROUPS-1:0]    group;
    um_pe_count_t [MAX_GROUPS-1:0] vbase;
    um_pe_count_t [MAX_GROUPS-1:0] bbase;
    um_elem_mask_t                 touch;
    um_group_idx_t                 next_index;
  } um_pack_entry_t;

  // Rows by order less ORDER_MIN (padded to eight), then width, then group index
  typedef um_pack_entry_t [7:0][1:0][SEQ_LEN_MAX-1:0] um_pack_table_t;

  // Layout of a context
  typedef struct packed {
    logic [3:0]  order;
    logic        wide;
    um_quarter_t quarter;
  } um_layout_t;

  // Compact record of a selected step
  typedef struct packed {
    logic                          valid;
    um_ctx_id_t                    ctx;
    um_step_kind_e                 kind;
    um_step_idx_t                  index;
    logic                          last;
    logic [2:0]                    count;
    um_group_t [MAX_GROUPS-1:0]    group;
    um_pe_count_t [MAX_GROUPS-1:0] vbase;
    um_pe_count_t [MAX_GROUPS-1:0] bbase;
    um_layout_t                    layout;
  } um_flight_t;

  // Build the QRD group sequence of every order
  function automatic um_qrd_table_t build_qrd_table();
    um_qrd_table_t       table_value;
    int unsigned         list        [ORDER_MAX];
    int unsigned         next        [ORDER_MAX];
    int unsigned         length;
    int unsigned         next_length;
    int unsigned         pairs;
    int unsigned         carry;
    int unsigned         position;
    logic          [2:0] first;
    logic          [2:0] second;
    int unsigned         want;
    int unsigned         count;
    um_group_t           group;
    table_value = '0;
    for (int unsigned order = ORDER_MIN; order <= ORDER_MAX; order++) begin
      count = 0;
      for (int unsigned k = 0; k < order; k++) begin
        // Column C2R rows
        for (int unsigned r = k; r < order; r++) begin
          group.kind = GROUP_C2R;
          group.k = 3'(k);
          group.s = 3'(r);
          group.t = 3'(r);
          table_value[order-ORDER_MIN][count] = group;
          count++;
        end

        // R2Z rounds
        length = order - k;
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          list[i] = k + i;
        end
        while (length > 1) begin
          carry = length % 2;
          pairs = length / 2;
          next_length = 0;
          if (carry != 0) begin
            next[0] = list[0];
            next_length = 1;
          end
          for (int unsigned i = 0; i < pairs; i++) begin
            first = 3'(list[2*i+carry]);
            second = 3'(list[2*i+carry+1]);
            position = next_length;
            want = (position % 2 == 0) ? (k % 2) : (1 - k % 2);
            group.kind = GROUP_R2Z;
            group.k = 3'(k);
            if (32'(first[0]) == want) begin
              group.s = first;
              group.t = second;
            end else begin
              group.s = second;
              group.t = first;
            end
            table_value[order-ORDER_MIN][count] = group;
            count++;
            next[next_length] = 32'(group.s);
            next_length++;
          end
          for (int unsigned i = 0; i < ORDER_MAX; i++) begin
            list[i] = next[i];
          end
          length = next_length;
        end
      end
    end
    return table_value;
  endfunction

  // Value elements that a group reads and writes
  function automatic um_elem_mask_t group_touch(um_group_t group, logic [3:0] order);
    um_elem_mask_t mask;
    mask = '0;
    for (int unsigned c = 0; c < ORDER_MAX; c++) begin
      if (c >= 32'(group.k) && c < 32'(order)) begin
        mask[{group.s, 3'(c)}] = 1'b1;
        if (group.kind == GROUP_R2Z) begin
          mask[{group.t, 3'(c)}] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  // Value-memory banks of a group
  function automatic logic [NUM_BANKS-1:0] group_vbanks(um_group_t group, logic [3:0] order,
                                                        logic wide);
    logic [NUM_BANKS-1:0] mask;
    mask = '0;
    for (int unsigned c = 0; c < ORDER_MAX; c++) begin
      if (c >= 32'(group.k) && c < 32'(order)) begin
        mask[elem_bank(group.s, 3'(c), wide)] = 1'b1;
        if (group.kind == GROUP_R2Z) begin
          mask[elem_bank(group.t, 3'(c), wide)] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  // Left-basis banks of a group (whole columns s and t)
  function automatic logic [NUM_BANKS-1:0] group_lbanks(
      um_group_kind_e kind, logic [2:0] s, logic [2:0] t, logic [3:0] order, logic wide);
    logic [NUM_BANKS-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < ORDER_MAX; i++) begin
      if (i < 32'(order)) begin
        mask[elem_bank(3'(i), s, wide)] = 1'b1;
        if (kind == GROUP_R2Z) begin
          mask[elem_bank(3'(i), t, wide)] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  // Value PEs of a group
  function automatic um_pe_count_t group_vpes(um_group_kind_e kind, logic [2:0] k,
                                              logic [3:0] order);
    logic [3:0] width;
    width = order - {1'b0, k};
    if (kind == GROUP_R2Z) begin
      return {width, 1'b0} - 5'd1;
    end
    return {1'b0, width};
  endfunction

  // Basis PEs of a group
  function automatic um_pe_count_t group_bpes(um_group_kind_e kind, logic [3:0] order);
    if (kind == GROUP_R2Z) begin
      return {order, 1'b0};
    end
    return {1'b0, order};
  endfunction

  // Take groups in order from index while they fit and are independent
  function automatic um_pack_entry_t pack_groups(logic [SEQ_LEN_MAX-1:0][GROUP_W-1:0] groups,
                                                 logic [3:0] order, logic wide,
                                                 um_group_idx_t index);
    um_pack_entry_t                 entry;
    um_group_idx_t                  length;
    um_group_idx_t                  position;
    um_group_t                      candidate;
    logic                           open;
    logic           [ PE_COUNT_W:0] vused;
    logic           [ PE_COUNT_W:0] bused;
    logic           [ PE_COUNT_W:0] vnext;
    logic           [ PE_COUNT_W:0] bnext;
    logic           [NUM_BANKS-1:0] vbanks;
    logic           [NUM_BANKS-1:0] lbanks;
    logic           [NUM_BANKS-1:0] vclaimed;
    logic           [NUM_BANKS-1:0] lclaimed;
    um_elem_mask_t                  touch;
    um_elem_mask_t                  written;
    logic                           fits;
    entry = '0;
    length = GROUP_IDX_W'(order) * GROUP_IDX_W'(order);
    open = 1'b1;
    vused = '0;
    bused = '0;
    vclaimed = '0;
    lclaimed = '0;
    written = '0;
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      position = index + GROUP_IDX_W'(g);
      candidate = groups[position[5:0]];
      touch = group_touch(candidate, order);
      vbanks = group_vbanks(candidate, order, wide);
      lbanks = group_lbanks(candidate.kind, candidate.s, candidate.t, order, wide);
      vnext = vused + {1'b0, group_vpes(candidate.kind, candidate.k, order)};
      bnext = bused + {1'b0, group_bpes(candidate.kind, order)};
      fits = (position < length)
          && (vnext <= (PE_COUNT_W + 1)'(NUM_VPE))
          && (bnext <= (PE_COUNT_W + 1)'(NUM_BPE))
          && ((vbanks & vclaimed) == '0)
          && ((lbanks & lclaimed) == '0)
          && ((touch & written) == '0);
      if (open && fits) begin
        entry.group[g] = candidate;
        entry.vbase[g] = vused[PE_COUNT_W-1:0];
        entry.bbase[g] = bused[PE_COUNT_W-1:0];
        entry.count = 3'(g + 1);
        vused = vnext;
        bused = bnext;
        vclaimed |= vbanks;
        lclaimed |= lbanks;
        written |= touch;
      end else begin
        open = 1'b0;
      end
    end
    entry.touch = written;
    entry.next_index = index + GROUP_IDX_W'(entry.count);
    return entry;
  endfunction

  // Pack every group index of every order and width
  function automatic um_pack_table_t build_pack_table();
    um_pack_table_t table_value;
    um_qrd_table_t  qrd;
    qrd = build_qrd_table();
    for (int unsigned row = 0; row < 8; row++) begin
      for (int unsigned wide = 0; wide < 2; wide++) begin
        for (int unsigned index = 0; index < SEQ_LEN_MAX; index++) begin
          table_value[row][wide][index] = '0;
          if (row < NUM_ORDERS) begin
            table_value[row][wide][index] =
                pack_groups(qrd[row], 4'(row + ORDER_MIN), wide[0], GROUP_IDX_W'(index));
          end
        end
      end
    end
    return table_value;
  endfunction

endpackage
