// Step sequencer

module um_seq
  import um_pkg::*;
  import um_step_pkg::*;
  import um_seq_gmd_pkg::*;
  import um_seq_evd_pkg::*;
  import um_seq_gen_pkg::*;
  import um_seq_flow_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input um_glob_cfg_t                 glob_cfg_i,
    input logic         [NUM_RINGS-1:0] ring_aborting_i,

    // Context start and release
    input  logic          start_valid_i,
    output logic          start_ready_o,
    input  um_ctx_start_t start_i,
    output logic          load_req_valid_o,
    output um_load_req_t  load_req_o,
    output logic          ctx_free_valid_o,
    output um_ctx_id_t    ctx_free_o,

    // Steps
    output logic     step_valid_o,
    output um_step_t step_o,
    input  um_wb_t   wb_i,

    // Store reservation
    output logic           resv_valid_o,
    input  logic           resv_ready_i,
    output um_store_resv_t resv_o,

    // Decisions
    output logic        dec_req_valid_o,
    output um_dec_req_t dec_req_o,
    input  logic        dec_rsp_valid_i,
    input  um_dec_rsp_t dec_rsp_i,
    input  logic        gmd_rsp_valid_i,
    input  um_dec_rsp_t gmd_rsp_i,
    input  logic        evd_rsp_valid_i,
    input  um_dec_rsp_t evd_rsp_i,

    // Re-read of a GMD job that restarts as sorted QRD
    output logic                 reread_valid_o,
    input  logic                 reread_ready_i,
    output um_ctx_id_t           reread_ctx_o,
    output um_job_id_t           reread_job_o,
    output um_ring_t             reread_ring_o,
    output um_order_t            reread_order_o,
    output um_in_fmt_e           reread_fmt_o,
    output logic           [7:0] reread_block_exp_o,
    output um_addr_t             reread_addr_o,
    input  logic                 reread_done_valid_i,
    input  um_ctx_id_t           reread_done_ctx_i,
    input  um_status_e           reread_done_status_i,
    input  um_stage_slot_t       reread_done_slot_i,
    input  um_scale_t            reread_done_scale_i,
    input  um_flags_t            reread_done_flags_i,

    // Aborted jobs and failed re-reads
    output logic        fin_valid_o,
    output um_job_fin_t fin_o
);

  `include "um_assert.svh"

  // Check the dependent-issue budget
  if (STEP_DEP_ISSUE > DEP_ISSUE_MAX) begin : g_budget
    $error("um_seq: dependent issue after %0d cycles exceeds %0d", STEP_DEP_ISSUE, DEP_ISSUE_MAX);
  end

  // Context table
  um_phase_e       [     NUM_CTX-1:0] phase_q;
  um_ctx_start_t   [     NUM_CTX-1:0] job_q;
  um_gen_t         [     NUM_CTX-1:0] gen_q;
  um_map_t         [     NUM_CTX-1:0] map_q;
  um_packed_t      [     NUM_CTX-1:0] next_q;
  um_packed_t      [     NUM_CTX-1:0] spare_q;
  um_elem_mask_t   [     NUM_CTX-1:0] pending_q;
  um_scalar_mask_t [     NUM_CTX-1:0] spending_q;
  um_dir_mask_t    [     NUM_CTX-1:0] dpending_q;
  ctx_vec_t                           need_pack_q;
  ctx_vec_t                           packing_q;
  inflight_vec_t                      inflight_q;
  ctx_vec_t                           aborted_q;
  ctx_vec_t                           live_q;
  ctx_vec_t                           ready_q;
  um_iter_t        [     NUM_CTX-1:0] iter_q;
  um_status_e      [     NUM_CTX-1:0] status_q;
  um_layout_t      [     NUM_CTX-1:0] layout;
  ctx_vec_t                           abort_now;
  logic            [   NUM_RINGS-1:0] aborting_q;

  // Select, hold and commit stages
  logic                               sel_valid;
  um_ctx_id_t                         sel_ctx;
  ctx_vec_t                           grant;
  ctx_vec_t                           last_sel_q;
  um_packed_t                         sel_next;
  um_flight_t                         expand_step;
  logic                               issue_valid;
  um_step_issue_t                     issue;
  logic                               hold_valid_q;
  um_ctx_id_t                         hold_ctx_q;
  um_step_kind_e                      hold_kind_q;
  logic                               commit_valid_q;
  um_ctx_id_t                         commit_ctx_q;
  um_step_kind_e                      commit_kind_q;
  um_step_idx_t                       commit_index_q;
  logic                               commit_last_q;
  logic                               commit_done_q;
  logic                               commit_decide_q;

  // Packer
  logic                               pick_valid;
  um_ctx_id_t                         pick_ctx;
  um_gen_t                            pick_gen;
  um_map_t                            pick_map;
  um_order_t                          pick_order;
  logic                               pick_wide;
  logic                               packed_valid;
  um_ctx_id_t                         packed_ctx;
  um_packed_t                         packed_step;
  um_gen_t                            packed_gen;

  // Decisions
  logic                               rsp_valid_q;
  um_ctx_id_t                         rsp_ctx_q;
  um_map_t                            rsp_map;
  logic                               gmd_valid_q;
  um_dec_rsp_t                        gmd_rsp_q;
  logic                               evd_valid_q;
  um_dec_rsp_t                        evd_rsp_q;
  um_gen_t                            gmd_next;
  um_gen_t                            evd_next;

  // Steps in flight
  um_flight_t      [FLIGHT_DEPTH-1:0] flight_q;
  um_flight_t                         write_tap;
  logic                               clear_valid;
  um_ctx_id_t                         clear_ctx;
  um_elem_mask_t                      clear_mask;
  um_scalar_mask_t                    clear_smask;
  um_dir_mask_t                       clear_dmask;
  logic                               retire_valid;
  um_ctx_id_t                         retire_ctx;
  um_step_kind_e                      retire_kind;
  um_step_write_t                     write;
  logic                               load_req_valid_q;

  // Reservation and release
  logic                               resv_valid_q;
  um_ctx_id_t                         resv_ctx_q;
  logic                               resv_pick_valid;
  um_ctx_id_t                         resv_pick;
  logic                               free_pick_valid;
  um_ctx_id_t                         free_pick;
  logic                               free_valid_q;
  um_ctx_id_t                         free_ctx_q;
  logic                               free_out_valid_q;
  um_ctx_id_t                         free_out_ctx_q;

  // Re-read
  logic                               reread_valid_q;
  um_ctx_id_t                         reread_ctx_q;
  logic                               done_valid_q;
  um_ctx_id_t                         done_ctx_q;
  um_status_e                         done_status_q;
  um_stage_slot_t                     done_slot_q;
  um_scale_t                          done_scale_q;
  um_flags_t                          done_flags_q;

  logic                               unused_cfg;
  assign unused_cfg = ^glob_cfg_i;

  // Context table
  um_seq_ctx u_ctx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_aborting_i  (ring_aborting_i),
      .start_valid_i    (start_valid_i),
      .start_ready_o    (start_ready_o),
      .start_i          (start_i),
      .grant_i          (grant),
      .hold_valid_i     (hold_valid_q),
      .hold_ctx_i       (hold_ctx_q),
      .commit_valid_i   (commit_valid_q),
      .commit_ctx_i     (commit_ctx_q),
      .commit_kind_i    (commit_kind_q),
      .commit_index_i   (commit_index_q),
      .commit_last_i    (commit_last_q),
      .commit_done_i    (commit_done_q),
      .commit_decide_i  (commit_decide_q),
      .clear_valid_i    (clear_valid),
      .clear_ctx_i      (clear_ctx),
      .clear_mask_i     (clear_mask),
      .clear_smask_i    (clear_smask),
      .clear_dmask_i    (clear_dmask),
      .retire_valid_i   (retire_valid),
      .retire_ctx_i     (retire_ctx),
      .pick_valid_o     (pick_valid),
      .pick_ctx_o       (pick_ctx),
      .pick_gen_o       (pick_gen),
      .pick_map_o       (pick_map),
      .pick_order_o     (pick_order),
      .pick_wide_o      (pick_wide),
      .packed_valid_i   (packed_valid),
      .packed_ctx_i     (packed_ctx),
      .packed_step_i    (packed_step),
      .packed_gen_i     (packed_gen),
      .rsp_valid_i      (rsp_valid_q),
      .rsp_ctx_i        (rsp_ctx_q),
      .rsp_map_i        (rsp_map),
      .gmd_valid_i      (gmd_valid_q),
      .gmd_rsp_i        (gmd_rsp_q),
      .gmd_next_i       (gmd_next),
      .evd_valid_i      (evd_valid_q),
      .evd_rsp_i        (evd_rsp_q),
      .evd_next_i       (evd_next),
      .resv_pick_valid_i(resv_pick_valid),
      .resv_pick_i      (resv_pick),
      .resv_valid_i     (resv_valid_q),
      .resv_ready_i     (resv_ready_i),
      .resv_ctx_i       (resv_ctx_q),
      .free_pick_valid_i(free_pick_valid),
      .free_pick_i      (free_pick),
      .reread_valid_i   (reread_valid_q),
      .reread_ready_i   (reread_ready_i),
      .reread_ctx_i     (reread_ctx_q),
      .done_valid_i     (done_valid_q),
      .done_ctx_i       (done_ctx_q),
      .done_status_i    (done_status_q),
      .done_slot_i      (done_slot_q),
      .done_scale_i     (done_scale_q),
      .done_flags_i     (done_flags_q),
      .phase_o          (phase_q),
      .job_o            (job_q),
      .gen_o            (gen_q),
      .map_o            (map_q),
      .next_o           (next_q),
      .spare_o          (spare_q),
      .pending_o        (pending_q),
      .spending_o       (spending_q),
      .dpending_o       (dpending_q),
      .need_pack_o      (need_pack_q),
      .packing_o        (packing_q),
      .inflight_o       (inflight_q),
      .aborted_o        (aborted_q),
      .live_o           (live_q),
      .ready_o          (ready_q),
      .iter_o           (iter_q),
      .status_o         (status_q),
      .layout_o         (layout),
      .abort_now_o      (abort_now),
      .aborting_o       (aborting_q)
  );

  // Select, hold and commit stages
  um_seq_select u_select (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_i         (ready_q),
      .next_i          (next_q),
      .job_i           (job_q),
      .gen_i           (gen_q),
      .map_i           (map_q),
      .layout_i        (layout),
      .sel_valid_o     (sel_valid),
      .sel_ctx_o       (sel_ctx),
      .sel_next_o      (sel_next),
      .grant_o         (grant),
      .last_sel_o      (last_sel_q),
      .expand_step_o   (expand_step),
      .hold_valid_o    (hold_valid_q),
      .hold_ctx_o      (hold_ctx_q),
      .hold_kind_o     (hold_kind_q),
      .commit_valid_o  (commit_valid_q),
      .commit_ctx_o    (commit_ctx_q),
      .commit_kind_o   (commit_kind_q),
      .commit_index_o  (commit_index_q),
      .commit_last_o   (commit_last_q),
      .commit_done_o   (commit_done_q),
      .commit_decide_o (commit_decide_q),
      .flight_o        (flight_q),
      .clear_valid_o   (clear_valid),
      .clear_ctx_o     (clear_ctx),
      .clear_mask_o    (clear_mask),
      .clear_smask_o   (clear_smask),
      .clear_dmask_o   (clear_dmask),
      .retire_valid_o  (retire_valid),
      .retire_ctx_o    (retire_ctx),
      .retire_kind_o   (retire_kind),
      .write_tap_o     (write_tap),
      .load_req_valid_o(load_req_valid_q),
      .load_req_o      (load_req_o)
  );

  um_seq_issue u_issue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (expand_step),
      .valid_o(issue_valid),
      .issue_o(issue)
  );

  // Packer
  um_seq_pack u_pack (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (pick_valid),
      .ctx_i   (pick_ctx),
      .gen_i   (pick_gen),
      .map_i   (pick_map),
      .order_i (pick_order),
      .wide_i  (pick_wide),
      .valid_o (packed_valid),
      .ctx_o   (packed_ctx),
      .packed_o(packed_step),
      .gen_o   (packed_gen)
  );

  // Write half of the steps in flight
  um_seq_write u_write (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (write_tap),
      .write_o(write)
  );

  // Decisions
  um_seq_decide u_decide (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .commit_valid_i (commit_valid_q),
      .commit_ctx_i   (commit_ctx_q),
      .commit_kind_i  (commit_kind_q),
      .commit_decide_i(commit_decide_q),
      .job_i          (job_q),
      .gen_i          (gen_q),
      .map_i          (map_q),
      .layout_i       (layout),
      .dec_req_valid_o(dec_req_valid_o),
      .dec_req_o      (dec_req_o),
      .dec_rsp_valid_i(dec_rsp_valid_i),
      .dec_rsp_i      (dec_rsp_i),
      .gmd_rsp_valid_i(gmd_rsp_valid_i),
      .gmd_rsp_i      (gmd_rsp_i),
      .evd_rsp_valid_i(evd_rsp_valid_i),
      .evd_rsp_i      (evd_rsp_i),
      .rsp_valid_o    (rsp_valid_q),
      .rsp_ctx_o      (rsp_ctx_q),
      .rsp_map_o      (rsp_map),
      .gmd_valid_o    (gmd_valid_q),
      .gmd_rsp_o      (gmd_rsp_q),
      .gmd_next_o     (gmd_next),
      .evd_valid_o    (evd_valid_q),
      .evd_rsp_o      (evd_rsp_q),
      .evd_next_o     (evd_next)
  );

  // Reservation, release and re-read
  um_seq_release u_release (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .phase_i             (phase_q),
      .job_i               (job_q),
      .gen_i               (gen_q),
      .map_i               (map_q),
      .iter_i              (iter_q),
      .status_i            (status_q),
      .aborted_i           (aborted_q),
      .packing_i           (packing_q),
      .inflight_i          (inflight_q),
      .aborting_i          (aborting_q),
      .resv_valid_o        (resv_valid_q),
      .resv_ready_i        (resv_ready_i),
      .resv_o              (resv_o),
      .resv_ctx_o          (resv_ctx_q),
      .resv_pick_valid_o   (resv_pick_valid),
      .resv_pick_o         (resv_pick),
      .free_pick_valid_o   (free_pick_valid),
      .free_pick_o         (free_pick),
      .free_valid_o        (free_valid_q),
      .free_ctx_o          (free_ctx_q),
      .ctx_free_valid_o    (free_out_valid_q),
      .ctx_free_o          (free_out_ctx_q),
      .fin_valid_o         (fin_valid_o),
      .fin_o               (fin_o),
      .reread_valid_o      (reread_valid_q),
      .reread_ready_i      (reread_ready_i),
      .reread_ctx_o        (reread_ctx_q),
      .reread_job_o        (reread_job_o),
      .reread_ring_o       (reread_ring_o),
      .reread_order_o      (reread_order_o),
      .reread_fmt_o        (reread_fmt_o),
      .reread_block_exp_o  (reread_block_exp_o),
      .reread_addr_o       (reread_addr_o),
      .reread_done_valid_i (reread_done_valid_i),
      .reread_done_ctx_i   (reread_done_ctx_i),
      .reread_done_status_i(reread_done_status_i),
      .reread_done_slot_i  (reread_done_slot_i),
      .reread_done_scale_i (reread_done_scale_i),
      .reread_done_flags_i (reread_done_flags_i),
      .done_valid_o        (done_valid_q),
      .done_ctx_o          (done_ctx_q),
      .done_status_o       (done_status_q),
      .done_slot_o         (done_slot_q),
      .done_scale_o        (done_scale_q),
      .done_flags_o        (done_flags_q)
  );

  // Drive the outputs
  assign step_valid_o = issue_valid;
  assign step_o.issue = issue;
  assign step_o.write = write;
  assign load_req_valid_o = load_req_valid_q;
  assign resv_valid_o = resv_valid_q;
  assign reread_valid_o = reread_valid_q;
  assign reread_ctx_o = reread_ctx_q;
  assign ctx_free_valid_o = free_out_valid_q;
  assign ctx_free_o = free_out_ctx_q;

  // Sink the signals that only the testbench and the bound properties read
  logic unused_stages;
  assign unused_stages = ^{abort_now, sel_next, last_sel_q, hold_kind_q, flight_q, free_valid_q, free_ctx_q};

  // Invariants
  `UM_ASSERT(
      seq_no_pending_read,
      sel_valid && sel_next.kind == STEP_COMPUTE |-> (sel_next.touch & pending_q[sel_ctx]) == '0)
  `UM_ASSERT(seq_store_idle, sel_valid && sel_next.kind == STEP_STORE |-> inflight_q[sel_ctx] == '0)
  `UM_ASSERT(seq_free_live, free_pick_valid |-> live_q[free_pick])
  `UM_ASSERT(
      seq_free_drained,
      free_pick_valid |-> inflight_q[free_pick] == '0 && pending_q[free_pick] == '0 && spending_q[free_pick] == '0 && dpending_q[free_pick] == '0 && !packing_q[free_pick] && !need_pack_q[free_pick])
  `UM_ASSERT(
      seq_no_pending_entry,
      sel_valid && sel_next.kind == STEP_COMPUTE |-> (sel_next.stouch & spending_q[sel_ctx]) == '0 && (sel_next.dtouch & dpending_q[sel_ctx]) == '0)
  `UM_ASSERT(seq_decide_silent, sel_valid |-> phase_q[sel_ctx] != PH_DECIDE)
  `UM_ASSERT(seq_pack_computing, packed_valid |-> phase_q[packed_ctx] inside {PH_COMPUTE, PH_DRAIN})
  `UM_ASSERT(
      seq_spare_behind,
      pick_valid |-> !spare_q[pick_ctx].valid || sel_valid && sel_ctx == pick_ctx || hold_valid_q && hold_ctx_q == pick_ctx || commit_valid_q && commit_ctx_q == pick_ctx)

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(ISSUE_LEAD)

  // Tie the pending clear, the retirement, the write half and wb together
  `UM_ASSERT(seq_retire_after_clear,
             since_reset_q[STEP_FWD_DEPTH] |-> retire_valid == $past(clear_valid, STEP_FWD_DEPTH)
             && (!retire_valid || retire_ctx == $past(clear_ctx, STEP_FWD_DEPTH)))
  `UM_ASSERT(
      seq_write_slot,
      retire_valid |-> ##(ISSUE_LEAD-1) !since_reset_q[ISSUE_LEAD-1] || write.valid && write.ctx == $past
      (retire_ctx, ISSUE_LEAD - 1))
  `UM_ASSERT(seq_write_expected, since_reset_q[ISSUE_LEAD-1] && write.valid |-> $past
                                 (retire_valid, ISSUE_LEAD - 1))
  `UM_ASSERT(
      seq_writeback_slot,
      retire_valid |-> ##ISSUE_LEAD !since_reset_q[ISSUE_LEAD] || wb_i.valid && wb_i.ctx == $past
      (retire_ctx, ISSUE_LEAD))
  `UM_ASSERT(seq_writeback_expected, since_reset_q[ISSUE_LEAD] && wb_i.valid |-> $past
                                     (retire_valid, ISSUE_LEAD) && wb_i.kind == $past(retire_kind,
                                                                                      ISSUE_LEAD))
  `UM_ASSERT(seq_load_req_issue, load_req_valid_q == (issue_valid && issue.kind == STEP_LOAD))
  `UM_ASSERT(seq_free_after_write,
             free_out_valid_q |-> !(write.valid && write.ctx == free_out_ctx_q))

  for (genvar x = 0; x < NUM_CTX; x++) begin : g_ctx_check
    `UM_ASSERT(seq_inflight_no_wrap,
               sel_valid && sel_ctx == CTX_W'(x) && sel_next.kind != STEP_STORE
               |-> inflight_q[x] != INFLIGHT_MAX)
  end

endmodule
