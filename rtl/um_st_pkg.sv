// Store unit definitions

package um_st_pkg;

  import um_pkg::*;

  // Output buffer rows, one store step of V, L and P each
  localparam int unsigned ST_ROWS = 16;
  localparam int unsigned ST_ROW_W = 4;
  localparam int unsigned ST_JOB_ROWS = LOAD_STEPS_MAX;
  localparam int unsigned ST_POOLS = 3;
  localparam int unsigned POOL_V = 0;
  localparam int unsigned POOL_L = 1;
  localparam int unsigned POOL_P = 2;

  // Output slots are write IDs 0 to 15, records use 16 + ring
  localparam int unsigned ST_SLOTS = 16;
  localparam int unsigned ST_SLOT_W = 4;
  localparam int unsigned ST_WRITE_IDS = ST_SLOTS + NUM_RINGS;
  localparam logic [AXI_ID_W-1:0] ST_REC_ID_BASE = AXI_ID_W'(ST_SLOTS);

  // Beat assembly
  localparam int unsigned ST_LANES = 8;
  localparam int unsigned ST_PARTS = 2 * ST_LANES;
  localparam int unsigned ST_OUT_DEPTH = 8;
  localparam int unsigned ST_TXN_DEPTH = AXI_MAX_OUTSTANDING;
  localparam int unsigned ST_MAT_BEATS_W = 5;
  localparam int unsigned ST_BEATS_W = 6;
  localparam int unsigned ST_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned ST_PAGE_BEATS = 4096 / ST_BEAT_BYTES;
  localparam int unsigned ST_REC_BYTES = 16;

  typedef logic [ST_ROW_W-1:0] um_st_row_t;
  typedef logic [ST_SLOT_W-1:0] um_st_slot_t;
  typedef logic [ST_BEATS_W-1:0] um_st_beats_t;
  typedef logic [ST_MAT_BEATS_W-1:0] um_st_mat_beats_t;

  // Buffered job, indexed by its first row
  typedef struct packed {
    um_job_id_t                   job;
    um_order_t                    order;
    um_out_fmt_e                  out_fmt;
    um_scale_t                    scale;
    um_flags_t                    flags;
    um_perm_t                     perm;
    um_iter_t                     iterations;
    um_addr_t                     out_addr;
    um_st_row_t [ST_JOB_ROWS-1:0] rows;
    logic                         large_ctx;
    logic                         pivoted;
    logic                         perm_basis;
    logic                         right_basis;
    um_st_mat_beats_t             mat_beats;
    logic                         split;
    um_st_beats_t                 first_beats;
    um_st_beats_t                 second_beats;
  } um_st_job_t;

  // Write transaction handed to the beat generator
  typedef struct packed {
    um_st_row_t   job;
    um_st_slot_t  slot;
    um_st_beats_t beats;
    logic         first;
    logic         last;
  } um_st_txn_t;

  // Output slot, held from the first AW to the last B
  typedef struct packed {
    um_job_id_t job;
    um_flags_t  flags;
    um_perm_t   perm;
    um_iter_t   iterations;
    logic [1:0] parts;
    logic       error;
  } um_st_slot_entry_t;

  // W order entry, one per AW
  typedef struct packed {
    logic         record;
    um_st_beats_t beats;
  } um_st_word_t;

  // Head of the ready queue, copied from the job table
  typedef struct packed {
    um_job_id_t   job;
    um_flags_t    flags;
    um_perm_t     perm;
    um_iter_t     iterations;
    um_addr_t     out_addr;
    logic         split;
    um_st_beats_t first_beats;
    um_st_beats_t second_beats;
  } um_st_head_t;

  // Record bursts held from rec_req to rec_done
  localparam int unsigned ST_REC_BURSTS = 4;
  localparam int unsigned ST_REC_IDX_W = $clog2(ST_REC_BURSTS);
  localparam int unsigned ST_REC_PTR_W = ST_REC_IDX_W + 1;
  localparam int unsigned ST_REC_BEATS = (REC_BURST_MAX + 2) / 2;
  localparam int unsigned ST_REC_HALVES = 2 * ST_REC_BEATS;

  typedef logic [ST_REC_PTR_W-1:0] um_st_rec_ptr_t;

  // Record burst laid out on its beats, a record per half beat
  typedef struct packed {
    um_ring_t                       ring;
    logic [AXI_ADDR_W-1:5]          beat_addr;
    logic [2:0]                     beats;
    logic [ST_REC_HALVES-1:0]       strobe;
    um_record_t [ST_REC_HALVES-1:0] halves;
  } um_st_rec_t;

  // Write address and data at the ports
  typedef struct packed {
    um_axi_id_t id;
    um_addr_t   addr;
    logic [7:0] len;
  } um_st_aw_t;

  typedef struct packed {
    um_beat_t              data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } um_st_w_t;

  // Elements of an N x N matrix
  function automatic logic [6:0] order_square(um_order_t order);
    case (order)
      4'd2:    return 7'd4;
      4'd3:    return 7'd9;
      4'd4:    return 7'd16;
      4'd5:    return 7'd25;
      4'd6:    return 7'd36;
      4'd7:    return 7'd49;
      default: return 7'd64;
    endcase
  endfunction

  // Beats of one matrix, padded to 32 bytes
  function automatic um_st_mat_beats_t matrix_beats(um_order_t order, um_out_fmt_e fmt);
    logic [7:0] square;
    square = {1'b0, order_square(order)};
    if (fmt == OUT_B32) begin
      return ST_MAT_BEATS_W'((square + 8'd3) >> 2);
    end
    return ST_MAT_BEATS_W'((square + 8'd7) >> 3);
  endfunction

endpackage
