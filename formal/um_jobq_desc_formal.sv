// Job queue descriptor request proof

module um_jobq_desc_formal
  import um_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input um_ring_cfg_t  [NUM_RINGS-1:0] ring_cfg_i,
    input logic          [NUM_RINGS-1:0] ring_start_i,
    input logic          [NUM_RINGS-1:0] ring_abort_i,
    input logic                          desc_req_ready_i,
    input logic                          desc_beat_valid_i,
    input um_desc_beat_t                 desc_beat_i,
    input logic                          job_ready_i,
    input logic                          ld_fin_valid_i,
    input um_job_fin_t                   ld_fin_i,
    input logic                          seq_fin_valid_i,
    input um_job_fin_t                   seq_fin_i,
    input logic                          st_fin_valid_i,
    input um_job_fin_t                   st_fin_i,
    input logic                          rec_req_ready_i,
    input logic                          rec_done_valid_i,
    input um_rec_done_t                  rec_done_i
);

  um_ring_status_t [NUM_RINGS-1:0] ring_status;
  logic            [NUM_RINGS-1:0] ring_aborting;
  logic            [NUM_RINGS-1:0] rec_error;
  logic                            cpl_event_valid;
  um_cpl_event_t                   cpl_event;
  logic                            desc_req_valid;
  um_desc_req_t                    desc_req;
  logic                            job_valid;
  um_job_t                         job;
  logic                            rec_req_valid;
  um_rec_req_t                     rec_req;

`ifdef JOBQ_DISPATCH_DEPTH
  localparam int unsigned DQ_DEPTH = `JOBQ_DISPATCH_DEPTH;
`else
  localparam int unsigned DQ_DEPTH = 32;
`endif

  um_jobq #(
      .DISPATCH_DEPTH(DQ_DEPTH)
  ) u_jobq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_cfg_i       (ring_cfg_i),
      .ring_start_i     (ring_start_i),
      .ring_abort_i     (ring_abort_i),
      .ring_status_o    (ring_status),
      .ring_aborting_o  (ring_aborting),
      .cpl_event_valid_o(cpl_event_valid),
      .cpl_event_o      (cpl_event),
      .rec_error_o      (rec_error),
      .desc_req_valid_o (desc_req_valid),
      .desc_req_ready_i (desc_req_ready_i),
      .desc_req_o       (desc_req),
      .desc_beat_valid_i(desc_beat_valid_i),
      .desc_beat_i      (desc_beat_i),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready_i),
      .job_o            (job),
      .ld_fin_valid_i   (ld_fin_valid_i),
      .ld_fin_i         (ld_fin_i),
      .seq_fin_valid_i  (seq_fin_valid_i),
      .seq_fin_i        (seq_fin_i),
      .st_fin_valid_i   (st_fin_valid_i),
      .st_fin_i         (st_fin_i),
      .rec_req_valid_o  (rec_req_valid),
      .rec_req_ready_i  (rec_req_ready_i),
      .rec_req_o        (rec_req),
      .rec_done_valid_i (rec_done_valid_i),
      .rec_done_i       (rec_done_i)
  );

  // Keep the last cycle's request
  logic         past_valid_q = 1'b0;
  logic         past_stall_q;
  um_desc_req_t past_req_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    past_stall_q <= rst_ni && desc_req_valid && !desc_req_ready_i;
    past_req_q   <= desc_req;
  end

  // Start from reset, which may come again in any cycle, and take ring bases as
  // the register file gives them, 32-byte aligned
  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      assume (ring_cfg_i[r].sq_base[4:0] == 5'd0);
    end
  end

  // Check the request rules of the load unit
  always_comb begin
    if (rst_ni && desc_req_valid) begin
      desc_beats : assert ((desc_req.beats != '0) && (desc_req.beats <= 4'(DESC_BURST_MAX)));
      desc_aligned : assert (desc_req.addr[4:0] == 5'd0);
      desc_page : assert (8'(desc_req.addr[11:5]) + 8'(desc_req.beats) <= 8'd128);
    end
    if (rst_ni && past_stall_q) begin
      desc_stable : assert (desc_req_valid && (desc_req == past_req_q));
    end
  end

  // Bound each sizing stage by the room left in its 4 KB page
  logic stages_ok;

  always_comb begin
    stages_ok = 1'b1;
    for (int r = 0; r < NUM_RINGS; r++) begin
      stages_ok = stages_ok && (u_jobq.cfg_q[r].sq_base[4:0] == 5'd0)
                  && (u_jobq.u_fetch.addr1_q[r][4:0] == 5'd0)
                  && (u_jobq.u_fetch.addr1_q[r][11:5] == u_jobq.u_fetch.low_q[r])
                  && (u_jobq.u_fetch.pend_q[r] <= 4'(DESC_BURST_MAX))
                  && (u_jobq.u_fetch.addr2_q[r][4:0] == 5'd0)
                  && (u_jobq.u_fetch.part_q[r] <= 4'(DESC_BURST_MAX))
                  && (8'(u_jobq.u_fetch.addr2_q[r][11:5]) + 8'(u_jobq.u_fetch.part_q[r]) <= 8'd128)
                  && (u_jobq.u_fetch.addr3_q[r][4:0] == 5'd0)
                  && (u_jobq.u_fetch.part3_q[r] <= 4'(DESC_BURST_MAX))
                  && (8'(u_jobq.u_fetch.addr3_q[r][11:5]) + 8'(u_jobq.u_fetch.part3_q[r]) <= 8'd128)
                  && (u_jobq.u_fetch.addr4_q[r][4:0] == 5'd0)
                  && (u_jobq.u_fetch.size_q[r] <= 4'(DESC_BURST_MAX))
                  && (u_jobq.u_fetch.sized_q[r] == (u_jobq.u_fetch.size_q[r] != '0))
                  && (8'(u_jobq.u_fetch.addr4_q[r][11:5]) + 8'(u_jobq.u_fetch.size_q[r]) <= 8'd128);
    end
    if (rst_ni) begin
      desc_stages : assert (stages_ok);
    end
  end

  // Reach a burst cut at a 4 KB boundary and a request held by the load unit
  always_comb begin
    if (rst_ni) begin
      cover_page_end : cover (desc_req_valid && (desc_req.beats > 4'd1)
                              && (8'(desc_req.addr[11:5]) + 8'(desc_req.beats) == 8'd128));
      cover_held : cover (past_stall_q && desc_req_valid && !desc_req_ready_i);
    end
  end

endmodule
