// Store unit

module um_st
  import um_pkg::*;
  import um_st_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager, write channels
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,

    // Store reservation and steps
    input  logic                           resv_valid_i,
    output logic                           resv_ready_o,
    input  um_store_resv_t                 resv_i,
    input  logic                           store_valid_i,
    input  um_store_tag_t                  store_tag_i,
    input  um_cpx_t        [NUM_BANKS-1:0] store_v_i,
    input  um_cpx_t        [NUM_BANKS-1:0] store_l_i,
    input  um_cpx_t        [NUM_BANKS-1:0] store_p_i,

    // Job outcome
    output logic        fin_valid_o,
    output um_job_fin_t fin_o,

    // Completion records
    input  logic         rec_req_valid_i,
    output logic         rec_req_ready_o,
    input  um_rec_req_t  rec_req_i,
    output logic         rec_done_valid_o,
    output um_rec_done_t rec_done_o
);

  `include "um_assert.svh"

  // Job table
  um_st_job_t  [  ST_ROWS-1:0]                jobs;
  logic        [  ST_ROWS-1:0]                live;
  um_st_row_t  [  NUM_CTX-1:0]                ctx_job;
  logic                                       free_valid;
  um_st_row_t                                 free_job;

  // Buffer ports
  logic        [ ST_POOLS-1:0][NUM_BANKS-1:0] rd_en;
  um_st_row_t  [NUM_BANKS-1:0]                rd_addr;
  um_cpx_t     [ ST_POOLS-1:0][NUM_BANKS-1:0] rd_data;
  logic                                       stored_valid;
  um_st_row_t                                 stored_job;

  // Beats and transactions
  logic                                       txn_valid;
  um_st_txn_t                                 txn;
  logic                                       out_valid;
  logic                                       out_ready;
  um_beat_t                                   out_data;
  logic                                       out_last;
  logic                                       flag_valid;
  um_st_slot_t                                flag_slot;
  um_flags_t                                  flag;

  um_st_resv u_resv (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .resv_valid_i(resv_valid_i),
      .resv_ready_o(resv_ready_o),
      .resv_i      (resv_i),
      .free_valid_i(free_valid),
      .free_job_i  (free_job),
      .jobs_o      (jobs),
      .live_o      (live),
      .ctx_job_o   (ctx_job)
  );

  um_st_buf u_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .store_valid_i (store_valid_i),
      .store_tag_i   (store_tag_i),
      .store_v_i     (store_v_i),
      .store_l_i     (store_l_i),
      .store_p_i     (store_p_i),
      .jobs_i        (jobs),
      .live_i        (live),
      .ctx_job_i     (ctx_job),
      .rd_en_i       (rd_en),
      .rd_addr_i     (rd_addr),
      .rd_data_o     (rd_data),
      .stored_valid_o(stored_valid),
      .stored_job_o  (stored_job),
      .free_valid_i  (free_valid),
      .free_job_i    (free_job)
  );

  um_st_gen u_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .txn_valid_i (txn_valid),
      .txn_i       (txn),
      .jobs_i      (jobs),
      .rd_en_o     (rd_en),
      .rd_addr_o   (rd_addr),
      .rd_data_i   (rd_data),
      .free_valid_o(free_valid),
      .free_job_o  (free_job),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready),
      .out_data_o  (out_data),
      .out_last_o  (out_last),
      .flag_valid_o(flag_valid),
      .flag_slot_o (flag_slot),
      .flag_o      (flag)
  );

  um_st_axi u_axi (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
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
      .stored_valid_i  (stored_valid),
      .stored_job_i    (stored_job),
      .jobs_i          (jobs),
      .txn_valid_o     (txn_valid),
      .txn_o           (txn),
      .out_valid_i     (out_valid),
      .out_ready_o     (out_ready),
      .out_data_i      (out_data),
      .out_last_i      (out_last),
      .flag_valid_i    (flag_valid),
      .flag_slot_i     (flag_slot),
      .flag_i          (flag),
      .fin_valid_o     (fin_valid_o),
      .fin_o           (fin_o),
      .rec_req_valid_i (rec_req_valid_i),
      .rec_req_ready_o (rec_req_ready_o),
      .rec_req_i       (rec_req_i),
      .rec_done_valid_o(rec_done_valid_o),
      .rec_done_o      (rec_done_o)
  );

  `UM_ASSERT_KNOWN(st_resv_ready_known, resv_ready_o)
  `UM_ASSERT_KNOWN(st_rec_ready_known, rec_req_ready_o)
  `UM_ASSERT_KNOWN(st_fin_known, fin_valid_o)
  `UM_ASSERT_KNOWN(st_rec_done_known, rec_done_valid_o)
  `UM_ASSERT(st_one_report, !(fin_valid_o && rec_done_valid_o))

endmodule
