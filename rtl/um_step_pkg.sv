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
  typedef enum logic [5:0] {
    GROUP_C2R     = 6'd0,
    GROUP_R2Z     = 6'd1,
    GROUP_MAG     = 6'd2,
    GROUP_NRM     = 6'd3,
    GROUP_NRMF    = 6'd4,
    GROUP_DMAG    = 6'd5,
    GROUP_DPRE    = 6'd6,
    GROUP_DHGM    = 6'd7,
    GROUP_RC2R    = 6'd8,
    GROUP_RR2Z    = 6'd9,
    GROUP_HLOG    = 6'd10,
    GROUP_GMT     = 6'd11,
    GROUP_GMW     = 6'd12,
    GROUP_GMP     = 6'd13,
    GROUP_EQA     = 6'd14,
    GROUP_EQB     = 6'd15,
    GROUP_EQC     = 6'd16,
    GROUP_EQT     = 6'd17,
    GROUP_EQD     = 6'd18,
    GROUP_EQE     = 6'd19,
    GROUP_EQF     = 6'd20,
    GROUP_EQR     = 6'd21,
    GROUP_EQL     = 6'd22,
    GROUP_EQU0    = 6'd23,
    GROUP_EQU1    = 6'd24,
    GROUP_EQY     = 6'd25,
    GROUP_TC2R    = 6'd26,
    GROUP_TR2Z    = 6'd27,
    GROUP_SHIFT   = 6'd28,
    GROUP_CHAIN   = 6'd29,
    GROUP_REPLAY  = 6'd30,
    GROUP_UNSHIFT = 6'd31,
    GROUP_CC2R    = 6'd32,
    GROUP_CR2Z    = 6'd33,
    GROUP_MU      = 6'd34,
    GROUP_WMID    = 6'd35,
    GROUP_WRAD    = 6'd36,
    GROUP_WPICK   = 6'd37,
    GROUP_DEFL    = 6'd38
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
    SEG_REPLAY   = 5'd20,
    SEG_WINDOW   = 5'd21,
    SEG_DEFL     = 5'd22,
    SEG_TTREE    = 5'd23,
    SEG_TCOL     = 5'd24,
    SEG_CTREE    = 5'd25,
    SEG_MU       = 5'd26,
    SEG_UNSHIFT  = 5'd27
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
    logic [6:0] mask;
    logic       side;
    logic       wilkinson;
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
    logic [DIR_BANKS-1:0]    dbanks;
    um_elem_mask_t           touch;
    um_scalar_mask_t         stouch;
    um_dir_mask_t            dtouch;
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

endpackage
