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
    logic                                      decide;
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

  // Write data of a written step, for the deciding units
  typedef struct packed {
    logic                   en;
    logic [SCALAR_HI_W-1:0] hi;
    um_flt_t                data;
  } um_wb_scalar_t;

  typedef struct packed {
    logic     re;
    logic     im;
    um_word_t word;
    um_cpx_t  data;
  } um_wb_value_t;

  typedef struct packed {
    logic                             valid;
    um_ctx_id_t                       ctx;
    um_step_kind_e                    kind;
    logic                             decide;
    um_wb_scalar_t [SCALAR_BANKS-1:0] scalar;
    um_wb_value_t [NUM_BANKS-1:0]     value;
  } um_wb_data_t;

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

  // Groups
  localparam int unsigned MAX_GROUPS = 4;
  localparam int unsigned PE_COUNT_W = 5;
  localparam int unsigned SEQ_LEN_MAX = 128;

  typedef logic [PE_COUNT_W-1:0] um_pe_count_t;
  typedef logic [ORDER_MAX-1:0] um_col_mask_t;
  typedef logic [SCALARS_PER_CTX-1:0] um_scalar_mask_t;
  typedef logic [DIRS_PER_CTX-1:0] um_dir_mask_t;

  // Column map, m[j] is the original column at position j
  typedef logic [ORDER_MAX-1:0][2:0] um_map_t;

  // Group kinds
  // Values 8 and up are kept for GMD and EVD, which have no sequence yet.
  typedef enum logic [4:0] {
    GROUP_C2R     = 5'd0,
    GROUP_R2Z     = 5'd1,
    GROUP_MAG     = 5'd2,
    GROUP_NRM     = 5'd3,
    GROUP_NRMF    = 5'd4,
    GROUP_DMAG    = 5'd5,
    GROUP_DPRE    = 5'd6,
    GROUP_DHGM    = 5'd7,
    GROUP_RC2R    = 5'd8,
    GROUP_RR2Z    = 5'd9,
    GROUP_LOG     = 5'd10,
    GROUP_SUM     = 5'd11,
    GROUP_SCALE   = 5'd12,
    GROUP_EXP     = 5'd13,
    GROUP_EQUAL   = 5'd14,
    GROUP_TC2R    = 5'd16,
    GROUP_TR2Z    = 5'd17,
    GROUP_SHIFT   = 5'd18,
    GROUP_CHAIN   = 5'd19,
    GROUP_REPLAY  = 5'd20,
    GROUP_UNSHIFT = 5'd21
  } um_group_kind_e;

  // C2R(s, k) and MAG(s) usage row s only. R2Z(s, t, k) nulls row t against
  // pivot s, NRM(s, t) adds row t into row s. DMAG, DPRE and DHGM usage row k.
  // Columns are named by position and reach memory column m[position].
  typedef struct packed {
    um_group_kind_e kind;
    logic [2:0]     k;
    logic [2:0]     s;
    logic [2:0]     t;
  } um_group_t;

  // Sequence segments of the generator
  // Values 9 and up are kept for GMD and EVD.
  typedef enum logic [3:0] {
    SEG_C2R      = 4'd0,
    SEG_TREE     = 4'd1,
    SEG_MAG      = 4'd2,
    SEG_NORM     = 4'd3,
    SEG_DMAG     = 4'd4,
    SEG_DPRE     = 4'd5,
    SEG_DHGM     = 4'd6,
    SEG_DECIDE   = 4'd7,
    SEG_DONE     = 4'd8,
    SEG_BIDIAG   = 4'd9,
    SEG_MEAN     = 4'd10,
    SEG_EQUALIZE = 4'd11,
    SEG_TRIDIAG  = 4'd12,
    SEG_SHIFT    = 4'd13,
    SEG_CHAIN    = 4'd14,
    SEG_REPLAY   = 4'd15
  } um_seg_e;

  // Generator state of a context
  // k is the column step (the position being chosen in SEG_DECIDE), row the
  // row of a C2R or MAG loop and pair the pair of a tree, counted over all
  // its rounds. round, lo and hi are kept for GMD and EVD.
  typedef struct packed {
    um_mode_e   mode;
    um_seg_e    seg;
    logic [2:0] k;
    logic [2:0] row;
    logic [2:0] pair;
    logic [5:0] round;
    logic [2:0] lo;
    logic [2:0] hi;
  } um_gen_t;

  typedef struct packed {
    logic      valid;
    um_group_t group;
    um_gen_t   next;
  } um_gen_step_t;

  // Decision requests and answers
  typedef enum logic [2:0] {
    DEC_PIVOT  = 3'd0,
    DEC_RANK   = 3'd1,
    DEC_ROUND  = 3'd2,
    DEC_WINDOW = 3'd3,
    DEC_SHIFT  = 3'd4
  } um_dec_point_e;

  localparam int unsigned DEC_PAYLOAD_W = 16;

  typedef struct packed {
    um_ctx_id_t    ctx;
    um_mode_e      mode;
    um_dec_point_e point;
    um_order_t     order;
    logic [2:0]    k;
    logic [2:0]    pair;
    logic [5:0]    round;
  } um_dec_req_t;

  typedef struct packed {
    um_ctx_id_t               ctx;
    logic [DEC_PAYLOAD_W-1:0] payload;
    logic                     done;
    logic                     fallback;
    um_flags_t                flags;
    um_iter_t                 iterations;
  } um_dec_rsp_t;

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
    logic                          done;
    logic                          decide;
    logic [2:0]                    count;
    um_group_t [MAX_GROUPS-1:0]    group;
    um_pe_count_t [MAX_GROUPS-1:0] vbase;
    um_pe_count_t [MAX_GROUPS-1:0] bbase;
    um_elem_mask_t                 touch;
    um_scalar_mask_t               stouch;
    um_dir_mask_t                  dtouch;
  } um_packed_t;

  // Banks, PEs and entries that one group uses
  typedef struct packed {
    logic                    valid;
    um_pe_count_t            vpes;
    um_pe_count_t            bpes;
    logic [NUM_BANKS-1:0]    vbanks;
    logic [NUM_BANKS-1:0]    lbanks;
    logic [NUM_BANKS-1:0]    pbanks;
    logic [SCALAR_BANKS-1:0] sbanks;
    um_elem_mask_t           touch;
    um_scalar_mask_t         stouch;
  } um_group_use_t;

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
    logic                          decide;
    logic [2:0]                    count;
    um_group_t [MAX_GROUPS-1:0]    group;
    um_pe_count_t [MAX_GROUPS-1:0] vbase;
    um_pe_count_t [MAX_GROUPS-1:0] bbase;
    um_layout_t                    layout;
    um_map_t                       map;
  } um_flight_t;

  // Pairs of the R2Z tree by list length, in offsets from its first row
  // Entry [length][pair] holds {last pair, pivot offset, nulled offset}. The
  // survivor rule depends only on the offsets, so one table serves every
  // column step.
  typedef logic [15:0][ORDER_MAX-1:0][6:0] um_tree_table_t;

  function automatic um_tree_table_t build_tree_table();
    um_tree_table_t       table_value;
    int unsigned          list        [ORDER_MAX];
    int unsigned          next        [ORDER_MAX];
    int unsigned          length;
    int unsigned          next_length;
    int unsigned          carry;
    int unsigned          count;
    int unsigned          first;
    int unsigned          second;
    int unsigned          pivot;
    logic           [2:0] nulled;
    table_value = '0;
    for (int unsigned size = 2; size <= ORDER_MAX; size++) begin
      for (int unsigned i = 0; i < ORDER_MAX; i++) begin
        list[i] = i;
        next[i] = 0;
      end
      length = size;
      count  = 0;
      while (length > 1) begin
        carry = length % 2;
        next_length = 0;
        if (carry != 0) begin
          next[0] = list[0];
          next_length = 1;
        end
        for (int unsigned i = 0; i < length / 2; i++) begin
          first  = list[2*i+carry];
          second = list[2*i+carry+1];
          if (first % 2 == next_length % 2) begin
            pivot  = first;
            nulled = 3'(second);
          end else begin
            pivot  = second;
            nulled = 3'(first);
          end
          table_value[size][count] = {1'b0, 3'(pivot), nulled};
          count++;
          next[next_length] = pivot;
          next_length++;
        end
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          list[i] = next[i];
        end
        length = next_length;
      end
      table_value[size][count-1][6] = 1'b1;
    end
    return table_value;
  endfunction

  localparam um_tree_table_t TREE_TABLE = build_tree_table();

  // Identity map
  function automatic um_map_t map_identity();
    um_map_t map;
    for (int unsigned j = 0; j < ORDER_MAX; j++) begin
      map[j] = 3'(j);
    end
    return map;
  endfunction

  // Map in the record's perm encoding, zero from position N
  function automatic um_perm_t map_perm(um_map_t map, logic [3:0] order);
    um_perm_t perm;
    perm = '0;
    for (int unsigned j = 0; j < ORDER_MAX; j++) begin
      if (j < 32'(order)) begin
        perm[3*j+:3] = map[j];
      end
    end
    return perm;
  endfunction

  // Swap the chosen column into position
  function automatic um_map_t map_swap(um_map_t map, logic [2:0] position, logic [2:0] pivot);
    um_map_t swapped;
    swapped = map;
    for (int unsigned j = 0; j < ORDER_MAX; j++) begin
      if (map[j] == pivot) begin
        swapped[j] = map[position];
      end
    end
    swapped[position] = pivot;
    return swapped;
  endfunction

  // First position that a group names
  function automatic logic [2:0] group_first(um_group_kind_e kind, logic [2:0] k);
    case (kind)
      GROUP_MAG, GROUP_NRM, GROUP_NRMF: return 3'd0;
      GROUP_DMAG, GROUP_DPRE, GROUP_DHGM: return k + 3'd1;
      default: return k;
    endcase
  endfunction

  // Memory columns at positions first to N - 1
  function automatic um_col_mask_t map_cols(um_map_t map, logic [2:0] first, logic [3:0] order);
    um_col_mask_t cols;
    cols = '0;
    for (int unsigned j = 0; j < ORDER_MAX; j++) begin
      if (j >= 32'(first) && j < 32'(order)) begin
        cols[map[j]] = 1'b1;
      end
    end
    return cols;
  endfunction

  // Banks of row r over a set of columns
  function automatic logic [NUM_BANKS-1:0] row_banks(logic [2:0] row, um_col_mask_t cols,
                                                     logic wide);
    logic [NUM_BANKS-1:0] mask;
    mask = '0;
    for (int unsigned c = 0; c < ORDER_MAX; c++) begin
      if (cols[c] && (wide || c < 4)) begin
        mask[elem_bank(row, 3'(c), wide)] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Banks of column c over rows 0 to N - 1
  function automatic logic [NUM_BANKS-1:0] col_banks(logic [2:0] col, logic [3:0] order,
                                                     logic wide);
    logic [NUM_BANKS-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < ORDER_MAX; i++) begin
      if (i < 32'(order)) begin
        mask[elem_bank(3'(i), col, wide)] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Elements of row r over a set of columns
  function automatic um_elem_mask_t row_elems(logic [2:0] row, um_col_mask_t cols);
    um_elem_mask_t mask;
    mask = '0;
    mask[{row, 3'd0}+:ORDER_MAX] = cols;
    return mask;
  endfunction

  // Value PEs of a group
  function automatic um_pe_count_t group_vpes(um_group_kind_e kind, logic [2:0] k,
                                              logic [3:0] order);
    logic [3:0] width;
    width = order - {1'b0, group_first(kind, k)};
    if (kind == GROUP_R2Z) begin
      return {width, 1'b0} - 5'd1;
    end
    return {1'b0, width};
  endfunction

  // Basis PEs of a group
  function automatic um_pe_count_t group_bpes(um_group_kind_e kind, logic [3:0] order);
    case (kind)
      GROUP_C2R: return {1'b0, order};
      GROUP_R2Z: return {order, 1'b0};
      default:   return '0;
    endcase
  endfunction

  // Everything a group uses, with its columns taken through the map
  // Value and right-basis elements share one pending bit per (row, column),
  // because no sequence needs them apart.
  function automatic um_group_use_t group_use(logic valid, um_group_t group, um_map_t map,
                                              logic [3:0] order, logic wide);
    um_group_use_t usage;
    um_col_mask_t  cols;
    usage = '0;
    usage.valid = valid;
    cols = map_cols(map, group_first(group.kind, group.k), order);
    usage.vpes = group_vpes(group.kind, group.k, order);
    usage.bpes = group_bpes(group.kind, order);
    usage.touch = row_elems(group.s, cols);
    case (group.kind)
      GROUP_C2R: begin
        usage.vbanks = row_banks(group.s, cols, wide);
        usage.lbanks = col_banks(group.s, order, wide);
      end
      GROUP_R2Z: begin
        usage.vbanks = row_banks(group.s, cols, wide) | row_banks(group.t, cols, wide);
        usage.lbanks = col_banks(group.s, order, wide) | col_banks(group.t, order, wide);
        usage.touch |= row_elems(group.t, cols);
      end
      GROUP_MAG, GROUP_DMAG: begin
        usage.vbanks = row_banks(group.s, cols, wide);
        usage.pbanks = row_banks(group.s, cols, wide);
      end
      GROUP_NRM: begin
        usage.pbanks = row_banks(group.s, cols, wide) | row_banks(group.t, cols, wide);
        usage.touch |= row_elems(group.t, cols);
      end
      GROUP_NRMF: begin
        usage.pbanks = row_banks(group.s, cols, wide) | row_banks(group.t, cols, wide);
        usage.sbanks = cols;
        usage.stouch = SCALARS_PER_CTX'(cols);
        usage.touch |= row_elems(group.t, cols);
      end
      GROUP_DPRE, GROUP_DHGM: begin
        usage.pbanks = row_banks(group.s, cols, wide);
        usage.sbanks = cols;
        usage.stouch = SCALARS_PER_CTX'(cols);
      end
      default: begin
        usage.valid = 1'b0;
      end
    endcase
    return usage;
  endfunction

  // Next group of a sequence and the state after it
  // Nothing is emitted in SEG_DECIDE and SEG_DONE, so a pack stops there.
  function automatic um_gen_step_t gen_step(um_gen_t state, logic [3:0] order);
    um_gen_step_t       result;
    logic         [2:0] last_row;
    logic         [3:0] length;
    logic         [6:0] entry;
    logic               sorted;
    last_row = 3'(order - 4'd1);
    length = order - {1'b0, state.k};
    entry = TREE_TABLE[length][state.pair];
    sorted = (state.mode == MODE_SQRD);
    result = '0;
    result.next = state;
    case (state.seg)
      // Magnitudes of row r
      SEG_MAG: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_MAG, k: 3'd0, s: state.row, t: state.row};
        if (state.row == last_row) begin
          result.next.seg  = SEG_NORM;
          result.next.pair = '0;
        end else begin
          result.next.row = state.row + 3'd1;
        end
      end

      // Norm tree over all rows, the last pair writing the scalar file
      SEG_NORM: begin
        entry = TREE_TABLE[order][state.pair];
        result.valid = 1'b1;
        result.group = '{
            kind: entry[6] ? GROUP_NRMF : GROUP_NRM,
            k: 3'd0,
            s: entry[5:3],
            t: entry[2:0]
        };
        if (entry[6]) begin
          result.next.seg = SEG_DECIDE;
          result.next.k   = '0;
        end else begin
          result.next.pair = state.pair + 3'd1;
        end
      end

      // C2R rows of column step k
      SEG_C2R: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_C2R, k: state.k, s: state.row, t: state.row};
        if (state.row != last_row) begin
          result.next.row = state.row + 3'd1;
        end else if (state.k == last_row) begin
          result.next.seg = SEG_DONE;
        end else begin
          result.next.seg  = SEG_TREE;
          result.next.pair = '0;
        end
      end

      // R2Z tree of column step k
      SEG_TREE: begin
        result.valid = 1'b1;
        result.group = '{
            kind: GROUP_R2Z,
            k: state.k,
            s: state.k + entry[5:3],
            t: state.k + entry[2:0]
        };
        if (!entry[6]) begin
          result.next.pair = state.pair + 3'd1;
        end else if (sorted && {1'b0, state.k} + 4'd3 <= order) begin
          result.next.seg = SEG_DMAG;
        end else begin
          result.next.seg = SEG_C2R;
          result.next.k   = state.k + 3'd1;
          result.next.row = state.k + 3'd1;
        end
      end

      // Norm downdate of the columns after position k
      SEG_DMAG: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_DMAG, k: state.k, s: state.k, t: state.k};
        result.next.seg = SEG_DPRE;
      end
      SEG_DPRE: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_DPRE, k: state.k, s: state.k, t: state.k};
        result.next.seg = SEG_DHGM;
      end
      SEG_DHGM: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_DHGM, k: state.k, s: state.k, t: state.k};
        result.next.seg = SEG_DECIDE;
        result.next.k = state.k + 3'd1;
      end

      default: begin
        result.valid = 1'b0;
      end
    endcase
    return result;
  endfunction

  // Generator state of a started context
  function automatic um_gen_t gen_start(um_mode_e mode);
    um_gen_t state;
    state = '0;
    state.mode = mode;
    state.seg = (mode == MODE_SQRD) ? SEG_MAG : SEG_C2R;
    return state;
  endfunction

  // Generator state after a pivot choice
  function automatic um_gen_t gen_resume(um_gen_t state);
    um_gen_t next;
    next = state;
    next.seg = SEG_C2R;
    next.row = state.k;
    next.pair = '0;
    return next;
  endfunction

endpackage
