// Job queue proof environment

module um_jobq_formal
  import um_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register writes
    input logic [NUM_RINGS-1:0] enable_write_i,
    input logic [NUM_RINGS-1:0] disable_write_i,
    input logic [NUM_RINGS-1:0] abort_write_i,
    input logic [NUM_RINGS-1:0] doorbell_i,
    input logic [          3:0] doorbell_add_i [NUM_RINGS],
    input logic [NUM_RINGS-1:0] consume_i,
    input logic [          3:0] consume_add_i  [NUM_RINGS],

    // Load unit side
    input logic             desc_req_ready_i,
    input logic             desc_beat_valid_i,
    input um_ring_t         desc_beat_ring_i,
    input logic             desc_beat_error_i,
    input logic       [1:0] desc_kind_i,
    input logic             job_ready_i,
    input logic             ld_fin_valid_i,
    input um_job_id_t       ld_fin_job_i,
    input logic       [1:0] ld_fin_kind_i,
    input logic             seq_fin_valid_i,
    input um_job_id_t       seq_fin_job_i,
    input logic             st_fin_valid_i,
    input um_job_id_t       st_fin_job_i,
    input logic             st_fin_error_i,

    // Store unit side
    input logic     rec_req_ready_i,
    input logic     rec_done_valid_i,
    input um_ring_t rec_done_ring_i,
    input logic     rec_done_error_i
);

  um_ring_cfg_t    [NUM_RINGS-1:0] ring_cfg;
  logic            [NUM_RINGS-1:0] ring_start;
  logic            [NUM_RINGS-1:0] ring_abort;
  um_ring_status_t [NUM_RINGS-1:0] ring_status;
  logic            [NUM_RINGS-1:0] ring_aborting;
  logic            [NUM_RINGS-1:0] rec_error;
  logic                            cpl_event_valid;
  um_cpl_event_t                   cpl_event;
  logic                            desc_req_valid;
  um_desc_req_t                    desc_req;
  logic                            desc_beat_valid;
  um_desc_beat_t                   desc_beat;
  logic                            job_valid;
  um_job_t                         job;
  um_job_fin_t                     ld_fin;
  um_job_fin_t                     seq_fin;
  um_job_fin_t                     st_fin;
  logic                            rec_req_valid;
  um_rec_req_t                     rec_req;
  um_rec_done_t                    rec_done;

  um_jobq u_jobq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_cfg_i       (ring_cfg),
      .ring_start_i     (ring_start),
      .ring_abort_i     (ring_abort),
      .ring_status_o    (ring_status),
      .ring_aborting_o  (ring_aborting),
      .cpl_event_valid_o(cpl_event_valid),
      .cpl_event_o      (cpl_event),
      .rec_error_o      (rec_error),
      .desc_req_valid_o (desc_req_valid),
      .desc_req_ready_i (desc_req_ready_i),
      .desc_req_o       (desc_req),
      .desc_beat_valid_i(desc_beat_valid),
      .desc_beat_i      (desc_beat),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready_i),
      .job_o            (job),
      .ld_fin_valid_i   (ld_fin_valid_i),
      .ld_fin_i         (ld_fin),
      .seq_fin_valid_i  (seq_fin_valid_i),
      .seq_fin_i        (seq_fin),
      .st_fin_valid_i   (st_fin_valid_i),
      .st_fin_i         (st_fin),
      .rec_req_valid_o  (rec_req_valid),
      .rec_req_ready_i  (rec_req_ready_i),
      .rec_req_o        (rec_req),
      .rec_done_valid_i (rec_done_valid_i),
      .rec_done_i       (rec_done)
  );

  logic past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  // Fix small rings so that wraps and full rings come early
  localparam int unsigned ACTIVE_RINGS = 2;
  localparam logic [3:0] SQ_LOG2[NUM_RINGS] = '{4'd1, 4'd2, 4'd1, 4'd1};
  localparam logic [3:0] CQ_LOG2[NUM_RINGS] = '{4'd1, 4'd2, 4'd1, 4'd1};
  localparam logic [6:0] SQ_SLOT[NUM_RINGS] = '{7'd0, 7'd126, 7'd0, 7'd0};
  localparam logic [7:0] CQ_SLOT[NUM_RINGS] = '{8'd0, 8'd254, 8'd0, 8'd0};
  localparam logic [3:0] WEIGHT[NUM_RINGS] = '{4'd1, 4'd2, 4'd1, 4'd1};
  localparam logic [7:0] QUOTA[NUM_RINGS] = '{8'd2, 8'd0, 8'd0, 8'd0};

  // Model the ring registers
  logic         [NUM_RINGS-1:0] enable_q;
  logic         [NUM_RINGS-1:0] start_q;
  logic         [NUM_RINGS-1:0] abort_q;
  um_ring_idx_t [NUM_RINGS-1:0] sq_prod_q;
  um_ring_idx_t [NUM_RINGS-1:0] cq_cons_q;
  logic         [NUM_RINGS-1:0] enable_accept;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      enable_accept[r] = enable_write_i[r] && !abort_write_i[r] && !disable_write_i[r] && !enable_q[r]
                         && !ring_status[r].busy && !ring_status[r].aborting && !abort_q[r]
                         && !rec_error[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q  <= '0;
      start_q   <= '0;
      abort_q   <= '0;
      sq_prod_q <= '0;
      cq_cons_q <= '0;
    end else begin
      start_q <= enable_accept;
      abort_q <= abort_write_i;
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (abort_write_i[r] || disable_write_i[r] || rec_error[r]) begin
          enable_q[r] <= 1'b0;
        end else if (enable_accept[r]) begin
          enable_q[r] <= 1'b1;
        end
        if (enable_accept[r]) begin
          sq_prod_q[r] <= '0;
          cq_cons_q[r] <= '0;
        end else begin
          if (doorbell_i[r]) begin
            sq_prod_q[r] <= sq_prod_q[r] + RING_IDX_W'(doorbell_add_i[r]);
          end
          if (consume_i[r]) begin
            cq_cons_q[r] <= cq_cons_q[r] + RING_IDX_W'(consume_add_i[r]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_cfg[r] = '0;
      ring_cfg[r].enable = enable_q[r];
      ring_cfg[r].sq_base = {28'd0, SQ_SLOT[r], 5'd0};
      ring_cfg[r].sq_log2_size = SQ_LOG2[r];
      ring_cfg[r].sq_prod = sq_prod_q[r];
      ring_cfg[r].cq_base = {28'd0, CQ_SLOT[r], 4'd0};
      ring_cfg[r].cq_log2_size = CQ_LOG2[r];
      ring_cfg[r].cq_cons = cq_cons_q[r];
      ring_cfg[r].win_base = '0;
      ring_cfg[r].win_limit = '1;
      ring_cfg[r].weight = WEIGHT[r];
      ring_cfg[r].quota = QUOTA[r];
    end
  end

  assign ring_start = start_q;
  assign ring_abort = abort_q;

  // Return descriptor beats in order within each ring
  logic     [3:0] head_left_q[NUM_RINGS];
  logic     [3:0] next_len_q [NUM_RINGS];
  logic     [1:0] bursts_q   [NUM_RINGS];
  logic           beat_last;
  um_desc_t       beat_desc;

  assign beat_last = (head_left_q[desc_beat_ring_i] == 4'd1);

  always_comb begin
    beat_desc = '0;
    beat_desc.in_addr = '0;
    beat_desc.out_addr = '0;
    beat_desc.tag = '0;
    beat_desc.order = 4'd4;
    beat_desc.in_fmt = 2'(IN_B32);
    beat_desc.out_fmt = 1'b1;
    beat_desc.iter_cap = 7'd5;
    unique case (desc_kind_i)
      2'd2:    beat_desc.mode = 4'(MODE_EVD);
      2'd3:    beat_desc.mode = 4'd9;
      default: beat_desc.mode = 4'(MODE_QRD);
    endcase
  end

  assign desc_beat_valid = desc_beat_valid_i;
  assign desc_beat.ring  = desc_beat_ring_i;
  assign desc_beat.data  = um_beat_t'(beat_desc);
  assign desc_beat.error = desc_beat_error_i;
  assign desc_beat.last  = beat_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        head_left_q[r] <= '0;
        next_len_q[r] <= '0;
        bursts_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic [3:0] head;
        logic [1:0] count;
        logic       push;
        head  = head_left_q[r];
        count = bursts_q[r];
        push  = desc_req_valid && desc_req_ready_i && (desc_req.ring == um_ring_t'(r));
        if (desc_beat_valid_i && (desc_beat_ring_i == um_ring_t'(r))) begin
          if (head == 4'd1) begin
            head  = next_len_q[r];
            count = count - 1'b1;
          end else begin
            head = head - 1'b1;
          end
        end
        if (push) begin
          if (count == 2'd0) begin
            head = desc_req.beats;
          end else begin
            next_len_q[r] <= desc_req.beats;
          end
          count = count + 1'b1;
        end
        head_left_q[r] <= head;
        bursts_q[r] <= count;
      end
    end
  end

  // Finish jobs from the load unit, the sequencer and the store unit
  always_comb begin
    ld_fin = '0;
    ld_fin.job = ld_fin_job_i;
    unique case (ld_fin_kind_i)
      2'd0:    ld_fin.status = ST_NONFINITE;
      2'd1:    ld_fin.status = ST_READ_ERROR;
      2'd2:    ld_fin.status = ST_NOT_HERMITIAN;
      default: ld_fin.status = ST_ABORTED;
    endcase
    seq_fin = '0;
    seq_fin.job = seq_fin_job_i;
    seq_fin.status = ST_ABORTED;
    st_fin = '0;
    st_fin.job = st_fin_job_i;
    st_fin.status = st_fin_error_i ? ST_WRITE_ERROR : ST_OK;
  end

  assign rec_done.ring  = rec_done_ring_i;
  assign rec_done.error = rec_done_error_i;

  // Environment rules
  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (r >= ACTIVE_RINGS) begin
        assume (!enable_write_i[r] && !disable_write_i[r] && !abort_write_i[r] && !doorbell_i[r]
                && !consume_i[r]);
      end

      // Software keeps the submission ring from overfilling and reads only published records
      if (doorbell_i[r]) begin
        assume (!start_q[r] && !enable_accept[r]);
        assume (17'(RING_IDX_W'(sq_prod_q[r] + RING_IDX_W'(doorbell_add_i[r]) - ring_status[r].sq_cons))
                <= (17'd1 << SQ_LOG2[r]));
      end
      if (consume_i[r]) begin
        assume (!start_q[r] && !enable_accept[r]);
        assume (RING_IDX_W'(ring_status[r].cq_prod - cq_cons_q[r])
                >= RING_IDX_W'(consume_add_i[r]));
      end
    end

    // Beats and record responses answer outstanding requests only
    if (desc_beat_valid_i) begin
      assume (bursts_q[desc_beat_ring_i] != 2'd0);
    end
    if (rec_done_valid_i) begin
      assume (u_jobq.u_jobq_props.flight_q != '0);
      assume (rec_done_ring_i == u_jobq.u_jobq_props.flight_ring_q[0]);
    end

    // Fins name distinct entries held by the load unit and beyond
    if (ld_fin_valid_i) begin
      assume (u_jobq.u_jobq_props.job_out_q[ld_fin_job_i]);
    end
    if (seq_fin_valid_i) begin
      assume (u_jobq.u_jobq_props.job_out_q[seq_fin_job_i]);
      assume (!ld_fin_valid_i || (seq_fin_job_i != ld_fin_job_i));
    end
    if (st_fin_valid_i) begin
      assume (u_jobq.u_jobq_props.job_out_q[st_fin_job_i]);
      assume (!ld_fin_valid_i || (st_fin_job_i != ld_fin_job_i));
      assume (!seq_fin_valid_i || (st_fin_job_i != seq_fin_job_i));
    end
  end

endmodule
