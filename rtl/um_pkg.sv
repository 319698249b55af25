// Urmia-MDP shared definitions

package um_pkg;

  // Bus widths
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 5;
  localparam int unsigned AXI_MAX_OUTSTANDING = 16;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;

  typedef logic [AXI_ADDR_W-1:0] um_addr_t;
  typedef logic [AXI_DATA_W-1:0] um_beat_t;
  typedef logic [AXI_ID_W-1:0] um_axi_id_t;

  // AXI responses
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Job and ring sizing
  localparam int unsigned NUM_RINGS = 4;
  localparam int unsigned RING_W = 2;
  localparam int unsigned JOB_ENTRIES = 128;
  localparam int unsigned JOB_ID_W = 7;
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned DESC_BURST_MAX = 8;
  localparam int unsigned REC_BURST_MAX = 8;
  localparam int unsigned STAGE_SLOTS = 16;
  localparam int unsigned STAGE_SLOT_W = 4;

  typedef logic [RING_W-1:0] um_ring_t;
  typedef logic [JOB_ID_W-1:0] um_job_id_t;
  typedef logic [RING_IDX_W-1:0] um_ring_idx_t;
  typedef logic [STAGE_SLOT_W-1:0] um_stage_slot_t;

  // Matrix order
  localparam int unsigned ORDER_MIN = 2;
  localparam int unsigned ORDER_MAX = 8;
  localparam int unsigned ORDER_W = 4;
  localparam int unsigned ITER_CAP_MAX = 64;

  typedef logic [ORDER_W-1:0] um_order_t;

  // Internal float
  localparam int unsigned FLT_EXP_W = 8;
  localparam int unsigned FLT_FRAC_W = 18;
  localparam int unsigned FLT_W = 1 + FLT_EXP_W + FLT_FRAC_W;
  localparam int unsigned FLT_BIAS = 127;
  localparam int unsigned CPX_W = 2 * FLT_W;

  typedef struct packed {
    logic                  sign;
    logic [FLT_EXP_W-1:0]  exponent;
    logic [FLT_FRAC_W-1:0] fraction;
  } um_flt_t;

  typedef struct packed {
    um_flt_t im;
    um_flt_t re;
  } um_cpx_t;

  localparam um_flt_t FLT_ZERO = '0;
  localparam um_flt_t FLT_ONE = '{sign: 1'b0, exponent: 8'd127, fraction: '0};
  localparam um_cpx_t CPX_ZERO = '0;
  localparam um_cpx_t CPX_ONE = '{im: FLT_ZERO, re: FLT_ONE};

  // Block scale S added back on store
  localparam int unsigned SCALE_W = 10;
  typedef logic signed [SCALE_W-1:0] um_scale_t;

  // PE fixed point
  localparam int unsigned FIX_W = 26;
  localparam int unsigned FIX_FRAC = 22;
  localparam int unsigned WIDE_W = 32;
  localparam int unsigned CORDIC_ITERS = 20;
  localparam int unsigned DIR_W = CORDIC_ITERS + 1;
  localparam int unsigned DIR_QUAD_BIT = CORDIC_ITERS;

  typedef logic signed [FIX_W-1:0] um_fix_t;
  typedef logic [DIR_W-1:0] um_dir_t;

  // PE constants
  localparam logic [24:0] CORDIC_KINV = 25'd10188014;
  localparam logic [24:0] HYP_GAIN = 25'd10129220;
  localparam logic signed [FIX_W-1:0] HYP_INV = 26'sd5064610;
  localparam logic signed [FIX_W-1:0] FIX_PI = 26'sd13176795;
  localparam logic signed [FIX_W-1:0] FIX_HALF_PI = 26'sd6588397;
  localparam logic signed [FIX_W-1:0] FIX_LN2 = 26'sd2907270;
  localparam logic [24:0] INV_LN2 = 25'd24204406;
  localparam logic [24:0] SCALE_TWO_THIRDS = 25'd11184811;
  localparam logic [24:0] SCALE_FOUR_FIFTHS = 25'd13421773;
  localparam logic [24:0] SCALE_FOUR_SEVENTHS = 25'd9586981;
  localparam um_dir_t DIR_ZERO_WORD = DIR_W'((1 << CORDIC_ITERS) - 1);

  // PE pipeline
  // A lockstep rotation runs PE_LOCK_LAG cycles behind its direction source.
  localparam int unsigned L_PE = 30;
  localparam int unsigned PE_QUAD_STAGE = 2;
  localparam int unsigned PE_ROT_STAGE = 4;
  localparam int unsigned PE_LOCK_LAG = 1;

  // Processing elements and memories
  localparam int unsigned NUM_VPE = 16;
  localparam int unsigned NUM_BPE = 16;
  localparam int unsigned PE_IDX_W = 4;
  localparam int unsigned NUM_BANKS = 16;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned BANK_WORDS = 64;
  localparam int unsigned WORD_W = 6;
  localparam int unsigned NUM_CTX = 32;
  localparam int unsigned CTX_W = 5;
  localparam int unsigned NUM_QUARTERS = 64;
  localparam int unsigned QUARTER_W = 6;
  localparam int unsigned SCALARS_PER_CTX = 32;
  localparam int unsigned SCALAR_IDX_W = 5;
  localparam int unsigned SCALAR_BANKS = 8;
  localparam int unsigned DIRS_PER_CTX = 16;
  localparam int unsigned DIR_IDX_W = 4;
  localparam int unsigned DIR_BANKS = 4;
  localparam int unsigned LOAD_STEPS_MAX = 4;
  localparam int unsigned STEP_IDX_W = 2;

  typedef logic [CTX_W-1:0] um_ctx_id_t;
  typedef logic [QUARTER_W-1:0] um_quarter_t;
  typedef logic [PE_IDX_W-1:0] um_pe_idx_t;
  typedef logic [STEP_IDX_W-1:0] um_step_idx_t;

  // Step timing relative to the issue cycle
  localparam int unsigned STEP_PE_START = 2;
  localparam int unsigned STEP_WB_OFFSET = STEP_PE_START + L_PE + 1;
  localparam int unsigned LOAD_DATA_OFFSET = STEP_WB_OFFSET - 1;
  localparam int unsigned STORE_DATA_OFFSET = 2;
  localparam int unsigned DEP_ISSUE_MAX = 35;

  // Dependent issue
  // The context memory forwards the writes of the last STEP_FWD_DEPTH edges
  // to its reads, so a step that reads a written element can issue
  // STEP_FWD_DEPTH cycles before the write has landed in the banks.
  localparam int unsigned STEP_FWD_DEPTH = 2;
  localparam int unsigned STEP_DEP_ISSUE = STEP_WB_OFFSET + 1 - STEP_FWD_DEPTH;

  // PE operations
  typedef enum logic [3:0] {
    PE_NOP   = 4'd0,
    PE_CVEC  = 4'd1,
    PE_CROT  = 4'd2,
    PE_CROTA = 4'd3,
    PE_HLOG  = 4'd4,
    PE_HGM   = 4'd5,
    PE_HEXP  = 4'd6,
    PE_PRE    = 4'd7,
    PE_COPY   = 4'd8,
    PE_SCALE3 = 4'd9,
    PE_SCALE5 = 4'd10,
    PE_SCALE7 = 4'd11,
    PE_CROTZ  = 4'd12
  } um_pe_op_e;

  // Direction source of a replayed rotation
  typedef enum logic [0:0] {
    DSRC_LOCK  = 1'b0,
    DSRC_STORE = 1'b1
  } um_dsrc_e;

  typedef struct packed {
    logic       valid;
    um_pe_op_e  op;
    um_dsrc_e   dsrc;
    um_pe_idx_t dir_pe;
    logic       mirror;
    logic       half;
  } um_vop_t;

  typedef struct packed {
    logic       valid;
    um_dsrc_e   dsrc;
    um_pe_idx_t dir_pe;
    logic       mirror;
    logic       zpass;
  } um_bop_t;

  // Value PE operands and results
  typedef struct packed {
    um_vop_t ctrl;
    um_flt_t x;
    um_flt_t y;
    um_flt_t z;
    um_dir_t dir;
  } um_vpe_in_t;

  typedef struct packed {
    logic    valid;
    um_flt_t x;
    um_flt_t y;
    um_flt_t z;
    um_dir_t dir;
  } um_vpe_out_t;

  typedef struct packed {
    um_bop_t ctrl;
    um_flt_t x;
    um_flt_t y;
    um_dir_t dir;
  } um_bpe_in_t;

  typedef struct packed {
    logic    valid;
    um_flt_t x;
    um_flt_t y;
  } um_bpe_out_t;

  // Descriptor enums
  typedef enum logic [3:0] {
    MODE_QRD  = 4'd0,
    MODE_SQRD = 4'd1,
    MODE_EVD  = 4'd2,
    MODE_GMD  = 4'd3
  } um_mode_e;

  typedef enum logic [1:0] {
    IN_B16   = 2'd0,
    IN_B32   = 2'd1,
    IN_FIXED = 2'd2
  } um_in_fmt_e;

  typedef enum logic [0:0] {
    OUT_B16 = 1'b0,
    OUT_B32 = 1'b1
  } um_out_fmt_e;

  typedef enum logic [0:0] {
    SHIFT_RAYLEIGH  = 1'b0,
    SHIFT_WILKINSON = 1'b1
  } um_shift_e;

  // Submission descriptor, 32 bytes, one AXI beat
  typedef struct packed {
    logic [63:0] reserved_3;
    logic [7:0]  block_exp;
    logic        reserved_2;
    logic [6:0]  iter_cap;
    logic [3:0]  reserved_1;
    logic        shift_sel;
    logic        out_fmt;
    logic [1:0]  in_fmt;
    logic [3:0]  order;
    logic [3:0]  mode;
    logic [31:0] tag;
    logic [23:0] out_addr_hi;
    um_addr_t    out_addr;
    logic [23:0] in_addr_hi;
    um_addr_t    in_addr;
  } um_desc_t;

  // Completion status
  typedef enum logic [7:0] {
    ST_OK            = 8'd0,
    ST_BAD_MODE      = 8'd1,
    ST_BAD_ORDER     = 8'd2,
    ST_BAD_ITER_CAP  = 8'd3,
    ST_MISALIGNED    = 8'd4,
    ST_WINDOW        = 8'd5,
    ST_NONFINITE     = 8'd6,
    ST_NOT_HERMITIAN = 8'd7,
    ST_READ_ERROR    = 8'd8,
    ST_DESC_ERROR    = 8'd9,
    ST_WRITE_ERROR   = 8'd10,
    ST_ABORTED       = 8'd11,
    ST_UNSUPPORTED   = 8'd12
  } um_status_e;

  localparam int unsigned NUM_STATUS = 13;

  // Completion flags
  localparam int unsigned FLAG_ZERO_LINE = 0;
  localparam int unsigned FLAG_RANK_FALLBACK = 1;
  localparam int unsigned FLAG_ITER_CAP = 2;
  localparam int unsigned FLAG_ROUND_CAP = 3;
  localparam int unsigned FLAG_SATURATED = 4;
  localparam int unsigned FLAG_UNDERFLOW = 5;

  typedef logic [7:0] um_flags_t;
  typedef logic [23:0] um_perm_t;
  typedef logic [7:0] um_iter_t;

  // Completion record, 16 bytes
  typedef struct packed {
    logic [31:0]  reserved;
    um_iter_t     iterations;
    um_perm_t     perm;
    um_flags_t    flags;
    um_status_e   status;
    um_ring_idx_t index;
    logic [31:0]  tag;
  } um_record_t;

  // Job outcome reported to the job queue
  typedef struct packed {
    um_job_id_t job;
    um_status_e status;
    um_flags_t  flags;
    um_perm_t   perm;
    um_iter_t   iterations;
  } um_job_fin_t;

  // Job handed from the job queue to the load unit
  typedef struct packed {
    um_job_id_t  job;
    um_ring_t    ring;
    um_mode_e    mode;
    um_order_t   order;
    um_in_fmt_e  in_fmt;
    um_out_fmt_e out_fmt;
    um_shift_e   shift_sel;
    logic [6:0]  iter_cap;
    logic [7:0]  block_exp;
    um_addr_t    in_addr;
    um_addr_t    out_addr;
  } um_job_t;

  // Context start from the load unit to the sequencer
  typedef struct packed {
    um_addr_t       in_addr;
    um_in_fmt_e     in_fmt;
    logic [7:0]     block_exp;
    um_ctx_id_t     ctx;
    um_quarter_t    quarter;
    um_stage_slot_t slot;
    um_job_id_t     job;
    um_ring_t       ring;
    um_mode_e       mode;
    um_order_t      order;
    um_out_fmt_e    out_fmt;
    um_shift_e      shift_sel;
    logic [6:0]     iter_cap;
    um_scale_t      scale;
    um_flags_t      flags;
    um_addr_t       out_addr;
  } um_ctx_start_t;

  // Load-step request from the sequencer to the load unit
  typedef struct packed {
    um_stage_slot_t slot;
    um_step_idx_t   step;
    logic           last;
  } um_load_req_t;

  // Store reservation from the sequencer to the store unit
  typedef struct packed {
    um_ctx_id_t  ctx;
    um_job_id_t  job;
    um_mode_e    mode;
    um_order_t   order;
    um_out_fmt_e out_fmt;
    um_scale_t   scale;
    um_flags_t   flags;
    um_perm_t    perm;
    um_iter_t    iterations;
    um_addr_t    out_addr;
  } um_store_resv_t;

  // Store-step data from the context memory to the store unit
  typedef struct packed {
    um_ctx_id_t   ctx;
    um_step_idx_t step;
    logic         last;
  } um_store_tag_t;

  // Descriptor fetch between the job queue and the load unit
  typedef struct packed {
    um_ring_t   ring;
    um_addr_t   addr;
    logic [3:0] beats;
  } um_desc_req_t;

  typedef struct packed {
    um_ring_t ring;
    um_beat_t data;
    logic     error;
    logic     last;
  } um_desc_beat_t;

  // Completion-record burst from the job queue to the store unit
  typedef struct packed {
    um_ring_t ring;
    um_addr_t addr;
    logic [3:0] count;
    um_record_t [REC_BURST_MAX-1:0] records;
  } um_rec_req_t;

  typedef struct packed {
    um_ring_t ring;
    logic     error;
  } um_rec_done_t;

  // Ring configuration from the register file
  typedef struct packed {
    logic         enable;
    um_addr_t     sq_base;
    logic [3:0]   sq_log2_size;
    um_ring_idx_t sq_prod;
    um_addr_t     cq_base;
    logic [3:0]   cq_log2_size;
    um_ring_idx_t cq_cons;
    um_addr_t     win_base;
    um_addr_t     win_limit;
    logic [3:0]   weight;
    logic [7:0]   quota;
  } um_ring_cfg_t;

  // Ring state reported to the register file
  typedef struct packed {
    um_ring_idx_t sq_cons;
    um_ring_idx_t cq_prod;
    logic         busy;
    logic         aborting;
    logic         error;
    um_ring_idx_t error_index;
  } um_ring_status_t;

  // Completion event for counters
  typedef struct packed {
    um_ring_t   ring;
    um_status_e status;
  } um_cpl_event_t;

  // Global tolerances
  typedef struct packed {
    logic [5:0] herm_shift;
    logic [5:0] defl_shift;
    logic [5:0] rank_shift;
  } um_glob_cfg_t;

endpackage
