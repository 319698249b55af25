// Load unit

module um_ld
  import um_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager, read address
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,

    // AXI4 manager, read data
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,

    input um_glob_cfg_t                 glob_cfg_i,
    input logic         [NUM_RINGS-1:0] ring_aborting_i,

    // Descriptor fetch
    input  logic          desc_req_valid_i,
    output logic          desc_req_ready_o,
    input  um_desc_req_t  desc_req_i,
    output logic          desc_beat_valid_o,
    output um_desc_beat_t desc_beat_o,

    // Jobs and outcomes
    input  logic        job_valid_i,
    output logic        job_ready_o,
    input  um_job_t     job_i,
    output logic        fin_valid_o,
    output um_job_fin_t fin_o,

    // Re-read of a context's input, idle when left open
    input  logic                 reread_valid_i = 1'b0,
    output logic                 reread_ready_o,
    input  um_ctx_id_t           reread_ctx_i = '0,
    input  um_job_id_t           reread_job_i = '0,
    input  um_ring_t             reread_ring_i = '0,
    input  um_order_t            reread_order_i = '0,
    input  um_in_fmt_e           reread_fmt_i = IN_B16,
    input  logic           [7:0] reread_block_exp_i = '0,
    input  um_addr_t             reread_addr_i = '0,
    output logic                 reread_done_valid_o,
    output um_ctx_id_t           reread_done_ctx_o,
    output um_status_e           reread_done_status_o,
    output um_stage_slot_t       reread_done_slot_o,
    output um_scale_t            reread_done_scale_o,
    output um_flags_t            reread_done_flags_o,

    // Context start and load steps
    output logic                          start_valid_o,
    input  logic                          start_ready_i,
    output um_ctx_start_t                 start_o,
    input  logic                          load_req_valid_i,
    input  um_load_req_t                  load_req_i,
    output um_cpx_t       [NUM_BANKS-1:0] load_data_o,

    // Context release
    input logic       ctx_free_valid_i,
    input um_ctx_id_t ctx_free_i
);

  `include "um_assert.svh"

  localparam int unsigned SLOTS = STAGE_SLOTS;
  localparam int unsigned WORD_BITS = 58;
  localparam int unsigned STAGE_ADDR_W = $clog2(SLOTS * LOAD_STEPS_MAX);

  // Input reads and slot set-up
  logic                                             in_req_valid;
  logic                                             in_req_ready;
  um_stage_slot_t                                   in_req_slot;
  um_addr_t                                         in_req_addr;
  logic           [          4:0]                   in_req_beats;
  um_in_fmt_e                                       in_req_fmt;
  um_order_t                                        in_req_order;
  logic           [          7:0]                   in_req_block_exp;

  // Input beats
  logic                                             in_beat_valid;
  um_stage_slot_t                                   in_beat_slot;
  um_beat_t                                         in_beat_data;
  logic                                             in_beat_error;

  // Staging writes
  logic           [NUM_BANKS-1:0]                   write_en;
  logic           [NUM_BANKS-1:0][STAGE_ADDR_W-1:0] write_addr;
  logic           [NUM_BANKS-1:0][   WORD_BITS-1:0] write_data;

  // Screening results
  logic                                             done_valid;
  um_stage_slot_t                                   done_slot;
  logic                                             done_error;
  logic                                             done_nonfinite;
  logic                                             done_zero_line;
  logic                                             done_nonzero;
  logic signed    [          8:0]                   done_max_exp;

  // Context claims
  logic                                             claim_valid;
  logic                                             claim_ready;
  logic                                             claim_large;
  um_ctx_id_t                                       claim_ctx;
  um_quarter_t                                      claim_quarter;

  // Staging reads
  logic                                             read_valid;
  um_stage_slot_t                                   read_slot;
  um_step_idx_t                                     read_step;
  um_order_t                                        read_order;
  um_scale_t                                        read_scale;
  logic                                             read_herm;

  // Hermitian screen
  logic                                             check_valid;
  logic                                             check_ready;
  um_stage_slot_t                                   check_slot;
  um_order_t                                        check_order;
  um_scale_t                                        check_scale;
  logic                                             check_read_valid;
  logic                                             check_read_grant;
  um_stage_slot_t                                   check_read_slot;
  um_step_idx_t                                     check_read_step;
  logic                                             check_done_valid;
  um_stage_slot_t                                   check_done_slot;
  logic                                             check_done_fail;
  logic                                             check_done_zero_line;
  logic           [NUM_BANKS-1:0][   WORD_BITS-1:0] raw_word;

  // Only the Hermitian tolerance concerns the load unit
  logic                                             unused_glob_cfg;

  assign unused_glob_cfg = ^{glob_cfg_i.defl_shift, glob_cfg_i.rank_shift};

  um_ld_rd #(
      .SLOTS(SLOTS)
  ) u_rd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_arcache_o  (m_axi_arcache_o),
      .m_axi_arprot_o   (m_axi_arprot_o),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o),
      .desc_req_valid_i (desc_req_valid_i),
      .desc_req_ready_o (desc_req_ready_o),
      .desc_req_i       (desc_req_i),
      .desc_beat_valid_o(desc_beat_valid_o),
      .desc_beat_o      (desc_beat_o),
      .in_req_valid_i   (in_req_valid),
      .in_req_ready_o   (in_req_ready),
      .in_req_slot_i    (in_req_slot),
      .in_req_addr_i    (in_req_addr),
      .in_req_beats_i   (in_req_beats),
      .in_beat_valid_o  (in_beat_valid),
      .in_beat_slot_o   (in_beat_slot),
      .in_beat_data_o   (in_beat_data),
      .in_beat_error_o  (in_beat_error)
  );

  um_ld_beat #(
      .SLOTS(SLOTS)
  ) u_beat (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_valid_i    (in_req_valid),
      .init_slot_i     (in_req_slot),
      .init_fmt_i      (in_req_fmt),
      .init_order_i    (in_req_order),
      .init_block_exp_i(in_req_block_exp),
      .init_beats_i    (in_req_beats),
      .beat_valid_i    (in_beat_valid),
      .beat_slot_i     (in_beat_slot),
      .beat_data_i     (in_beat_data),
      .beat_error_i    (in_beat_error),
      .write_en_o      (write_en),
      .write_addr_o    (write_addr),
      .write_data_o    (write_data),
      .done_valid_o    (done_valid),
      .done_slot_o     (done_slot),
      .done_error_o    (done_error),
      .done_nonfinite_o(done_nonfinite),
      .done_zero_line_o(done_zero_line),
      .done_nonzero_o  (done_nonzero),
      .done_max_exp_o  (done_max_exp)
  );

  um_ld_stage #(
      .SLOTS(SLOTS)
  ) u_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (write_en),
      .write_addr_i(write_addr),
      .write_data_i(write_data),
      .read_valid_i(read_valid),
      .read_slot_i (read_slot),
      .read_step_i (read_step),
      .read_order_i(read_order),
      .read_scale_i(read_scale),
      .read_herm_i (read_herm),
      .load_data_o (load_data_o),
      .raw_word_o  (raw_word)
  );

  um_ld_herm u_herm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .herm_shift_i    (glob_cfg_i.herm_shift),
      .check_valid_i   (check_valid),
      .check_ready_o   (check_ready),
      .check_slot_i    (check_slot),
      .check_order_i   (check_order),
      .check_scale_i   (check_scale),
      .read_valid_o    (check_read_valid),
      .read_grant_i    (check_read_grant),
      .read_slot_o     (check_read_slot),
      .read_step_o     (check_read_step),
      .read_word_i     (raw_word),
      .done_valid_o    (check_done_valid),
      .done_slot_o     (check_done_slot),
      .done_fail_o     (check_done_fail),
      .done_zero_line_o(check_done_zero_line)
  );

  um_ld_ctl #(
      .SLOTS(SLOTS)
  ) u_ctl (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .ring_aborting_i       (ring_aborting_i),
      .job_valid_i           (job_valid_i),
      .job_ready_o           (job_ready_o),
      .job_i                 (job_i),
      .reread_valid_i        (reread_valid_i),
      .reread_ready_o        (reread_ready_o),
      .reread_ctx_i          (reread_ctx_i),
      .reread_job_i          (reread_job_i),
      .reread_ring_i         (reread_ring_i),
      .reread_order_i        (reread_order_i),
      .reread_fmt_i          (reread_fmt_i),
      .reread_block_exp_i    (reread_block_exp_i),
      .reread_addr_i         (reread_addr_i),
      .reread_done_valid_o   (reread_done_valid_o),
      .reread_done_ctx_o     (reread_done_ctx_o),
      .reread_done_status_o  (reread_done_status_o),
      .reread_done_slot_o    (reread_done_slot_o),
      .reread_done_scale_o   (reread_done_scale_o),
      .reread_done_flags_o   (reread_done_flags_o),
      .in_req_valid_o        (in_req_valid),
      .in_req_ready_i        (in_req_ready),
      .in_req_slot_o         (in_req_slot),
      .in_req_addr_o         (in_req_addr),
      .in_req_beats_o        (in_req_beats),
      .in_req_fmt_o          (in_req_fmt),
      .in_req_order_o        (in_req_order),
      .in_req_block_exp_o    (in_req_block_exp),
      .done_valid_i          (done_valid),
      .done_slot_i           (done_slot),
      .done_error_i          (done_error),
      .done_nonfinite_i      (done_nonfinite),
      .done_zero_line_i      (done_zero_line),
      .done_nonzero_i        (done_nonzero),
      .done_max_exp_i        (done_max_exp),
      .check_valid_o         (check_valid),
      .check_ready_i         (check_ready),
      .check_slot_o          (check_slot),
      .check_order_o         (check_order),
      .check_scale_o         (check_scale),
      .check_read_valid_i    (check_read_valid),
      .check_read_grant_o    (check_read_grant),
      .check_read_slot_i     (check_read_slot),
      .check_read_step_i     (check_read_step),
      .check_done_valid_i    (check_done_valid),
      .check_done_slot_i     (check_done_slot),
      .check_done_fail_i     (check_done_fail),
      .check_done_zero_line_i(check_done_zero_line),
      .claim_valid_o         (claim_valid),
      .claim_ready_i         (claim_ready),
      .claim_large_o         (claim_large),
      .claim_ctx_i           (claim_ctx),
      .claim_quarter_i       (claim_quarter),
      .start_valid_o         (start_valid_o),
      .start_ready_i         (start_ready_i),
      .start_o               (start_o),
      .fin_valid_o           (fin_valid_o),
      .fin_o                 (fin_o),
      .load_req_valid_i      (load_req_valid_i),
      .load_req_i            (load_req_i),
      .read_valid_o          (read_valid),
      .read_slot_o           (read_slot),
      .read_step_o           (read_step),
      .read_order_o          (read_order),
      .read_scale_o          (read_scale),
      .read_herm_o           (read_herm)
  );

  um_alloc u_alloc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .claim_valid_i  (claim_valid),
      .claim_ready_o  (claim_ready),
      .claim_large_i  (claim_large),
      .claim_ctx_o    (claim_ctx),
      .claim_quarter_o(claim_quarter),
      .free_valid_i   (ctx_free_valid_i),
      .free_ctx_i     (ctx_free_i)
  );

  // Re-read handshake
  `UM_ASSERT(ld_reread_aligned, reread_valid_i |-> reread_addr_i[4:0] == 5'd0)
  `UM_ASSERT_KNOWN(ld_reread_ready_known, reread_ready_o)
  `UM_ASSERT_KNOWN(ld_reread_done_known, reread_done_valid_o)

`ifndef SYNTHESIS
  // Hold the request while it waits
  localparam int unsigned REREAD_REQUEST_W = CTX_W + JOB_ID_W + RING_W + ORDER_W + 2 + 8
                                           + AXI_ADDR_W;

  logic [REREAD_REQUEST_W-1:0] reread_request;

  assign reread_request = {
    reread_ctx_i,
    reread_job_i,
    reread_ring_i,
    reread_order_i,
    reread_fmt_i,
    reread_block_exp_i,
    reread_addr_i
  };

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(1)

  `UM_ASSERT(ld_reread_stable,
             reread_valid_i && !reread_ready_o |=> !since_reset_q[1] || reread_valid_i && $stable
             (reread_request))

  // Follow the contexts that the sequencer holds and the re-read in flight
  logic       [NUM_CTX-1:0] ctx_held_q;
  logic                     reread_pending_q;
  um_ctx_id_t               reread_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_held_q <= '0;
      reread_pending_q <= 1'b0;
      reread_ctx_q <= '0;
    end else begin
      if (claim_valid && claim_ready) begin
        ctx_held_q[claim_ctx] <= 1'b1;
      end
      if (ctx_free_valid_i) begin
        ctx_held_q[ctx_free_i] <= 1'b0;
      end
      if (reread_done_valid_o) begin
        reread_pending_q <= 1'b0;
      end
      if (reread_valid_i && reread_ready_o) begin
        reread_pending_q <= 1'b1;
        reread_ctx_q <= reread_ctx_i;
      end
    end
  end

  // A context is kept, and never claimed again, until its re-read is answered
  `UM_ASSERT(ld_reread_held, reread_valid_i |-> ctx_held_q[reread_ctx_i])
  `UM_ASSERT(ld_reread_single, reread_valid_i && reread_ready_o |-> !reread_pending_q)
  `UM_ASSERT(ld_reread_not_freed,
             ctx_free_valid_i |-> !(reread_pending_q && ctx_free_i == reread_ctx_q))
  `UM_ASSERT(ld_reread_not_claimed,
             claim_valid && claim_ready |-> !(reread_pending_q && claim_ctx == reread_ctx_q))
  `UM_ASSERT(ld_reread_answered,
             reread_done_valid_o |-> reread_pending_q && reread_done_ctx_o == reread_ctx_q)
`endif

endmodule
