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

  // Group that wrote a scalar entry, for the GMD decision unit
  typedef enum logic [2:0] {
    GMD_SRC_NONE = 3'd0,
    GMD_SRC_G    = 3'd1,
    GMD_SRC_MEAN = 3'd2,
    GMD_SRC_GMP  = 3'd3,
    GMD_SRC_EQC  = 3'd4,
    GMD_SRC_EQT  = 3'd5,
    GMD_SRC_EQU1 = 3'd6
  } um_gmd_src_e;

  typedef struct packed {
    logic [SCALAR_HI_W-1:0] hi;
    um_wsel_t               sel;
    um_gmd_src_e            tag;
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
    um_gmd_src_e            tag;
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
  // Values 26 and up are kept for EVD, which has no sequence yet.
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
    GROUP_HLOG    = 5'd10,
    GROUP_GMT     = 5'd11,
    GROUP_GMW     = 5'd12,
    GROUP_GMP     = 5'd13,
    GROUP_EQA     = 5'd14,
    GROUP_EQB     = 5'd15,
    GROUP_EQC     = 5'd16,
    GROUP_EQT     = 5'd17,
    GROUP_EQD     = 5'd18,
    GROUP_EQE     = 5'd19,
    GROUP_EQF     = 5'd20,
    GROUP_EQR     = 5'd21,
    GROUP_EQL     = 5'd22,
    GROUP_EQU0    = 5'd23,
    GROUP_EQU1    = 5'd24,
    GROUP_EQY     = 5'd25,
    GROUP_TC2R    = 5'd26,
    GROUP_TR2Z    = 5'd27,
    GROUP_SHIFT   = 5'd28,
    GROUP_CHAIN   = 5'd29,
    GROUP_REPLAY  = 5'd30,
    GROUP_UNSHIFT = 5'd31
  } um_group_kind_e;

  // C2R(s, k) and MAG(s) use row s only. R2Z(s, t, k) nulls row t against
  // pivot s, NRM(s, t) adds row t into row s. DMAG, DPRE and DHGM use row k.
  // Columns are named by position and reach memory column m[position].
  // GMD groups: RC2R(k, c) has c in s, RR2Z(k, s, t) nulls column t against
  // column s, HLOG has i in k, GMT has the level in k and GMP the distance.
  // The node groups EQA to EQU1 have the node in k, EQD its target entry in
  // s, and EQY its node set {t, s} from node 1.
  typedef struct packed {
    um_group_kind_e kind;
    logic [2:0]     k;
    logic [2:0]     s;
    logic [2:0]     t;
  } um_group_t;

  // Sequence segments of the generator
  // Values 17 and up are kept for EVD.
  typedef enum logic [4:0] {
    SEG_C2R      = 5'd0,
    SEG_TREE     = 5'd1,
    SEG_MAG      = 5'd2,
    SEG_NORM     = 5'd3,
    SEG_DMAG     = 5'd4,
    SEG_DPRE     = 5'd5,
    SEG_DHGM     = 5'd6,
    SEG_DECIDE   = 5'd7,
    SEG_DONE     = 5'd8,
    SEG_BIDIAG   = 5'd9,
    SEG_RTREE    = 5'd10,
    SEG_RANK     = 5'd11,
    SEG_LOG      = 5'd12,
    SEG_MEAN     = 5'd13,
    SEG_EQUALIZE = 5'd14,
    SEG_ROUND    = 5'd15,
    SEG_START    = 5'd16,
    SEG_TRIDIAG  = 5'd17,
    SEG_SHIFT    = 5'd18,
    SEG_CHAIN    = 5'd19,
    SEG_REPLAY   = 5'd20
  } um_seg_e;

  // Generator state of a context
  // k is the column step (the position being chosen in SEG_DECIDE, the node
  // in SEG_EQUALIZE), row the row of a C2R or MAG loop (the column of an
  // RC2R loop) and pair the pair of a tree, counted over all its rounds.
  // part, active, previous, target and first hold the GMD round plan. round,
  // lo and hi are kept for EVD.
  typedef struct packed {
    um_mode_e   mode;
    um_seg_e    seg;
    logic [2:0] k;
    logic [2:0] row;
    logic [2:0] pair;
    logic [4:0] part;
    logic [7:0] active;
    logic [7:0] previous;
    logic [7:0] target;
    logic       first;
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
    PH_FREE     = 4'd8,
    PH_REREAD   = 4'd9,
    PH_HELD     = 4'd10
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
    logic                          gmd;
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
                                              logic [3:0] order, logic wide, logic gmd);
    um_group_use_t usage;
    um_col_mask_t  cols;
    if (gmd_group(group.kind)) begin
      return gmd_use(valid, group, order, wide);
    end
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
    if (gmd && g_write(group, order)) begin
      usage.sbanks[group.k+3'd1] = 1'b1;
      usage.stouch[log_entry(group.k)] = 1'b1;
    end
    return usage;
  endfunction

  // GMD groups by element and scalar entry
  // A destination of kind OPD_ZERO is not written. Every lane after the first
  // that rotates follows the first lane's direction, and the basis lanes
  // rotate their own elements in place, never mirrored.
  typedef enum logic [2:0] {
    OPD_ZERO = 3'd0,
    OPD_V    = 3'd1,
    OPD_L    = 3'd2,
    OPD_P    = 3'd3,
    OPD_S    = 3'd4
  } um_opd_e;

  typedef struct packed {
    um_opd_e                 kind;
    logic [2:0]              row;
    logic [2:0]              col;
    logic                    im;
    logic [SCALAR_IDX_W-1:0] entry;
  } um_opd_t;

  // xs is a second, scalar destination of x_o and carries no tag
  typedef struct packed {
    logic        valid;
    um_pe_op_e   op;
    logic        half;
    um_gmd_src_e tag;
    um_opd_t     x;
    um_opd_t     y;
    um_opd_t     z;
    um_opd_t     xd;
    um_opd_t     xs;
    um_opd_t     yd;
    um_opd_t     zd;
  } um_lane_t;

  typedef struct packed {
    logic    valid;
    um_opd_t x;
    um_opd_t y;
  } um_blane_t;

  typedef struct packed {
    um_lane_t [NUM_VPE-1:0]  v;
    um_blane_t [NUM_BPE-1:0] b;
    um_opd_t                 clear;
    logic                    clear_re;
    logic                    clear_im;
  } um_gmd_desc_t;

  function automatic logic gmd_group(um_group_kind_e kind);
    return kind inside {[GROUP_RC2R : GROUP_EQY]};
  endfunction

  function automatic um_opd_t opd_elem(um_opd_e kind, logic [2:0] row, logic [2:0] col, logic im);
    return '{kind: kind, row: row, col: col, im: im, entry: '0};
  endfunction

  function automatic um_opd_t opd_entry(logic [SCALAR_IDX_W-1:0] entry);
    return '{kind: OPD_S, row: '0, col: '0, im: 1'b0, entry: entry};
  endfunction

  // Lane of one operation on x, y and z
  function automatic um_lane_t lane_op(um_pe_op_e op, um_opd_t x, um_opd_t y, um_opd_t z);
    um_lane_t lane;
    lane = '0;
    lane.valid = 1'b1;
    lane.op = op;
    lane.x = x;
    lane.y = y;
    lane.z = z;
    return lane;
  endfunction

  // Scalar entries of GMD
  function automatic logic [SCALAR_IDX_W-1:0] log_entry(logic [2:0] i);
    return {2'b01, i + 3'd1};
  endfunction

  function automatic logic [SCALAR_IDX_W-1:0] y_entry(logic [2:0] k);
    return {2'b01, k};
  endfunction

  // Entry T0, T1, T2, T3 or T4 of node k
  function automatic logic [SCALAR_IDX_W-1:0] node_entry(logic [2:0] k, int unsigned which);
    logic [SCALAR_IDX_W-1:0] base;
    case (2'((k - 3'd1) >> 1))
      2'd0:    base = 5'd19;
      2'd1:    base = 5'd22;
      2'd2:    base = 5'd16;
      default: base = 5'd27;
    endcase
    case (which)
      0: return base;
      1: return base + 5'd1;
      2: begin
        if (!k[0]) return {2'b00, k};
        case (k)
          3'd1: return 5'd31;
          3'd3: return 5'd25;
          3'd5: return 5'd30;
          default: return 5'd26;
        endcase
      end
      3: return base + 5'd2;
      default: return y_entry(k);
    endcase
  endfunction

  // Levels of the mean tree
  function automatic logic [2:0] tree_levels(logic [3:0] order);
    if (order <= 4'd2) return 3'd1;
    if (order <= 4'd4) return 3'd2;
    return 3'd3;
  endfunction

  // Entry of node j at level l of the mean tree, leaves at level 0
  function automatic logic [SCALAR_IDX_W-1:0] mean_entry(logic [2:0] level, logic [2:0] j,
                                                         logic [3:0] order);
    if (level == tree_levels(order)) return '0;
    case (level)
      3'd0: return log_entry(j);
      3'd1: return 5'd1 + {2'b00, j};
      default: return 5'd5 + {2'b00, j};
    endcase
  endfunction

  // Operations, operands and destinations of a GMD group
  function automatic um_gmd_desc_t gmd_desc(um_group_t group, logic [3:0] order);
    um_gmd_desc_t    desc;
    logic [2:0]  k;
    logic [2:0]  c;
    logic [3:0]  lane;
    logic [3:0]  count;
    logic [3:0]  width;
    logic [SCALAR_IDX_W-1:0] t0, t1, t2, t3, t4, target;
    logic [7:0] set;
    desc = '0;
    k = group.k;
    c = group.s;
    t0 = node_entry(k, 0);
    t1 = node_entry(k, 1);
    t2 = node_entry(k, 2);
    t3 = node_entry(k, 3);
    t4 = node_entry(k, 4);
    case (group.kind)
      // Column c of row k real, column c of P
      GROUP_RC2R: begin
        desc.v[0] = lane_op(PE_CVEC, opd_elem(OPD_V, k, c, 1'b0), opd_elem(OPD_V, k, c, 1'b1), '0);
        desc.v[0].xd = opd_elem(OPD_V, k, c, 1'b0);
        desc.clear = opd_elem(OPD_V, k, c, 1'b1);
        desc.clear_im = 1'b1;
        for (int unsigned r = 1; r < ORDER_MAX; r++) begin
          if (r > 32'(k) && r < 32'(order)) begin
            lane = 4'(r - 32'(k));
            desc.v[lane] = lane_op(PE_CROT, opd_elem(OPD_V, 3'(r), c, 1'b0),
                                   opd_elem(OPD_V, 3'(r), c, 1'b1), '0);
            desc.v[lane].xd = desc.v[lane].x;
            desc.v[lane].yd = desc.v[lane].y;
          end
        end
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          if (i < 32'(order)) begin
            desc.b[i] = '{
                valid: 1'b1,
                x: opd_elem(OPD_P, 3'(i), c, 1'b0),
                y: opd_elem(OPD_P, 3'(i), c, 1'b1)
            };
          end
        end
      end

      // Column t of row k nulled against column s, columns s and t of P
      GROUP_RR2Z: begin
        desc.v[0] = lane_op(PE_CVEC, opd_elem(OPD_V, k, group.s, 1'b0),
                            opd_elem(OPD_V, k, group.t, 1'b0), '0);
        desc.v[0].xd = desc.v[0].x;
        desc.clear = opd_elem(OPD_V, k, group.t, 1'b0);
        desc.clear_re = 1'b1;
        desc.clear_im = 1'b1;
        for (int unsigned r = 1; r < ORDER_MAX; r++) begin
          for (int unsigned part = 0; part < 2; part++) begin
            if (r > 32'(k) && r < 32'(order)) begin
              lane = 4'(2 * (r - 32'(k)) - 1 + part);
              desc.v[lane] = lane_op(
                  PE_CROT,
                  opd_elem(
                      OPD_V, 3'(r), group.s, part[0]
                  ),
                  opd_elem(
                      OPD_V, 3'(r), group.t, part[0]
                  ),
                  '0
              );
              desc.v[lane].xd = desc.v[lane].x;
              desc.v[lane].yd = desc.v[lane].y;
            end
          end
        end
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          for (int unsigned part = 0; part < 2; part++) begin
            if (i < 32'(order)) begin
              desc.b[2*i+part] = '{
                  valid: 1'b1,
                  x: opd_elem(OPD_P, 3'(i), group.s, part[0]),
                  y: opd_elem(OPD_P, 3'(i), group.t, part[0])
              };
            end
          end
        end
      end

      // Log of G_i
      GROUP_HLOG: begin
        desc.v[0] = lane_op(PE_HLOG, opd_entry(log_entry(k)), '0, '0);
        desc.v[0].zd = opd_entry(log_entry(k));
      end

      // Level k of the mean tree, an absent child read as zero
      GROUP_GMT: begin
        width = 4'((32'(order) + (1 << (k - 1)) - 1) >> (k - 1));
        for (int unsigned j = 0; j < 4; j++) begin
          if (2 * j < 32'(width)) begin
            desc.v[j] = lane_op(PE_PRE, opd_entry(mean_entry(k - 3'd1, 3'(2 * j), order)), '0, '0);
            if (2 * j + 1 < 32'(width)) begin
              desc.v[j].y = opd_entry(mean_entry(k - 3'd1, 3'(2 * j + 1), order));
            end
            desc.v[j].half = 1'b1;
            desc.v[j].xd   = opd_entry(mean_entry(k, 3'(j), order));
            desc.v[j].tag  = (k == tree_levels(order)) ? GMD_SRC_MEAN : GMD_SRC_NONE;
          end
        end
      end

      // m - u_i to V_(i+1), 2m to Y_0
      GROUP_GMW: begin
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          if (i + 1 < 32'(order)) begin
            desc.v[i] = lane_op(PE_PRE, opd_entry('0), opd_entry(log_entry(3'(i))), '0);
            desc.v[i].yd = opd_entry(5'(i + 1));
          end else if (i + 1 == 32'(order)) begin
            desc.v[i] = lane_op(PE_PRE, opd_entry('0), opd_entry('0), '0);
            desc.v[i].xd = opd_entry(y_entry(3'd0));
          end
        end
      end

      // Prefix level of distance k
      GROUP_GMP: begin
        for (int unsigned i = 1; i < ORDER_MAX; i++) begin
          if (i >= 32'(k) && i < 32'(order)) begin
            lane = 4'(i - 32'(k));
            desc.v[lane] = lane_op(PE_PRE, opd_entry(5'(i)), opd_entry(5'(i - 32'(k))), '0);
            desc.v[lane].xd = opd_entry(5'(i));
            desc.v[lane].tag = GMD_SRC_GMP;
          end
        end
      end

      // Block SVD of node k
      GROUP_EQA: begin
        desc.v[0] = lane_op(PE_PRE, opd_elem(OPD_V, k - 3'd1, k - 3'd1, 1'b0),
                            opd_elem(OPD_V, k, k, 1'b0), '0);
        desc.v[0].xd = opd_entry(t0);
        desc.v[0].yd = opd_entry(t1);
      end
      GROUP_EQB: begin
        desc.v[0] = lane_op(PE_CVEC, opd_entry(t0), opd_elem(OPD_V, k - 3'd1, k, 1'b0), '0);
        desc.v[0].xd = opd_entry(t0);
        desc.v[0].zd = opd_entry(t2);
        desc.v[1] = lane_op(PE_CVEC, opd_entry(t1), opd_elem(OPD_V, k - 3'd1, k, 1'b0), '0);
        desc.v[1].xd = opd_entry(t1);
        desc.v[1].zd = opd_entry(t3);
      end
      GROUP_EQC: begin
        desc.v[0] = lane_op(PE_PRE, opd_entry(t0), opd_entry(t1), '0);
        desc.v[0].half = 1'b1;
        desc.v[0].xd = opd_entry(t0);
        desc.v[0].yd = opd_entry(t1);
        desc.v[0].tag = GMD_SRC_EQC;
        desc.v[1] = lane_op(PE_PRE, opd_entry(t2), opd_entry(t3), '0);
        desc.v[1].half = 1'b1;
        desc.v[1].xd = opd_entry(t2);
      end
      GROUP_EQT: begin
        desc.v[0] = lane_op(PE_HEXP, opd_entry(5'(k - 3'd1)), '0, '0);
        desc.v[0].xd = opd_entry(t4);
        desc.v[0].tag = GMD_SRC_EQT;
      end

      // Move the first diagonal element of node k to its target
      GROUP_EQD: begin
        target = (group.s == 3'd0) ? t0 : (group.s == 3'd1) ? t1 : t4;
        desc.v[0] = lane_op(PE_PRE, opd_entry(target), opd_entry(t1), '0);
        desc.v[0].xd = opd_entry(t0);
        desc.v[0].yd = opd_entry(t1);
        desc.v[1] = lane_op(PE_PRE, opd_entry(t0), opd_entry(target), '0);
        desc.v[1].xd = opd_entry(t3);
        desc.v[1].yd = opd_entry(t4);
      end
      GROUP_EQE: begin
        desc.v[0] = lane_op(PE_HGM, opd_entry(t0), opd_entry(t1), '0);
        desc.v[0].xd = opd_entry(t0);
        desc.v[1] = lane_op(PE_HGM, opd_entry(t3), opd_entry(t4), '0);
        desc.v[1].xd = opd_entry(t3);
      end
      GROUP_EQF: begin
        desc.v[0] = lane_op(PE_CROTA, opd_entry(t0), opd_entry(t3), opd_entry(t2));
        desc.v[0].xd = opd_entry(t0);
        desc.v[0].yd = opd_entry(t3);
      end

      // Columns k - 1 and k of rows 0 to k and of P
      GROUP_EQR: begin
        desc.v[0] = lane_op(PE_CVEC, opd_entry(t0), opd_entry(t3), '0);
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          if (i <= 32'(k)) begin
            lane = 4'(i + 1);
            desc.v[lane] = lane_op(PE_CROT, opd_elem(OPD_V, 3'(i), k - 3'd1, 1'b0),
                                   opd_elem(OPD_V, 3'(i), k, 1'b0), '0);
            desc.v[lane].xd = desc.v[lane].x;
            desc.v[lane].yd = desc.v[lane].y;
          end
        end
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          for (int unsigned part = 0; part < 2; part++) begin
            if (i < 32'(order)) begin
              desc.b[2*i+part] = '{
                  valid: 1'b1,
                  x: opd_elem(OPD_P, 3'(i), k - 3'd1, part[0]),
                  y: opd_elem(OPD_P, 3'(i), k, part[0])
              };
            end
          end
        end
      end

      // Rows k - 1 and k from column k - 1 on, columns k - 1 and k of L
      GROUP_EQL: begin
        desc.v[0] = lane_op(
            PE_CVEC,
            opd_elem(
                OPD_V, k - 3'd1, k - 3'd1, 1'b0
            ),
            opd_elem(
                OPD_V, k, k - 3'd1, 1'b0
            ),
            '0
        );
        desc.v[0].xd = desc.v[0].x;
        desc.v[0].xs = opd_entry({2'b00, k});
        desc.clear = opd_elem(OPD_V, k, k - 3'd1, 1'b0);
        desc.clear_re = 1'b1;
        desc.clear_im = 1'b1;
        for (int unsigned col = 1; col < ORDER_MAX; col++) begin
          if (col >= 32'(k) && col < 32'(order)) begin
            lane = 4'(col - 32'(k) + 1);
            desc.v[lane] = lane_op(
                PE_CROT,
                opd_elem(
                    OPD_V, k - 3'd1, 3'(col), 1'b0
                ),
                opd_elem(
                    OPD_V, k, 3'(col), 1'b0
                ),
                '0
            );
            desc.v[lane].xd = desc.v[lane].x;
            desc.v[lane].yd = desc.v[lane].y;
          end
        end
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          for (int unsigned part = 0; part < 2; part++) begin
            if (i < 32'(order)) begin
              desc.b[2*i+part] = '{
                  valid: 1'b1,
                  x: opd_elem(OPD_L, 3'(i), k - 3'd1, part[0]),
                  y: opd_elem(OPD_L, 3'(i), k, part[0])
              };
            end
          end
        end
      end

      // Node update after the round
      GROUP_EQU0: begin
        desc.v[0] = lane_op(PE_HLOG, opd_entry({2'b00, k}), '0, '0);
        desc.v[0].zd = opd_entry({2'b00, k});
      end
      GROUP_EQU1: begin
        desc.v[0] = lane_op(PE_PRE, opd_entry(y_entry(k - 3'd1)), opd_entry({2'b00, k}), '0);
        desc.v[0].yd = opd_entry({2'b00, k});
        desc.v[0].tag = GMD_SRC_EQU1;
      end
      GROUP_EQY: begin
        set   = {1'b0, group.t, group.s, 1'b0};
        count = '0;
        for (int unsigned j = 1; j < ORDER_MAX; j++) begin
          if (set[j]) begin
            desc.v[count] = lane_op(PE_PRE, opd_entry('0), opd_entry(5'(j)), '0);
            desc.v[count].xd = opd_entry(y_entry(3'(j)));
            count = count + 4'd1;
          end
        end
      end
      default: ;
    endcase
    return desc;
  endfunction

  // Banks, elements and entries of one operand or destination
  // A left-basis element takes the pending bit of the value element with the
  // same row and column, which orders EQL after every earlier group on those
  // columns.
  function automatic um_group_use_t opd_use(um_opd_t opd, logic wide);
    um_group_use_t usage;
    usage = '0;
    case (opd.kind)
      OPD_V:   usage.vbanks[elem_bank(opd.row, opd.col, wide)] = 1'b1;
      OPD_L:   usage.lbanks[elem_bank(opd.row, opd.col, wide)] = 1'b1;
      OPD_P:   usage.pbanks[elem_bank(opd.row, opd.col, wide)] = 1'b1;
      OPD_S: begin
        usage.sbanks[opd.entry[SCALAR_BANK_W-1:0]] = 1'b1;
        usage.stouch[opd.entry] = 1'b1;
      end
      default: ;
    endcase
    if (opd.kind inside {OPD_V, OPD_L, OPD_P}) begin
      usage.touch[{opd.row, opd.col}] = 1'b1;
    end
    return usage;
  endfunction

  function automatic um_group_use_t use_merge(um_group_use_t a, um_group_use_t b);
    um_group_use_t joined;
    joined = a;
    joined.vbanks |= b.vbanks;
    joined.lbanks |= b.lbanks;
    joined.pbanks |= b.pbanks;
    joined.sbanks |= b.sbanks;
    joined.touch |= b.touch;
    joined.stouch |= b.stouch;
    return joined;
  endfunction

  function automatic um_group_use_t gmd_use(logic valid, um_group_t group, logic [3:0] order,
                                            logic wide);
    um_group_use_t usage;
    um_gmd_desc_t  desc;
    desc  = gmd_desc(group, order);
    usage = '0;
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      usage.vpes += um_pe_count_t'(desc.v[p].valid);
      if (desc.v[p].valid) begin
        usage = use_merge(usage, opd_use(desc.v[p].x, wide));
        usage = use_merge(usage, opd_use(desc.v[p].y, wide));
        usage = use_merge(usage, opd_use(desc.v[p].z, wide));
        usage = use_merge(usage, opd_use(desc.v[p].xd, wide));
        usage = use_merge(usage, opd_use(desc.v[p].xs, wide));
        usage = use_merge(usage, opd_use(desc.v[p].yd, wide));
        usage = use_merge(usage, opd_use(desc.v[p].zd, wide));
      end
    end
    for (int unsigned p = 0; p < NUM_BPE; p++) begin
      usage.bpes += um_pe_count_t'(desc.b[p].valid);
      if (desc.b[p].valid) begin
        usage = use_merge(usage, opd_use(desc.b[p].x, wide));
        usage = use_merge(usage, opd_use(desc.b[p].y, wide));
      end
    end
    usage = use_merge(usage, opd_use(desc.clear, wide));
    usage.valid = valid;
    return usage;
  endfunction

  // Last nulled offset of the R2Z tree over a list of the given length
  function automatic logic [2:0] tree_last(logic [3:0] length);
    logic [2:0] nulled;
    nulled = '0;
    for (int unsigned pair = 0; pair < ORDER_MAX; pair++) begin
      if (TREE_TABLE[length][pair][6]) begin
        nulled = TREE_TABLE[length][pair][2:0];
      end
    end
    return nulled;
  endfunction

  // Left group of GMD that writes b_kk for the last time, and so G_k
  function automatic logic g_write(um_group_t group, logic [3:0] order);
    logic [2:0] last_row;
    last_row = 3'(order - 4'd1);
    case (group.kind)
      GROUP_C2R: return group.k == last_row && group.s == last_row;
      GROUP_R2Z:
      return group.s == group.k && group.t == group.k + tree_last(order - {1'b0, group.k});
      default: return 1'b0;
    endcase
  endfunction

  // Parts of the equalization in issue order
  // Parts 0 to 7 are round 1 after the mean tree, 9 to 14 the second half of
  // every round and 16 to 21 the first half of every later round. Parts 8,
  // 15 and 22 are decisions.
  localparam int unsigned PARTS = 23;
  localparam logic [4:0] PART_ROUND = 5'd9;
  localparam logic [4:0] PART_NEXT = 5'd16;

  typedef enum logic [1:0] {
    SET_ONE      = 2'd0,
    SET_ACTIVE   = 2'd1,
    SET_PREVIOUS = 2'd2,
    SET_STOP     = 2'd3
  } um_set_e;

  typedef struct packed {
    um_group_kind_e kind;
    um_set_e        set;
    logic           down;
    logic [2:0]     arg;
  } um_part_t;

  function automatic um_part_t part_info(logic [4:0] part);
    case (part)
      5'd0: return '{kind: GROUP_GMW, set: SET_ONE, down: 1'b0, arg: 3'd0};
      5'd1: return '{kind: GROUP_EQA, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      5'd2: return '{kind: GROUP_GMP, set: SET_ONE, down: 1'b0, arg: 3'd1};
      5'd3: return '{kind: GROUP_EQB, set: SET_ACTIVE, down: 1'b1, arg: 3'd0};
      5'd4: return '{kind: GROUP_GMP, set: SET_ONE, down: 1'b0, arg: 3'd2};
      5'd5: return '{kind: GROUP_EQC, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      5'd6: return '{kind: GROUP_GMP, set: SET_ONE, down: 1'b0, arg: 3'd4};
      5'd7: return '{kind: GROUP_EQT, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      5'd9: return '{kind: GROUP_EQY, set: SET_ONE, down: 1'b0, arg: 3'd0};
      5'd10: return '{kind: GROUP_EQD, set: SET_ACTIVE, down: 1'b1, arg: 3'd0};
      5'd11: return '{kind: GROUP_EQE, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      5'd12: return '{kind: GROUP_EQF, set: SET_ACTIVE, down: 1'b1, arg: 3'd0};
      5'd13: return '{kind: GROUP_EQR, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      5'd14: return '{kind: GROUP_EQL, set: SET_ACTIVE, down: 1'b1, arg: 3'd0};
      5'd16: return '{kind: GROUP_EQA, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      5'd17: return '{kind: GROUP_EQU0, set: SET_PREVIOUS, down: 1'b0, arg: 3'd0};
      5'd18: return '{kind: GROUP_EQU1, set: SET_PREVIOUS, down: 1'b1, arg: 3'd0};
      5'd19: return '{kind: GROUP_EQB, set: SET_ACTIVE, down: 1'b1, arg: 3'd0};
      5'd20: return '{kind: GROUP_EQC, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      5'd21: return '{kind: GROUP_EQT, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      default: return '{kind: GROUP_C2R, set: SET_STOP, down: 1'b0, arg: 3'd0};
    endcase
  endfunction

  // Nodes 1 to N - 1
  function automatic logic [7:0] node_mask(logic [3:0] order);
    logic [7:0] nodes;
    for (int unsigned k = 0; k < ORDER_MAX; k++) begin
      nodes[k] = (k >= 1) && (k < 32'(order));
    end
    return nodes;
  endfunction

  // Nodes of EQY: every even node in round 1, else the previous set, up to N - 2
  function automatic logic [7:0] eqy_set(um_gen_t state, logic [3:0] order);
    return (state.first ? 8'b0101_0100 : state.previous) & node_mask(order - 4'd1);
  endfunction

  // Nodes a part runs on, bit 0 alone for a single group
  function automatic logic [7:0] part_set(logic [4:0] part, um_gen_t state, logic [3:0] order);
    um_part_t info;
    info = part_info(part);
    case (info.set)
      SET_ACTIVE: return state.active & node_mask(order);
      SET_PREVIOUS: return state.previous & node_mask(order);
      SET_ONE: begin
        if (info.kind == GROUP_EQY) return {7'd0, eqy_set(state, order) != '0};
        return {7'd0, {1'b0, info.arg} < order};
      end
      default: return '0;
    endcase
  endfunction

  // First node of a set in the given direction, and the node after k
  function automatic logic [2:0] set_first(logic [7:0] set, logic down);
    logic [2:0] node;
    logic       seen;
    node = '0;
    seen = 1'b0;
    for (int unsigned j = 0; j < ORDER_MAX; j++) begin
      if (set[j] && (down || !seen)) begin
        node = 3'(j);
        seen = 1'b1;
      end
    end
    return node;
  endfunction

  function automatic logic [3:0] set_after(logic [7:0] set, logic down, logic [2:0] k);
    logic [3:0] found;
    found = '0;
    for (int unsigned j = 0; j < ORDER_MAX; j++) begin
      if (set[j] && !down && j > 32'(k) && !found[3]) begin
        found = {1'b1, 3'(j)};
      end
      if (set[j] && down && j < 32'(k)) begin
        found = {1'b1, 3'(j)};
      end
    end
    return found;
  endfunction

  // State at the first group of the first non-empty part from a given part on
  function automatic um_gen_t gen_seek(um_gen_t state, logic [4:0] from, logic [3:0] order);
    um_gen_t        next;
    logic           found;
    logic     [7:0] set;
    um_part_t       info;
    next  = state;
    found = 1'b0;
    for (int unsigned p = 0; p < PARTS; p++) begin
      info = part_info(5'(p));
      set  = part_set(5'(p), state, order);
      if (!found && p >= 32'(from)) begin
        if (info.set == SET_STOP) begin
          found = 1'b1;
          next.part = 5'(p);
          next.seg = (p == 15) ? SEG_START : SEG_ROUND;
        end else if (set != '0) begin
          found = 1'b1;
          next.part = 5'(p);
          next.seg = SEG_EQUALIZE;
          next.k = set_first(set, info.down);
        end
      end
    end
    return next;
  endfunction

  // Group of the equalization state
  function automatic um_group_t gmd_part_group(um_gen_t state, logic [3:0] order);
    um_part_t info;
    um_group_t group;
    logic [7:0] set;
    logic [1:0] slot;
    info  = part_info(state.part);
    group = '{kind: info.kind, k: state.k, s: '0, t: '0};
    slot  = 2'((state.k - 3'd1) >> 1);
    case (info.kind)
      GROUP_GMP: group.k = info.arg;
      GROUP_EQD: group.s = {1'b0, state.target[2*slot+:2]};
      GROUP_EQY: begin
        set = eqy_set(state, order);
        group.k = '0;
        group.s = set[3:1];
        group.t = set[6:4];
      end
      default:   ;
    endcase
    return group;
  endfunction

  // Next group of a sequence and the state after it
  // Nothing is emitted in SEG_DECIDE and SEG_DONE, so a pack stops there.
  function automatic um_gen_step_t gen_step(um_gen_t state, logic [3:0] order);
    um_gen_step_t       result;
    logic         [2:0] last_row;
    logic         [3:0] length;
    logic         [6:0] entry;
    logic               sorted;
    logic               gmd;
    logic         [7:0] set;
    logic         [3:0] after;
    um_part_t           info;
    last_row = 3'(order - 4'd1);
    length = order - {1'b0, state.k};
    entry = TREE_TABLE[length][state.pair];
    sorted = (state.mode == MODE_SQRD);
    gmd = (state.mode == MODE_GMD);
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
          result.next.seg = gmd ? SEG_RANK : SEG_DONE;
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
        end else if (gmd) begin
          result.next.seg = SEG_BIDIAG;
          result.next.row = state.k + 3'd1;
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

      // RC2R columns of right step k
      SEG_BIDIAG: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_RC2R, k: state.k, s: state.row, t: state.row};
        if (state.row != last_row) begin
          result.next.row = state.row + 3'd1;
        end else if ({1'b0, state.k} + 4'd3 <= order) begin
          result.next.seg  = SEG_RTREE;
          result.next.pair = '0;
        end else begin
          result.next.seg = SEG_C2R;
          result.next.k   = state.k + 3'd1;
          result.next.row = state.k + 3'd1;
        end
      end

      // RR2Z tree over the columns after k
      SEG_RTREE: begin
        entry = TREE_TABLE[length-4'd1][state.pair];
        result.valid = 1'b1;
        result.group = '{
            kind: GROUP_RR2Z,
            k: state.k,
            s: state.k + 3'd1 + entry[5:3],
            t: state.k + 3'd1 + entry[2:0]
        };
        if (!entry[6]) begin
          result.next.pair = state.pair + 3'd1;
        end else begin
          result.next.seg = SEG_C2R;
          result.next.k   = state.k + 3'd1;
          result.next.row = state.k + 3'd1;
        end
      end

      // Logs of the diagonal and the mean tree
      SEG_LOG: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_HLOG, k: state.row, s: '0, t: '0};
        if (state.row != last_row) begin
          result.next.row = state.row + 3'd1;
        end else begin
          result.next.seg = SEG_MEAN;
          result.next.k   = 3'd1;
        end
      end
      SEG_MEAN: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_GMT, k: state.k, s: '0, t: '0};
        if (state.k != tree_levels(order)) begin
          result.next.k = state.k + 3'd1;
        end else begin
          result.next = gen_seek(state, '0, order);
        end
      end

      // Equalization, part by part
      SEG_EQUALIZE: begin
        info = part_info(state.part);
        set = part_set(state.part, state, order);
        after = set_after(set, info.down, state.k);
        result.valid = 1'b1;
        result.group = gmd_part_group(state, order);
        if (info.set != SET_ONE && after[3]) begin
          result.next.k = after[2:0];
        end else begin
          result.next = gen_seek(state, state.part + 5'd1, order);
        end
      end

      default: begin
        result.valid = 1'b0;
      end
    endcase
    return result;
  endfunction

  // Decision segments, where a pack stops and the context asks
  function automatic logic seg_decides(um_seg_e seg);
    return seg inside {SEG_DECIDE, SEG_RANK, SEG_ROUND, SEG_START};
  endfunction

  // State after a GMD answer: the rank test passed, a round planned or a
  // round started
  function automatic um_gen_t gen_gmd_answer(um_gen_t state, logic [DEC_PAYLOAD_W-1:0] payload,
                                             logic [3:0] order);
    um_gen_t next;
    next = state;
    case (state.seg)
      SEG_RANK: begin
        next.seg = SEG_LOG;
        next.row = '0;
        next.active = 8'b1010_1010 & node_mask(order);
        next.previous = '0;
        next.target = '0;
        next.first = 1'b1;
      end
      SEG_ROUND: begin
        next.active = payload[7:0];
        next.target = payload[15:8];
        next = gen_seek(next, PART_ROUND, order);
      end
      default: begin
        next.previous = state.active;
        next.active = payload[7:0];
        next.first = 1'b0;
        next = gen_seek(next, PART_NEXT, order);
      end
    endcase
    return next;
  endfunction

  // Generator state of a started context
  // A GMD job with a zero line runs as sorted QRD from the start.
  function automatic um_gen_t gen_start(um_mode_e mode, logic zero_line = 1'b0);
    um_gen_t state;
    state = '0;
    state.mode = (mode == MODE_GMD && zero_line) ? MODE_SQRD : mode;
    state.seg = (state.mode == MODE_SQRD) ? SEG_MAG : SEG_C2R;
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
