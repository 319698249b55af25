// Urmia-MDP top level

module um_mdp
  import um_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager, write address
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,

    // AXI4 manager, write data
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,

    // AXI4 manager, write response
    input  logic [AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,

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

    // AXI4-Lite subordinate
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [              2:0] s_axil_awprot_i,
    input  logic                     s_axil_awvalid_i,
    output logic                     s_axil_awready_o,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb_i,
    input  logic                     s_axil_wvalid_i,
    output logic                     s_axil_wready_o,
    output logic [              1:0] s_axil_bresp_o,
    output logic                     s_axil_bvalid_o,
    input  logic                     s_axil_bready_i,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [              2:0] s_axil_arprot_i,
    input  logic                     s_axil_arvalid_i,
    output logic                     s_axil_arready_o,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,

    // Ring interrupts
    output logic [NUM_RINGS-1:0] irq_o
);

  // Reset of every unit but the registers, staged in um_regs
  logic                                     core_rst_n;

  // Registers and job queue
  um_ring_cfg_t             [NUM_RINGS-1:0] ring_cfg;
  um_ring_status_t          [NUM_RINGS-1:0] ring_status;
  logic                     [NUM_RINGS-1:0] ring_start;
  logic                     [NUM_RINGS-1:0] ring_abort;
  logic                     [NUM_RINGS-1:0] ring_aborting;
  logic                     [NUM_RINGS-1:0] rec_error;
  um_glob_cfg_t                             glob_cfg;
  logic                                     cpl_event_valid;
  um_cpl_event_t                            cpl_event;

  // Descriptor fetch and dispatch
  logic                                     desc_req_valid;
  logic                                     desc_req_ready;
  um_desc_req_t                             desc_req;
  logic                                     desc_beat_valid;
  um_desc_beat_t                            desc_beat;
  logic                                     job_valid;
  logic                                     job_ready;
  um_job_t                                  job;

  // Job outcomes
  logic                                     ld_fin_valid;
  um_job_fin_t                              ld_fin;
  logic                                     seq_fin_valid;
  um_job_fin_t                              seq_fin;
  logic                                     st_fin_valid;
  um_job_fin_t                              st_fin;

  // Completion records
  logic                                     rec_req_valid;
  logic                                     rec_req_ready;
  um_rec_req_t                              rec_req;
  logic                                     rec_done_valid;
  um_rec_done_t                             rec_done;

  // Context start, load and release
  logic                                     start_valid;
  logic                                     start_ready;
  um_ctx_start_t                            start;
  logic                                     load_req_valid;
  um_load_req_t                             load_req;
  um_cpx_t                  [NUM_BANKS-1:0] load_data;
  logic                                     ctx_free_valid;
  um_ctx_id_t                               ctx_free;

  // Steps and writeback
  logic                                     step_valid;
  um_step_pkg::um_step_t                    step;
  um_step_pkg::um_wb_t                      wb;
  um_step_pkg::um_wb_data_t                 wb_data;

  // Decisions
  logic                                     dec_req_valid;
  um_step_pkg::um_dec_req_t                 dec_req;
  logic                                     dec_rsp_valid;
  um_step_pkg::um_dec_rsp_t                 dec_rsp;
  logic                                     gmd_rsp_valid;
  um_step_pkg::um_dec_rsp_t                 gmd_rsp;
  logic                                     evd_rsp_valid;
  um_step_pkg::um_dec_rsp_t                 evd_rsp;

  // Re-read of the GMD rank fallback
  logic                                     reread_valid;
  logic                                     reread_ready;
  um_ctx_id_t                               reread_ctx;
  um_job_id_t                               reread_job;
  um_ring_t                                 reread_ring;
  um_order_t                                reread_order;
  logic                                     reread_done_valid;
  um_ctx_id_t                               reread_done_ctx;
  um_status_e                               reread_done_status;
  um_stage_slot_t                           reread_done_slot;
  um_scale_t                                reread_done_scale;
  um_flags_t                                reread_done_flags;
  um_in_fmt_e                               reread_fmt;
  logic                     [          7:0] reread_block_exp;
  um_addr_t                                 reread_addr;

  // Processing elements
  um_vpe_in_t               [  NUM_VPE-1:0] vpe_in;
  um_vpe_out_t              [  NUM_VPE-1:0] vpe_out;
  um_dir_t                  [  NUM_VPE-1:0] vpe_dir;
  logic                     [  NUM_VPE-1:0] vpe_zero;
  um_bpe_in_t               [  NUM_BPE-1:0] bpe_in;
  um_bpe_out_t              [  NUM_BPE-1:0] bpe_out;

  // Store path
  logic                                     resv_valid;
  logic                                     resv_ready;
  um_store_resv_t                           resv;
  logic                                     store_valid;
  um_store_tag_t                            store_tag;
  um_cpx_t                  [NUM_BANKS-1:0] store_v;
  um_cpx_t                  [NUM_BANKS-1:0] store_l;
  um_cpx_t                  [NUM_BANKS-1:0] store_p;

  um_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axil_awaddr_i  (s_axil_awaddr_i),
      .s_axil_awprot_i  (s_axil_awprot_i),
      .s_axil_awvalid_i (s_axil_awvalid_i),
      .s_axil_awready_o (s_axil_awready_o),
      .s_axil_wdata_i   (s_axil_wdata_i),
      .s_axil_wstrb_i   (s_axil_wstrb_i),
      .s_axil_wvalid_i  (s_axil_wvalid_i),
      .s_axil_wready_o  (s_axil_wready_o),
      .s_axil_bresp_o   (s_axil_bresp_o),
      .s_axil_bvalid_o  (s_axil_bvalid_o),
      .s_axil_bready_i  (s_axil_bready_i),
      .s_axil_araddr_i  (s_axil_araddr_i),
      .s_axil_arprot_i  (s_axil_arprot_i),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (s_axil_arready_o),
      .s_axil_rdata_o   (s_axil_rdata_o),
      .s_axil_rresp_o   (s_axil_rresp_o),
      .s_axil_rvalid_o  (s_axil_rvalid_o),
      .s_axil_rready_i  (s_axil_rready_i),
      .ring_cfg_o       (ring_cfg),
      .ring_start_o     (ring_start),
      .ring_abort_o     (ring_abort),
      .ring_status_i    (ring_status),
      .glob_cfg_o       (glob_cfg),
      .cpl_event_valid_i(cpl_event_valid),
      .cpl_event_i      (cpl_event),
      .rec_error_i      (rec_error),
      .irq_o            (irq_o),
      .core_rst_no      (core_rst_n)
  );

  um_jobq u_jobq (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .ring_cfg_i       (ring_cfg),
      .ring_start_i     (ring_start),
      .ring_abort_i     (ring_abort),
      .ring_status_o    (ring_status),
      .ring_aborting_o  (ring_aborting),
      .cpl_event_valid_o(cpl_event_valid),
      .cpl_event_o      (cpl_event),
      .rec_error_o      (rec_error),
      .desc_req_valid_o (desc_req_valid),
      .desc_req_ready_i (desc_req_ready),
      .desc_req_o       (desc_req),
      .desc_beat_valid_i(desc_beat_valid),
      .desc_beat_i      (desc_beat),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready),
      .job_o            (job),
      .ld_fin_valid_i   (ld_fin_valid),
      .ld_fin_i         (ld_fin),
      .seq_fin_valid_i  (seq_fin_valid),
      .seq_fin_i        (seq_fin),
      .st_fin_valid_i   (st_fin_valid),
      .st_fin_i         (st_fin),
      .rec_req_valid_o  (rec_req_valid),
      .rec_req_ready_i  (rec_req_ready),
      .rec_req_o        (rec_req),
      .rec_done_valid_i (rec_done_valid),
      .rec_done_i       (rec_done)
  );

  um_ld u_ld (
      .clk_i               (clk_i),
      .rst_ni              (core_rst_n),
      .m_axi_arid_o        (m_axi_arid_o),
      .m_axi_araddr_o      (m_axi_araddr_o),
      .m_axi_arlen_o       (m_axi_arlen_o),
      .m_axi_arsize_o      (m_axi_arsize_o),
      .m_axi_arburst_o     (m_axi_arburst_o),
      .m_axi_arcache_o     (m_axi_arcache_o),
      .m_axi_arprot_o      (m_axi_arprot_o),
      .m_axi_arvalid_o     (m_axi_arvalid_o),
      .m_axi_arready_i     (m_axi_arready_i),
      .m_axi_rid_i         (m_axi_rid_i),
      .m_axi_rdata_i       (m_axi_rdata_i),
      .m_axi_rresp_i       (m_axi_rresp_i),
      .m_axi_rlast_i       (m_axi_rlast_i),
      .m_axi_rvalid_i      (m_axi_rvalid_i),
      .m_axi_rready_o      (m_axi_rready_o),
      .glob_cfg_i          (glob_cfg),
      .ring_aborting_i     (ring_aborting),
      .desc_req_valid_i    (desc_req_valid),
      .desc_req_ready_o    (desc_req_ready),
      .desc_req_i          (desc_req),
      .desc_beat_valid_o   (desc_beat_valid),
      .desc_beat_o         (desc_beat),
      .job_valid_i         (job_valid),
      .job_ready_o         (job_ready),
      .job_i               (job),
      .fin_valid_o         (ld_fin_valid),
      .fin_o               (ld_fin),
      .start_valid_o       (start_valid),
      .start_ready_i       (start_ready),
      .start_o             (start),
      .load_req_valid_i    (load_req_valid),
      .load_req_i          (load_req),
      .load_data_o         (load_data),
      .ctx_free_valid_i    (ctx_free_valid),
      .ctx_free_i          (ctx_free),
      .reread_valid_i      (reread_valid),
      .reread_ready_o      (reread_ready),
      .reread_ctx_i        (reread_ctx),
      .reread_job_i        (reread_job),
      .reread_ring_i       (reread_ring),
      .reread_order_i      (reread_order),
      .reread_fmt_i        (reread_fmt),
      .reread_block_exp_i  (reread_block_exp),
      .reread_addr_i       (reread_addr),
      .reread_done_valid_o (reread_done_valid),
      .reread_done_ctx_o   (reread_done_ctx),
      .reread_done_status_o(reread_done_status),
      .reread_done_slot_o  (reread_done_slot),
      .reread_done_scale_o (reread_done_scale),
      .reread_done_flags_o (reread_done_flags)
  );

  um_seq u_seq (
      .clk_i               (clk_i),
      .rst_ni              (core_rst_n),
      .glob_cfg_i          (glob_cfg),
      .ring_aborting_i     (ring_aborting),
      .start_valid_i       (start_valid),
      .start_ready_o       (start_ready),
      .start_i             (start),
      .load_req_valid_o    (load_req_valid),
      .load_req_o          (load_req),
      .ctx_free_valid_o    (ctx_free_valid),
      .ctx_free_o          (ctx_free),
      .step_valid_o        (step_valid),
      .step_o              (step),
      .wb_i                (wb),
      .resv_valid_o        (resv_valid),
      .resv_ready_i        (resv_ready),
      .resv_o              (resv),
      .dec_req_valid_o     (dec_req_valid),
      .dec_req_o           (dec_req),
      .dec_rsp_valid_i     (dec_rsp_valid),
      .dec_rsp_i           (dec_rsp),
      .gmd_rsp_valid_i     (gmd_rsp_valid),
      .gmd_rsp_i           (gmd_rsp),
      .evd_rsp_valid_i     (evd_rsp_valid),
      .evd_rsp_i           (evd_rsp),
      .reread_valid_o      (reread_valid),
      .reread_ready_i      (reread_ready),
      .reread_ctx_o        (reread_ctx),
      .reread_job_o        (reread_job),
      .reread_ring_o       (reread_ring),
      .reread_order_o      (reread_order),
      .reread_fmt_o        (reread_fmt),
      .reread_block_exp_o  (reread_block_exp),
      .reread_addr_o       (reread_addr),
      .reread_done_valid_i (reread_done_valid),
      .reread_done_ctx_i   (reread_done_ctx),
      .reread_done_status_i(reread_done_status),
      .reread_done_slot_i  (reread_done_slot),
      .reread_done_scale_i (reread_done_scale),
      .reread_done_flags_i (reread_done_flags),
      .fin_valid_o         (seq_fin_valid),
      .fin_o               (seq_fin)
  );

  um_seq_pivot u_pivot (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .req_valid_i(dec_req_valid),
      .req_i      (dec_req),
      .wb_data_i  (wb_data),
      .rsp_valid_o(dec_rsp_valid),
      .rsp_o      (dec_rsp)
  );

  um_gmd u_gmd (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .glob_cfg_i   (glob_cfg),
      .start_valid_i(start_valid),
      .start_ready_i(start_ready),
      .start_i      (start),
      .wb_data_i    (wb_data),
      .req_valid_i  (dec_req_valid),
      .req_i        (dec_req),
      .rsp_valid_o  (gmd_rsp_valid),
      .rsp_o        (gmd_rsp)
  );

  um_evd u_evd (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .glob_cfg_i   (glob_cfg),
      .start_valid_i(start_valid),
      .start_ready_i(start_ready),
      .start_i      (start),
      .wb_data_i    (wb_data),
      .req_valid_i  (dec_req_valid),
      .req_i        (dec_req),
      .rsp_valid_o  (evd_rsp_valid),
      .rsp_o        (evd_rsp)
  );

  um_ctx u_ctx (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .step_valid_i (step_valid),
      .step_i       (step),
      .wb_o         (wb),
      .wb_data_o    (wb_data),
      .load_data_i  (load_data),
      .vpe_in_o     (vpe_in),
      .vpe_out_i    (vpe_out),
      .bpe_in_o     (bpe_in),
      .bpe_out_i    (bpe_out),
      .store_valid_o(store_valid),
      .store_tag_o  (store_tag),
      .store_v_o    (store_v),
      .store_l_o    (store_l),
      .store_p_o    (store_p)
  );

  um_pev u_pev (
      .clk_i (clk_i),
      .rst_ni(core_rst_n),
      .in_i  (vpe_in),
      .out_o (vpe_out),
      .dir_o (vpe_dir),
      .zero_o(vpe_zero)
  );

  um_peb u_peb (
      .clk_i (clk_i),
      .rst_ni(core_rst_n),
      .in_i   (bpe_in),
      .vdir_i (vpe_dir),
      .vzero_i(vpe_zero),
      .out_o  (bpe_out)
  );

  um_pe_lock_check u_pe_lock_check (
      .clk_i   (clk_i),
      .rst_ni  (core_rst_n),
      .vpe_in_i(vpe_in),
      .bpe_in_i(bpe_in)
  );

  um_st u_st (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .resv_valid_i    (resv_valid),
      .resv_ready_o    (resv_ready),
      .resv_i          (resv),
      .store_valid_i   (store_valid),
      .store_tag_i     (store_tag),
      .store_v_i       (store_v),
      .store_l_i       (store_l),
      .store_p_i       (store_p),
      .fin_valid_o     (st_fin_valid),
      .fin_o           (st_fin),
      .rec_req_valid_i (rec_req_valid),
      .rec_req_ready_o (rec_req_ready),
      .rec_req_i       (rec_req),
      .rec_done_valid_o(rec_done_valid),
      .rec_done_o      (rec_done)
  );

endmodule
