// Sequencer with the context memory and PE arrays

  // Clock and reset
  logic clk = 1'b0;
  logic clk_hold = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = clk_hold ? 1'b0 : ~clk;

  // DUT connections
  um_glob_cfg_t                glob_cfg = '0;
  logic [NUM_RINGS-1:0]        ring_aborting = '0;
  logic                        start_valid = 1'b0;
  logic                        start_ready;
  um_ctx_start_t               start = '0;
  logic                        load_req_valid;
  um_load_req_t                load_req;
  um_cpx_t [NUM_BANKS-1:0]     load_data = '0;
  logic                        ctx_free_valid;
  um_ctx_id_t                  ctx_free;
  logic                        step_valid;
  um_step_t                    step;
  um_wb_t                      wb;
  um_wb_data_t                 wb_data;
  logic                        dec_req_valid;
  um_dec_req_t                 dec_req;
  logic                        dec_rsp_valid;
  um_dec_rsp_t                 dec_rsp;
  logic                        gmd_rsp_valid;
  um_dec_rsp_t                 gmd_rsp;
  logic                        evd_rsp_valid;
  um_dec_rsp_t                 evd_rsp;
  logic                        reread_valid;
  logic                        reread_ready = 1'b0;
  um_ctx_id_t                  reread_ctx;
  um_job_id_t                  reread_job;
  um_ring_t                    reread_ring;
  um_order_t                   reread_order;
  logic                        reread_done_valid = 1'b0;
  um_ctx_id_t                  reread_done_ctx = '0;
  um_stage_slot_t              reread_done_slot = '0;
  logic                        resv_valid;
  logic                        resv_ready = 1'b0;
  um_store_resv_t              resv;
  logic                        store_valid;
  um_store_tag_t               store_tag;
  um_cpx_t [NUM_BANKS-1:0]     store_v;
  um_cpx_t [NUM_BANKS-1:0]     store_l;
  um_cpx_t [NUM_BANKS-1:0]     store_p;
  logic                        fin_valid;
  um_job_fin_t                 fin;

  um_seq u_seq (
    .clk_i               (clk),
    .rst_ni              (rst_n),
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
    .reread_fmt_o        (),
    .reread_block_exp_o  (),
    .reread_addr_o       (),
    .reread_done_valid_i (reread_done_valid),
    .reread_done_ctx_i   (reread_done_ctx),
    .reread_done_status_i(ST_OK),
    .reread_done_slot_i  (reread_done_slot),
    .reread_done_scale_i ('0),
    .reread_done_flags_i ('0),
    .fin_valid_o         (fin_valid),
    .fin_o               (fin)
  );

  um_ctx_pe_bench u_bench (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .step_valid_i  (step_valid),
    .step_i        (step),
    .wb_o          (wb),
    .wb_data_o     (wb_data),
    .load_data_i   (load_data),
    .store_valid_o (store_valid),
    .store_tag_o   (store_tag),
    .store_v_o     (store_v),
    .store_l_o     (store_l),
    .store_p_o     (store_p)
  );

  // Contexts and load data
  um_seq_tb_space space = new();
  um_seq_tb_loads #(SCHEDULE) loads = new();

  // Results
  longint cycle = 0;
  int     errors = 0;
  int     jobs_started = 0;
  int     jobs_stored = 0;
  int     jobs_matched = 0;
  int     job_counter = 0;
  int     busy_now = 0;
  int     busy_peak = 0;

  task automatic fail(string text);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $error("%s: cycle %0d: %s", TB_NAME, cycle, text);
    end
  endtask

  // Serve a load request from the input matrix of its context
  task automatic serve_load();
    if (load_req_valid) begin
      int x;
      x = space.slot_ctx[load_req.slot];
      if (!loads.serve(cycle, space, load_req, input_matrix(x))) begin
        fail($sformatf("load request for idle slot %0d", load_req.slot));
      end
    end
    load_data <= loads.take(cycle);
  endtask
