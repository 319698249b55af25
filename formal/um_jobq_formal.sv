// Job queue proof environment

// Check an invariant and add it to its group
`define JOBQ_INV(holds, condition) \
  begin \
    assert (condition); \
    holds = holds && (condition); \
  end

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
    input logic       [1:0] desc_tag_i,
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

  // Set the dispatch depth of the proof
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
  logic         [NUM_RINGS-1:0] control_q;
  um_ring_idx_t [NUM_RINGS-1:0] sq_prod_q;
  um_ring_idx_t [NUM_RINGS-1:0] cq_cons_q;
  logic         [NUM_RINGS-1:0] control_write;
  logic         [NUM_RINGS-1:0] enable_accept;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      control_write[r] = enable_write_i[r] || disable_write_i[r] || abort_write_i[r];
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
      control_q <= '0;
      sq_prod_q <= '0;
      cq_cons_q <= '0;
    end else begin
      start_q   <= enable_accept;
      abort_q   <= abort_write_i;
      control_q <= control_write;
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

  // Give each descriptor a small free tag, enough to tell any two records apart
  always_comb begin
    beat_desc = '0;
    beat_desc.in_addr = '0;
    beat_desc.out_addr = '0;
    beat_desc.tag = {30'd0, desc_tag_i};
    beat_desc.order = 4'd4;
    beat_desc.in_fmt = 2'(IN_B32);
    beat_desc.out_fmt = 1'b1;
    beat_desc.iter_cap = 7'd5;
    beat_desc.mode = 4'(MODE_QRD);
    unique case (desc_kind_i)
      2'd2:    beat_desc.order = 4'd1;
      2'd3:    beat_desc.mode = 4'd9;
      default: ;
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
            head  = (count == 2'd2) ? next_len_q[r] : 4'd0;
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

      // The register port answers each write before it takes the next one
      if (control_q[r]) begin
        assume (!control_write[r]);
      end

      // Software keeps the submission ring from overfilling and reads only published records
      if (doorbell_i[r]) begin
        assume (!start_q[r] && !enable_accept[r]);
        assume ((RING_IDX_W + 1)'(RING_IDX_W'(sq_prod_q[r] + RING_IDX_W'(doorbell_add_i[r]) - ring_status[r].sq_cons))
                <= ((RING_IDX_W + 1)'(1) << SQ_LOG2[r]));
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

  // Invariants for the induction step

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned DQ_IDX_W = $clog2(DQ_DEPTH);
  localparam int unsigned DQ_PTR_W = DQ_IDX_W + 1;
  localparam int unsigned BURST_W = RING_W + 4 + REC_BURST_MAX * JOB_ID_W;

  typedef enum logic [1:0] {
    A_IDLE,
    A_COLLECT,
    A_REQ,
    A_SETTLE
  } asm_state_e;

  // Name the internal state the invariants read
  logic         [JOB_ENTRIES-1:0] used;
  logic         [JOB_ENTRIES-1:0] done;
  logic         [JOB_ENTRIES-1:0] in_burst;
  logic         [JOB_ENTRIES-1:0] in_record;
  logic         [JOB_ENTRIES-1:0] retire;
  logic         [JOB_ENTRIES-1:0] retire_pick;
  logic         [JOB_ENTRIES-1:0] entry_parity;
  logic         [JOB_ENTRIES-1:0] job_out;
  logic         [JOB_ENTRIES-1:0] fin_seen;
  logic         [JOB_ENTRIES-1:0] free_next;
  um_ring_t                       entry_ring   [JOB_ENTRIES];
  um_status_e                     entry_status [JOB_ENTRIES];
  um_ring_idx_t [  NUM_RINGS-1:0] sq_cons;
  um_ring_idx_t [  NUM_RINGS-1:0] issue_ptr;
  um_ring_idx_t [  NUM_RINGS-1:0] cq_prod;
  logic         [  NUM_RINGS-1:0] ring_error;
  asm_state_e                     asm_state;
  um_ring_t                       asm_ring;
  logic         [            3:0] asm_taken;
  logic         [            1:0] fifo_rd;
  logic         [            1:0] fifo_wr;
  logic         [            2:0] fifo_count;
  logic         [    BURST_W-1:0] fifo_data    [FIFO_DEPTH];

  assign used = u_jobq.u_table.used_q;
  assign done = u_jobq.u_table.done_q;
  assign in_burst = u_jobq.u_table.in_burst_q;
  assign in_record = u_jobq.u_table.in_record_q;
  assign retire = u_jobq.u_table.retire_q;
  assign retire_pick = u_jobq.u_table.retire_pick_q;
  assign entry_parity = u_jobq.u_table.parity_q;
  assign job_out = u_jobq.u_jobq_props.job_out_q;
  assign fin_seen = u_jobq.u_jobq_props.fin_seen_q;
  assign free_next = u_jobq.u_table.free_next_q;
  assign sq_cons = u_jobq.sq_cons_q;
  assign issue_ptr = u_jobq.u_rec.issue_ptr_q;
  assign cq_prod = u_jobq.u_rec.cq_prod_q;
  assign ring_error = u_jobq.u_rec.error_q;
  assign asm_state = asm_state_e'(u_jobq.u_rec.state_q);
  assign asm_ring = u_jobq.u_rec.cur_q;
  assign asm_taken = u_jobq.u_rec.taken_q;
  assign fifo_rd = u_jobq.u_rec.u_fifo.rd_ptr_q;
  assign fifo_wr = u_jobq.u_rec.u_fifo.wr_ptr_q;
  assign fifo_count = u_jobq.u_rec.u_fifo.count_q;

  for (genvar e = 0; e < JOB_ENTRIES; e++) begin : g_entry_names
    assign entry_ring[e] = u_jobq.u_table.ring_q[e];
    assign entry_status[e] = um_status_e'(8'(u_jobq.u_table.status_q[e]));
  end

  for (genvar s = 0; s < FIFO_DEPTH; s++) begin : g_fifo_names
    assign fifo_data[s] = u_jobq.u_rec.u_fifo.data_q[s];
  end

  // Dispatch queue pointers per ring
  logic     [DQ_PTR_W-1:0] dq_wr_ptr    [NUM_RINGS];
  logic     [DQ_PTR_W-1:0] dq_commit_ptr[NUM_RINGS];
  logic     [DQ_PTR_W-1:0] dq_rd_ptr    [NUM_RINGS];
  logic           dq_head_valid[NUM_RINGS];
  um_job_t        dq_head      [NUM_RINGS];
  um_job_t        dq_mem       [NUM_RINGS] [DQ_DEPTH];

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_dq_names
    assign dq_wr_ptr[r] = u_jobq.g_dispq[r].u_dispq.wr_ptr_q;
    assign dq_commit_ptr[r] = u_jobq.g_dispq[r].u_dispq.commit_ptr_q;
    assign dq_rd_ptr[r] = u_jobq.g_dispq[r].u_dispq.rd_ptr_q;
    assign dq_head_valid[r] = u_jobq.g_dispq[r].u_dispq.head_valid_q;
    assign dq_head[r] = u_jobq.g_dispq[r].u_dispq.rd_data;
    for (genvar s = 0; s < DQ_DEPTH; s++) begin : g_slot
      assign dq_mem[r][s] = u_jobq.g_dispq[r].u_dispq.u_ram.g_flops.mem_q[s];
    end
  end

  // Tag store contents
  logic [31:0] tag_mem[JOB_ENTRIES];

  for (genvar e = 0; e < JOB_ENTRIES; e++) begin : g_tag_names
    assign tag_mem[e] = u_jobq.u_rec.u_tag.g_flops.mem_q[e];
  end

  // Order queue contents
  um_job_id_t oq_mem[NUM_RINGS*JOB_ENTRIES];

  for (genvar a = 0; a < NUM_RINGS * JOB_ENTRIES; a++) begin : g_oq_names
    assign oq_mem[a] = u_jobq.u_rec.u_order.g_flops.mem_q[a];
  end

  // Record the entry freed in the last cycle
  logic [JOB_ENTRIES-1:0] freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      freed_q <= u_jobq.u_table.retire_valid_q ? retire_pick : '0;
    end
  end

  // Record the ring index of each entry's descriptor and its dispatch queue slot
  um_ring_idx_t       entry_pos_q [JOB_ENTRIES];
  logic         [DQ_PTR_W-1:0] entry_slot_q[JOB_ENTRIES];

  always_ff @(posedge clk_i) begin
    if (desc_beat_valid_i) begin
      entry_pos_q[u_jobq.alloc_job] <= sq_cons[desc_beat_ring_i];
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (u_jobq.dq_push[r]) begin
        entry_slot_q[u_jobq.result_job] <= dq_wr_ptr[r];
      end
    end
  end

  // Record the FIFO slot and burst position of each entry sent in a record burst
  localparam int unsigned LIST_W = $clog2(REC_BURST_MAX);

  logic [JOB_ENTRIES-1:0] sent_q;
  logic [          1:0] sent_slot_q [JOB_ENTRIES];
  logic [   LIST_W-1:0] sent_index_q[JOB_ENTRIES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      sent_q <= sent_q & ~u_jobq.u_rec.retire_set_o;
      if (u_jobq.u_rec.fifo_push) begin
        for (int k = 0; k < REC_BURST_MAX; k++) begin
          if (4'(k) < asm_taken) begin
            sent_q[u_jobq.u_rec.list_q[k]] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_jobq.u_rec.fifo_push) begin
      for (int k = 0; k < REC_BURST_MAX; k++) begin
        if (4'(k) < asm_taken) begin
          sent_slot_q[u_jobq.u_rec.list_q[k]] <= fifo_wr;
          sent_index_q[u_jobq.u_rec.list_q[k]] <= LIST_W'(k);
        end
      end
    end
  end

  // Record the entries taken into the burst being assembled and their place in it
  logic [JOB_ENTRIES-1:0] listed_q;
  logic [   LIST_W-1:0] listed_index_q[JOB_ENTRIES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
    end else begin
      if (u_jobq.u_rec.fifo_push || u_jobq.u_rec.abandon) begin
        listed_q <= '0;
      end
      if (u_jobq.u_rec.take) begin
        listed_q[u_jobq.u_rec.oq_job] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_jobq.u_rec.take) begin
      listed_index_q[u_jobq.u_rec.oq_job] <= LIST_W'(asm_taken);
    end
  end

  // Bursts in the record FIFO, oldest first
  um_ring_t burst_ring [FIFO_DEPTH];
  logic     [3:0] burst_count[FIFO_DEPTH];
  logic     [1:0] burst_slot [FIFO_DEPTH];

  always_comb begin
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      burst_slot[i]  = fifo_rd + 2'(i);
      burst_ring[i]  = fifo_data[burst_slot[i]][BURST_W-1-:RING_W];
      burst_count[i] = fifo_data[burst_slot[i]][BURST_W-RING_W-1-:4];
    end
  end

  logic configured_q;
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      configured_q <= 1'b0;
      settled_q <= 1'b0;
    end else begin
      configured_q <= 1'b1;
      settled_q <= configured_q;
    end
  end

  // Invariant groups, each true while reset is low
  logic ok_fetch;
  logic ok_check;
  logic ok_table;
  logic ok_queue [NUM_RINGS];
  logic ok_handout;
  logic ok_window;
  logic ok_count;
  logic ok_hint;
  logic ok_order [NUM_RINGS];
  logic ok_tag [NUM_RINGS];
  logic ok_fifo;
  logic ok_sums;
  logic ok_burst;
  logic ok_assembly;
  logic ok_records;
  logic ok_collect;
  logic ok_props;

  // Check the descriptor side of each ring
  always_comb begin
    ok_fetch = 1'b1;
    if (rst_ni) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic         request;
        logic   [4:0] due;
        logic   [7:0] reserved;
        um_ring_idx_t submitted;
        request = u_jobq.u_fetch.req_valid_q && (u_jobq.u_fetch.req_q.ring == um_ring_t'(r));
        due = 5'(head_left_q[r]) + ((bursts_q[r] == 2'd2) ? 5'(next_len_q[r]) : 5'd0);
        reserved = 8'(u_jobq.u_fetch.reserved_q[r]);
        submitted = sq_prod_q[r] - sq_cons[r];

        `JOBQ_INV(ok_fetch, (bursts_q[r] <= 2'd2));
        `JOBQ_INV(ok_fetch, ((bursts_q[r] == 2'd0) == (head_left_q[r] == 4'd0)));
        `JOBQ_INV(ok_fetch, (head_left_q[r] <= 4'd8));
        `JOBQ_INV(ok_fetch, ((bursts_q[r] != 2'd2) || ((next_len_q[r] != 4'd0) && (next_len_q[r] <= 4'd8))));
        `JOBQ_INV(ok_fetch, (u_jobq.u_jobq_props.beats_due_q[r] == due));
        `JOBQ_INV(ok_fetch, ((u_jobq.u_fetch.outstanding_q[r] == 2'(bursts_q[r]) + 2'(request))
                && (u_jobq.u_fetch.outstanding_q[r] <= 2'd2)));
        `JOBQ_INV(ok_fetch, (reserved == 8'(due) + (request ? 8'(u_jobq.u_fetch.req_q.beats) : 8'd0)));
        `JOBQ_INV(ok_fetch, (u_jobq.u_fetch.sq_fetch_q[r] == sq_cons[r] + RING_IDX_W'(reserved)));
        // An accepted enable clears SQ_PROD a cycle ahead of the start pulse
        `JOBQ_INV(ok_fetch, (start_q[r] || (((RING_IDX_W + 1)'(submitted) <= ((RING_IDX_W + 1)'(1) << SQ_LOG2[r]))
                               && (RING_IDX_W'(reserved) <= submitted))));
        `JOBQ_INV(ok_fetch, (!start_q[r] || ((sq_prod_q[r] == '0) && (cq_cons_q[r] == '0))));
        `JOBQ_INV(ok_fetch, (u_jobq.u_jobq_props.consumed_q[r] == sq_cons[r]));

        // Registered configuration, one cycle after reset
        `JOBQ_INV(ok_fetch, (!configured_q || (u_jobq.cfg_q[r].sq_base == ring_cfg[r].sq_base)
                && (u_jobq.cfg_q[r].sq_log2_size == ring_cfg[r].sq_log2_size)
                && (u_jobq.cfg_q[r].cq_base == ring_cfg[r].cq_base)
                && (u_jobq.cfg_q[r].cq_log2_size == ring_cfg[r].cq_log2_size)
                && (u_jobq.cfg_q[r].win_base == ring_cfg[r].win_base)
                && (u_jobq.cfg_q[r].win_limit == ring_cfg[r].win_limit)
                && (u_jobq.cfg_q[r].weight == ring_cfg[r].weight)
                && (u_jobq.cfg_q[r].quota == ring_cfg[r].quota)
                && (u_jobq.sq_size_q[r] == ((RING_IDX_W + 1)'(1) << SQ_LOG2[r]))
                && (u_jobq.sq_mask_q[r] == ((RING_IDX_W + 1)'(1) << SQ_LOG2[r]) - 1'b1)
                && (u_jobq.cq_size_q[r] == ((RING_IDX_W + 1)'(1) << CQ_LOG2[r]))
                && (u_jobq.cq_mask_q[r] == ((RING_IDX_W + 1)'(1) << CQ_LOG2[r]) - 1'b1)));
        `JOBQ_INV(ok_fetch, (!settled_q || (u_jobq.quota_q[r] == ring_cfg[r].quota)));
        `JOBQ_INV(ok_fetch, ((u_jobq.u_rec.space_q[r] <= 4'(REC_BURST_MAX))
                && (u_jobq.u_rec.wrap_q[r] <= 4'(REC_BURST_MAX)) && (u_jobq.u_rec.room_q[r] <= 4'(REC_BURST_MAX))));

        // Control writes
        `JOBQ_INV(ok_fetch, (!abort_q[r] || !enable_q[r]));
        `JOBQ_INV(ok_fetch, (!ring_aborting[r] || (!enable_q[r] && !u_jobq.gate_q[r] && !start_q[r])));
        `JOBQ_INV(ok_fetch, (!start_q[r] || (enable_q[r] && !u_jobq.gate_q[r] && !u_jobq.busy[r])));
        `JOBQ_INV(ok_fetch, (!u_jobq.gate_q[r] || enable_q[r] || control_q[r] || ring_error[r]));
        `JOBQ_INV(ok_fetch, (!rec_error[r] || ring_error[r]));
        if (r >= ACTIVE_RINGS) begin
          `JOBQ_INV(ok_fetch, (!enable_q[r] && !start_q[r] && !abort_q[r] && !u_jobq.gate_q[r]
                  && !ring_aborting[r] && !ring_error[r] && (issue_ptr[r] == sq_cons[r])
                  && (u_jobq.u_rec.in_flight_q[r] == '0) && (reserved == '0)
                  && (cq_prod[r] == issue_ptr[r]) && (u_jobq.u_jobq_props.acked_q[r] == issue_ptr[r])
                  && !(u_jobq.u_fetch.req_valid_q && (u_jobq.u_fetch.req_q.ring == um_ring_t'(r)))));
        end
      end
      `JOBQ_INV(ok_fetch, (!u_jobq.u_fetch.req_valid_q
              || ((u_jobq.u_fetch.req_q.beats != 4'd0) && (u_jobq.u_fetch.req_q.beats <= 4'd8))));

      // Follow the burst sizing stages. A grant, start or quota change sets the quiet
      // count to four, so a stage is current once the count has fallen past it.
      begin
        logic [2:0] quiet;
        logic [7:0] occupied;
        quiet = 3'(u_jobq.u_fetch.quiet_q);
        occupied = '0;
        for (int r = 0; r < NUM_RINGS; r++) begin
          occupied = occupied + 8'(u_jobq.u_table.held_q[r]) + 8'(u_jobq.u_fetch.reserved_q[r]);
        end
        `JOBQ_INV(ok_fetch, (quiet <= 3'd4));
        `JOBQ_INV(ok_fetch, ((quiet > 3'd1) || (8'(u_jobq.u_fetch.total_free_q) + occupied <= 8'(JOB_ENTRIES))));
        for (int r = 0; r < NUM_RINGS; r++) begin
          logic   [7:0] ring_occupied;
          um_ring_idx_t pending;
          ring_occupied = 8'(u_jobq.u_table.held_q[r]) + 8'(u_jobq.u_fetch.reserved_q[r]);
          pending = sq_prod_q[r] - u_jobq.u_fetch.sq_fetch_q[r];
          `JOBQ_INV(ok_fetch, ((u_jobq.u_fetch.pend_q[r] <= 4'd8) && (u_jobq.u_fetch.part_q[r] <= 4'd8)
                  && (u_jobq.u_fetch.part3_q[r] <= 4'd8) && (u_jobq.u_fetch.size_q[r] <= 4'd8)));
          `JOBQ_INV(ok_fetch, (u_jobq.u_fetch.sized_q[r] == (u_jobq.u_fetch.size_q[r] != '0)));
          `JOBQ_INV(ok_fetch, (u_jobq.u_fetch.open_reads_q[r] == (u_jobq.u_fetch.outstanding_q[r] < 2'd2)));
          `JOBQ_INV(ok_fetch, ((quiet > 3'd3) || (8'(u_jobq.u_fetch.occ_q[r]) >= ring_occupied)));
          `JOBQ_INV(ok_fetch, ((quiet > 3'd2) || (8'(u_jobq.u_fetch.occ2_q[r]) >= ring_occupied)));
          `JOBQ_INV(ok_fetch, ((quiet != 3'd0) || (8'(u_jobq.u_fetch.size_q[r]) + occupied <= 8'(JOB_ENTRIES))));

          // Dispatch queue room, granted descriptors included
          begin
            logic [7:0] queued;
            queued = 8'(u_jobq.dq_count[r]) + 8'(u_jobq.u_fetch.unresolved_q[r]);
            `JOBQ_INV(ok_fetch, (8'(u_jobq.u_fetch.unresolved_q[r])
                    == 8'(u_jobq.u_fetch.reserved_q[r])
                       + 8'(u_jobq.u_check.valid_q && (u_jobq.u_check.ring_q == um_ring_t'(r)))));
            `JOBQ_INV(ok_fetch, (queued <= 8'(DQ_DEPTH)));
            `JOBQ_INV(ok_fetch, ((quiet > 3'd3) || (8'(u_jobq.u_fetch.dq_used_q[r]) >= queued)));
            `JOBQ_INV(ok_fetch, ((quiet > 3'd2) || (8'(u_jobq.u_fetch.part_q[r]) + queued <= 8'(DQ_DEPTH))));
            `JOBQ_INV(ok_fetch, ((quiet > 3'd1) || (8'(u_jobq.u_fetch.part3_q[r]) + queued <= 8'(DQ_DEPTH))));
            `JOBQ_INV(ok_fetch, ((quiet != 3'd0) || (8'(u_jobq.u_fetch.size_q[r]) + queued <= 8'(DQ_DEPTH))));
          end
          if (!start_q[r]) begin
            `JOBQ_INV(ok_fetch, (RING_IDX_W'(u_jobq.cfg_q[r].sq_prod - u_jobq.u_fetch.sq_fetch_q[r]) <= pending));
            `JOBQ_INV(ok_fetch, ((quiet > 3'd3) || (RING_IDX_W'(u_jobq.u_fetch.pend_q[r]) <= pending)));
            `JOBQ_INV(ok_fetch, ((quiet > 3'd2) || (RING_IDX_W'(u_jobq.u_fetch.part_q[r]) <= pending)));
            `JOBQ_INV(ok_fetch, ((quiet > 3'd1) || (RING_IDX_W'(u_jobq.u_fetch.part3_q[r]) <= pending)));
            `JOBQ_INV(ok_fetch, ((quiet != 3'd0) || (RING_IDX_W'(u_jobq.u_fetch.size_q[r]) <= pending)));
          end
        end
      end
    end
  end

  // Check the descriptor check stage and open bursts
  always_comb begin
    ok_check = 1'b1;
    if (rst_ni) begin
      if (u_jobq.u_check.valid_q) begin
        um_job_id_t e;
        um_ring_t   r;
        e = u_jobq.u_check.job_q;
        r = u_jobq.u_check.ring_q;
        `JOBQ_INV(ok_check, (used[e] && in_burst[e] && (entry_ring[e] == r) && (entry_status[e] == ST_OK)
                && (entry_parity[e] == u_jobq.u_check.parity_q)
                && (u_jobq.u_check.job_data_q.job == e)
                && (entry_pos_q[e] == sq_cons[r] - 1'b1) && (32'(r) < ACTIVE_RINGS)));
        `JOBQ_INV(ok_check, (u_jobq.u_check.parity_q
                == (u_jobq.u_check.last_q ? !u_jobq.parity_q[r] : u_jobq.parity_q[r])));
        `JOBQ_INV(ok_check, (u_jobq.u_check.last_q || (bursts_q[r] != 2'd0)));
      end
      for (int e = 0; e < JOB_ENTRIES; e++) begin
        um_ring_t r;
        logic     closing;
        r = entry_ring[e];
        closing = u_jobq.u_check.valid_q && (u_jobq.u_check.ring_q == r) && u_jobq.u_check.last_q;
        if (in_burst[e]) begin
          `JOBQ_INV(ok_check, (entry_parity[e] == (closing ? !u_jobq.parity_q[r] : u_jobq.parity_q[r])));
          `JOBQ_INV(ok_check, (closing || (bursts_q[r] != 2'd0)));
        end
      end
    end
  end

  // Check the job table
  always_comb begin
    ok_table = 1'b1;
    if (rst_ni) begin
      logic [7:0] held_total;
      logic [JOB_ENTRIES-1:0] available;
      available = ~used & ~freed_q;
      for (int e = 0; e < JOB_ENTRIES; e++) begin
        logic        unit_status;
        um_status_e  status;
        status = entry_status[e];
        unit_status = (status == ST_OK) || (status == ST_NONFINITE) || (status == ST_NOT_HERMITIAN)
                      || (status == ST_READ_ERROR) || (status == ST_WRITE_ERROR);
        `JOBQ_INV(ok_table, (used[e] || (!done[e] && !in_burst[e] && !in_record[e] && !retire[e]
                            && !retire_pick[e] && !job_out[e])));
        `JOBQ_INV(ok_table, (!used[e] || (32'(entry_ring[e]) < ACTIVE_RINGS)));
        `JOBQ_INV(ok_table, (!in_burst[e] || (!done[e] && !in_record[e] && !retire[e] && !retire_pick[e]
                                 && ((status == ST_OK) || !unit_status))));
        `JOBQ_INV(ok_table, (!in_record[e] || done[e]));
        `JOBQ_INV(ok_table, (!(retire[e] || retire_pick[e])
                || (done[e] && (in_record[e] || ring_error[entry_ring[e]]))));
        `JOBQ_INV(ok_table, (!job_out[e] || (!done[e] && !in_burst[e] && (status == ST_OK)
                                && (entry_ring[e] == u_jobq.u_jobq_props.job_ring_q[e]))));
        `JOBQ_INV(ok_table, (!(fin_seen[e] && used[e])
                || (done[e] && (status == u_jobq.u_jobq_props.fin_status_q[e]))));
        `JOBQ_INV(ok_table, (!fin_seen[e] || used[e] || !free_next[e]));
        `JOBQ_INV(ok_table, (!(used[e] && done[e] && !fin_seen[e]) || !unit_status));
      end
      `JOBQ_INV(ok_table, (((retire_pick & (retire_pick - 1'b1)) == '0) && (u_jobq.u_table.retire_valid_q == (retire_pick != '0))
              && ((retire & retire_pick) == '0)));
      `JOBQ_INV(ok_table, (((free_next & (free_next - 1'b1)) == '0) && ((free_next & used) == '0)
              && (u_jobq.u_table.free_valid_q == (free_next != '0))));
      // The free pick is the lowest entry that is unused and was not freed in the last
      // cycle, because the search reads the used bits before the release. It is first
      // made in the cycle after reset.
      `JOBQ_INV(ok_table, (((freed_q & used) == '0) && ((freed_q & (freed_q - 1'b1)) == '0)
              && (!configured_q || (free_next == (available & (~available + 1'b1))))));
      held_total = 8'(freed_q != '0);
      `JOBQ_INV(ok_table, (configured_q || ((used == '0) && (free_next == '0) && !u_jobq.u_fetch.req_valid_q
                               && !u_jobq.u_check.valid_q && (bursts_q[0] == '0)
                               && (bursts_q[1] == '0))));
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic [7:0] count;
        logic [7:0] out_count;
        count = '0;
        out_count = '0;
        for (int e = 0; e < JOB_ENTRIES; e++) begin
          count = count + 8'(used[e] && (entry_ring[e] == um_ring_t'(r)));
          out_count = out_count + 8'(job_out[e] && (u_jobq.u_jobq_props.job_ring_q[e] == um_ring_t'(r)));
        end
        `JOBQ_INV(ok_table, (8'(u_jobq.u_table.held_q[r]) == count));
        `JOBQ_INV(ok_table, (8'(u_jobq.u_jobq_props.jobs_out_q[r]) == out_count));
        held_total = held_total + count + 8'(u_jobq.u_fetch.reserved_q[r]);
      end
      `JOBQ_INV(ok_table, (held_total <= 8'(JOB_ENTRIES)));
    end
  end

  // Check the dispatch queues and the dispatch register
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_dq_check
    always_comb begin
      ok_queue[r] = 1'b1;
      if (rst_ni) begin
        logic [DQ_PTR_W-1:0] filled;
        logic [DQ_PTR_W-1:0] committed;
        filled = dq_wr_ptr[r] - dq_rd_ptr[r];
        committed = dq_commit_ptr[r] - dq_rd_ptr[r];
        `JOBQ_INV(ok_queue[r], ((filled <= DQ_PTR_W'(DQ_DEPTH)) && (committed <= filled)
                && (DQ_PTR_W'(u_jobq.dq_count[r]) == filled + DQ_PTR_W'(dq_head_valid[r]))));
        if (r >= ACTIVE_RINGS) begin
          `JOBQ_INV(ok_queue[r], ((filled == '0) && !dq_head_valid[r]));
        end
        for (int i = 0; i < ((r < ACTIVE_RINGS) ? DQ_DEPTH : 0); i++) begin
          logic       [DQ_PTR_W-1:0] slot;
          um_job_id_t       e;
          slot = dq_rd_ptr[r] + DQ_PTR_W'(i);
          e = dq_mem[r][slot[DQ_IDX_W-1:0]].job;
          if (DQ_PTR_W'(i) < committed) begin
            `JOBQ_INV(ok_queue[r], (used[e] && (entry_ring[e] == um_ring_t'(r)) && !done[e] && !in_burst[e]
                    && (entry_status[e] == ST_OK) && !job_out[e] && (entry_slot_q[e] == slot)
                    && !(u_jobq.job_valid_q && (u_jobq.job_q.job == e))
                    && !(dq_head_valid[r] && (dq_head[r].job == e))));
          end else if (DQ_PTR_W'(i) < filled) begin
            `JOBQ_INV(ok_queue[r], (used[e] && (entry_ring[e] == um_ring_t'(r)) && in_burst[e]
                    && (entry_status[e] == ST_OK) && (entry_slot_q[e] == slot)
                    && !(u_jobq.u_check.valid_q && (u_jobq.u_check.job_q == e))));
          end
        end
        if (dq_head_valid[r]) begin
          um_job_id_t e;
          e = dq_head[r].job;
          `JOBQ_INV(ok_queue[r], (used[e] && (entry_ring[e] == um_ring_t'(r)) && !done[e] && !in_burst[e]
                  && (entry_status[e] == ST_OK) && !job_out[e]
                  && (entry_slot_q[e] == dq_rd_ptr[r] - 1'b1)
                  && !(u_jobq.job_valid_q && (u_jobq.job_q.job == e))));
        end
      end
    end
  end

  always_comb begin
    ok_handout = 1'b1;
    if (rst_ni && u_jobq.job_valid_q) begin
      um_job_id_t e;
      e = u_jobq.job_q.job;
      `JOBQ_INV(ok_handout, (used[e] && (entry_ring[e] == u_jobq.job_q.ring) && !done[e] && !in_burst[e]
              && (entry_status[e] == ST_OK) && !job_out[e]));
    end
  end

  // Check the order queue window of each ring not in its error state
  logic [NUM_RINGS-1:0] assembling;

  logic [3:0] retiring[NUM_RINGS];

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      assembling[r] = ((asm_state == A_COLLECT) || (asm_state == A_REQ))
                      && (asm_ring == um_ring_t'(r));
      retiring[r] = '0;
      for (int e = 0; e < JOB_ENTRIES; e++) begin
        retiring[r] = retiring[r] + 4'(used[e] && (entry_ring[e] == um_ring_t'(r))
                                        && (retire[e] || retire_pick[e]));
      end
    end
  end

  always_comb begin
    ok_window = 1'b1;
    ok_count = 1'b1;
    ok_hint = 1'b1;
    for (int r = 0; r < NUM_RINGS; r++) begin
      ok_order[r] = 1'b1;
      ok_tag[r] = 1'b1;
    end
    if (rst_ni) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        um_ring_idx_t window;
        window = sq_cons[r] - issue_ptr[r];
        `JOBQ_INV(ok_window, (u_jobq.u_jobq_props.issued_q[r] == issue_ptr[r]));
        // The window stays bounded in the error state, where beats still arrive for
        // the reserved entries but no record is issued
        `JOBQ_INV(ok_window, ((RING_IDX_W + 1)'(window) + (RING_IDX_W + 1)'(u_jobq.u_fetch.reserved_q[r]) <= (RING_IDX_W + 1)'(JOB_ENTRIES)));
        if ((r < ACTIVE_RINGS) && !ring_error[r]) begin
          `JOBQ_INV(ok_window, (window <= RING_IDX_W'(JOB_ENTRIES)));
          `JOBQ_INV(ok_window, (RING_IDX_W'(u_jobq.u_rec.in_flight_q[r]) == issue_ptr[r] - cq_prod[r]));
          `JOBQ_INV(ok_window, (u_jobq.u_jobq_props.acked_q[r] == cq_prod[r]));
          // Count every held entry once, in the window, in flight or retiring, so that no
          // step needs a counting argument over the order queue
          `JOBQ_INV(ok_count, (RING_IDX_W'(u_jobq.u_table.held_q[r])
                  == window + RING_IDX_W'(u_jobq.u_rec.in_flight_q[r]) + RING_IDX_W'(retiring[r])));
          if (u_jobq.u_rec.hint_valid_q[r]) begin
            `JOBQ_INV(ok_hint, ((window != '0)
                    && (!assembling[r] || ((asm_state == A_COLLECT) && u_jobq.u_rec.stop_q
                                           && (asm_taken == '0)))
                    && (u_jobq.u_rec.hint_job_q[r] == oq_mem[{um_ring_t'(r), issue_ptr[r][JOB_ID_W-1:0]}])));
          end
          for (int k = 0; k < JOB_ENTRIES; k++) begin
            um_ring_idx_t position;
            um_job_id_t   e;
            position = issue_ptr[r] + RING_IDX_W'(k);
            e = oq_mem[{um_ring_t'(r), position[JOB_ID_W-1:0]}];
            if (RING_IDX_W'(k) < window) begin
              `JOBQ_INV(ok_order[r], (used[e] && (entry_ring[e] == um_ring_t'(r)) && (entry_pos_q[e] == position)
                      && !retire[e] && !retire_pick[e]
                      && (in_record[e] == (assembling[r] && (4'(k) < asm_taken)))));
              `JOBQ_INV(ok_tag[r], ((u_jobq.u_jobq_props.desc_job_q[r][position[JOB_ID_W-1:0]] == e)
                      && (tag_mem[e] == u_jobq.u_jobq_props.desc_tag_q[r][position[JOB_ID_W-1:0]])));
            end
          end
        end
      end
    end
  end

  // Check the record bursts in flight
  always_comb begin
    ok_fifo = 1'b1;
    ok_sums = 1'b1;
    ok_burst = 1'b1;
    if (rst_ni) begin
      logic         [5:0] records   [NUM_RINGS];
      logic         [2:0] unreported[NUM_RINGS];
      logic         [2:0] flight;
      logic               reported;
      reported = u_jobq.u_rec.done_valid_q;
      flight = fifo_count - 3'(reported);
      for (int r = 0; r < NUM_RINGS; r++) begin
        records[r] = '0;
        unreported[r] = '0;
      end
      `JOBQ_INV(ok_fifo, ((fifo_count <= 3'(FIFO_DEPTH)) && (fifo_wr == fifo_rd + 2'(fifo_count))
              && (!reported || (fifo_count != '0))));
      `JOBQ_INV(ok_fifo, (u_jobq.u_jobq_props.flight_q == flight));
      for (int i = 0; i < FIFO_DEPTH; i++) begin
        if (3'(i) < fifo_count) begin
          um_ring_t r;
          r = burst_ring[i];
          `JOBQ_INV(ok_fifo, ((burst_count[i] != '0) && (burst_count[i] <= 4'(REC_BURST_MAX))
                  && (32'(r) < ACTIVE_RINGS)));
          for (int k = 0; k < REC_BURST_MAX; k++) begin
            um_job_id_t e;
            e = fifo_data[burst_slot[i]][JOB_ID_W*k+:JOB_ID_W];
            if (4'(k) < burst_count[i]) begin
              `JOBQ_INV(ok_burst, (sent_q[e] && (sent_slot_q[e] == burst_slot[i])
                      && (sent_index_q[e] == LIST_W'(k))));
            end
          end
          records[r] = records[r] + 6'(burst_count[i]);
          if ((i > 0) || !reported) begin
            unreported[r] = unreported[r] + 1'b1;
          end
          if ((3'(i) >= 3'(reported)) && (3'(i) < fifo_count)) begin
            `JOBQ_INV(ok_fifo, ((u_jobq.u_jobq_props.flight_ring_q[i-32'(reported)] == r)
                    && (u_jobq.u_jobq_props.flight_count_q[i-32'(reported)] == burst_count[i])));
          end
        end
      end
      for (int e = 0; e < JOB_ENTRIES; e++) begin
        if (sent_q[e]) begin
          logic [1:0] place;
          place = sent_slot_q[e] - fifo_rd;
          `JOBQ_INV(ok_burst, ((3'(place) < fifo_count) && (4'(sent_index_q[e]) < burst_count[place])
                  && (fifo_data[sent_slot_q[e]][JOB_ID_W*sent_index_q[e]+:JOB_ID_W] == um_job_id_t'(e))));
          `JOBQ_INV(ok_burst, (used[e] && (entry_ring[e] == burst_ring[place]) && done[e] && in_record[e]
                  && !retire[e] && !retire_pick[e] && !listed_q[e]));
        end
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        `JOBQ_INV(ok_sums, (u_jobq.u_rec.in_flight_q[r] == 6'(records[r])));
        `JOBQ_INV(ok_sums, (3'(u_jobq.u_jobq_props.bursts_q[r]) == unreported[r]));
      end
      if (reported) begin
        `JOBQ_INV(ok_fifo, ((u_jobq.u_rec.done_q.ring == burst_ring[0])
                && (u_jobq.u_jobq_props.ack_q == (NUM_RINGS'(1) << burst_ring[0]))
                && (u_jobq.u_jobq_props.ack_error_q == u_jobq.u_rec.done_q.error)
                && (u_jobq.u_jobq_props.ack_count_q == burst_count[0])));
      end else begin
        `JOBQ_INV(ok_fifo, (u_jobq.u_jobq_props.ack_q == '0));
      end
    end
  end

  // Check the burst being assembled
  always_comb begin
    ok_assembly = 1'b1;
    ok_records = 1'b1;
    ok_collect = 1'b1;
    if (rst_ni) begin
      um_ring_t     r;
      um_ring_idx_t window;
      logic   [3:0] issued;
      r = asm_ring;
      window = sq_cons[r] - issue_ptr[r];
      issued = u_jobq.u_rec.issued_q;
      if (asm_state != A_COLLECT) begin
        `JOBQ_INV(ok_collect, (!u_jobq.u_rec.p1_valid_q && !u_jobq.u_rec.p2_valid_q));
      end
      if ((asm_state == A_COLLECT) || (asm_state == A_REQ)) begin
        `JOBQ_INV(ok_assembly, ((fifo_count < 3'(FIFO_DEPTH)) && (32'(r) < ACTIVE_RINGS)
                && (u_jobq.u_rec.cur_limit_q <= 4'(REC_BURST_MAX))
                && (asm_taken <= u_jobq.u_rec.cur_limit_q)
                && (RING_IDX_W'(asm_taken) <= window)));
        for (int k = 0; k < REC_BURST_MAX; k++) begin
          um_job_id_t e;
          e = u_jobq.u_rec.list_q[k];
          if (4'(k) < asm_taken) begin
            `JOBQ_INV(ok_assembly, (listed_q[e] && (listed_index_q[e] == LIST_W'(k))));
            if (!(u_jobq.u_rec.p2_valid_q && (4'(k) == asm_taken - 1'b1))) begin
              um_ring_idx_t position;
              position = issue_ptr[r] + RING_IDX_W'(k);
              `JOBQ_INV(ok_records, ((u_jobq.u_rec.records_q[k].index == position)
                      && (u_jobq.u_rec.records_q[k].status == entry_status[e])
                      && (u_jobq.u_rec.records_q[k].tag
                          == ((entry_status[e] == ST_DESC_ERROR) ? 32'd0
                              : u_jobq.u_jobq_props.desc_tag_q[r][position[JOB_ID_W-1:0]]))));
            end
          end
        end
      end
      if (asm_state == A_REQ) begin
        `JOBQ_INV(ok_assembly, (asm_taken != '0));
      end

      // Check each entry taken into the burst by its own index
      for (int e = 0; e < JOB_ENTRIES; e++) begin
        if (listed_q[e]) begin
          um_ring_idx_t position;
          position = issue_ptr[r] + RING_IDX_W'(listed_index_q[e]);
          `JOBQ_INV(ok_assembly, (((asm_state == A_COLLECT) || (asm_state == A_REQ))
                  && (4'(listed_index_q[e]) < asm_taken)
                  && (u_jobq.u_rec.list_q[listed_index_q[e]] == um_job_id_t'(e))));
          `JOBQ_INV(ok_assembly, (used[e] && (entry_ring[e] == r) && done[e] && in_record[e] && !retire[e]
                  && !retire_pick[e] && !sent_q[e] && (entry_pos_q[e] == position)));
          // Tie the entry to its descriptor, also in the error state where the tag
          // group does not hold
          `JOBQ_INV(ok_assembly, ((u_jobq.u_jobq_props.desc_job_q[r][position[JOB_ID_W-1:0]] == um_job_id_t'(e))
                  && (tag_mem[e] == u_jobq.u_jobq_props.desc_tag_q[r][position[JOB_ID_W-1:0]])));
        end
      end
      if ((asm_state == A_COLLECT) && !ring_error[r]) begin
        `JOBQ_INV(ok_collect, ((u_jobq.u_rec.next_pos_q == issue_ptr[r] + RING_IDX_W'(issued))
                && (issued <= u_jobq.u_rec.cur_limit_q) && (RING_IDX_W'(issued) <= window)
                && (u_jobq.u_rec.stop_q
                    ? (((issued == asm_taken + 1'b1) && !u_jobq.u_rec.p1_valid_q) || (issued == asm_taken + 4'd2))
                    : (issued == asm_taken + 4'(u_jobq.u_rec.p1_valid_q)))));
        // A read issued in the miss cycle returns after the stop and is dropped, so the
        // read in flight is the last one issued, not always the next one taken
        if (u_jobq.u_rec.p1_valid_q) begin
          um_job_id_t   e;
          um_ring_idx_t position;
          e = u_jobq.u_rec.oq_job;
          position = issue_ptr[r] + RING_IDX_W'(issued) - 1'b1;
          `JOBQ_INV(ok_collect, (used[e] && (entry_ring[e] == r) && !in_record[e] && (entry_pos_q[e] == position)
                  && (u_jobq.u_jobq_props.desc_job_q[r][position[JOB_ID_W-1:0]] == e)));
        end
        if (u_jobq.u_rec.p2_valid_q) begin
          `JOBQ_INV(ok_collect, ((asm_taken != '0) && (4'(u_jobq.u_rec.p2_slot_q) == asm_taken - 1'b1)
                  && (u_jobq.u_rec.p2_status_q
                      == entry_status[u_jobq.u_rec.list_q[u_jobq.u_rec.p2_slot_q]])
                  && (u_jobq.u_rec.tag_data == tag_mem[u_jobq.u_rec.list_q[u_jobq.u_rec.p2_slot_q]])));
        end
      end
    end
  end

  // Check that a ring never holds more jobs than its completion ring has slots
  logic ok_room;

  always_comb begin
    ok_room = 1'b1;
    if (rst_ni) begin
      for (int r = 0; r < ACTIVE_RINGS; r++) begin
        um_ring_idx_t ahead;
        um_ring_idx_t ahead_cfg;
        um_ring_idx_t lag;
        logic [RING_IDX_W:0] size;
        logic [2:0] quiet;
        ahead = sq_cons[r] + RING_IDX_W'(u_jobq.u_fetch.reserved_q[r]) - cq_cons_q[r];
        ahead_cfg = u_jobq.u_fetch.sq_fetch_q[r] - u_jobq.cfg_q[r].cq_cons;
        lag = cq_cons_q[r] - u_jobq.cfg_q[r].cq_cons;
        size = (RING_IDX_W + 1)'(1) << CQ_LOG2[r];
        quiet = 3'(u_jobq.u_fetch.quiet_q);
        // Keep the fetch registers at reset until the configuration is registered
        `JOBQ_INV(ok_room, (configured_q || ((u_jobq.u_fetch.cq_ahead_q[r] == '0) && (u_jobq.u_fetch.cq_room_q[r] == '0)
                && (u_jobq.u_fetch.cq_occ_q[r] == '0) && (u_jobq.u_fetch.sq_fetch_q[r] == '0)
                && (u_jobq.cfg_q[r].cq_cons == '0) && (u_jobq.u_fetch.quiet_q == '0) && (u_jobq.cq_size_q[r] == '0)
                && (u_jobq.u_fetch.part3_q[r] == '0) && (u_jobq.u_fetch.size_q[r] == '0)
                && (cq_cons_q[r] == '0) && (cq_prod[r] == '0) && (sq_cons[r] == '0) && (u_jobq.u_fetch.reserved_q[r] == '0))));
        if (configured_q && !start_q[r] && !ring_error[r]) begin
          `JOBQ_INV(ok_room, ((RING_IDX_W + 1)'(ahead) <= size));
          // Fetch pipeline stages, against the lagging CQ_CONS copy they read
          `JOBQ_INV(ok_room, ((RING_IDX_W + 1)'(ahead) + (RING_IDX_W + 1)'(lag) == (RING_IDX_W + 1)'(ahead_cfg)));
          `JOBQ_INV(ok_room, ((RING_IDX_W + 1)'(ahead_cfg) <= size));
          `JOBQ_INV(ok_room, ((RING_IDX_W + 1)'(lag) <= (RING_IDX_W + 1)'(RING_IDX_W'(cq_prod[r] - u_jobq.cfg_q[r].cq_cons))));
          `JOBQ_INV(ok_room, ((quiet > 3'd3) || (((RING_IDX_W + 1)'(ahead_cfg) <= (RING_IDX_W + 1)'(u_jobq.u_fetch.cq_ahead_q[r]))
                  && ((RING_IDX_W + 1)'(u_jobq.u_fetch.cq_ahead_q[r]) <= (RING_IDX_W + 1)'(ahead_cfg) + 17'd16))));
          `JOBQ_INV(ok_room, ((quiet > 3'd2) || ((RING_IDX_W + 1)'(u_jobq.u_fetch.cq_room_q[r]) + (RING_IDX_W + 1)'(ahead_cfg) <= size)));
          `JOBQ_INV(ok_room, ((quiet > 3'd1) || ((RING_IDX_W + 1)'(u_jobq.u_fetch.part3_q[r]) + (RING_IDX_W + 1)'(ahead_cfg) <= size)));
          `JOBQ_INV(ok_room, ((quiet != 3'd0) || ((RING_IDX_W + 1)'(u_jobq.u_fetch.size_q[r]) + (RING_IDX_W + 1)'(ahead_cfg) <= size)));
          `JOBQ_INV(ok_room, ((RING_IDX_W + 1)'(RING_IDX_W'(cq_prod[r] - cq_cons_q[r]))
                              <= ((RING_IDX_W + 1)'(1) << CQ_LOG2[r])));
        end
      end
    end
  end

  // Collect the properties of the job queue
  always_comb begin
    logic rec_take;
    rec_take = rec_req_valid && rec_req_ready_i;
    ok_props = !rst_ni
               || ((!rec_take || (u_jobq.u_jobq_props.rec_in_order && u_jobq.u_jobq_props.rec_consumed
                                  && u_jobq.u_jobq_props.rec_tagged
                                  && (u_jobq.u_jobq_props.flight_q < 3'(FIFO_DEPTH))))
                   && (&u_jobq.u_jobq_props.idle_complete) && (&u_jobq.u_jobq_props.abort_clean)
                   && (&u_jobq.u_jobq_props.counts_match) && u_jobq.u_jobq_props.fin_live
                   && !(job_valid && job_ready_i && job_out[job.job])
                   && u_jobq.u_jobq_props.record_finished && u_jobq.u_jobq_props.record_status
                   && u_jobq.u_jobq_props.record_source);
  end

  // Check each group as one assertion, the form the split proof reads
  always_comb begin
    if (rst_ni) begin
      holds_fetch : assert (ok_fetch);
      holds_check : assert (ok_check);
      holds_table : assert (ok_table);
      holds_queue0 : assert (ok_queue[0]);
      holds_queue1 : assert (ok_queue[1]);
      holds_handout : assert (ok_queue[2] && ok_queue[3] && ok_handout && ok_order[2] && ok_order[3]
                              && ok_tag[2] && ok_tag[3]);
      holds_window : assert (ok_window);
      holds_count : assert (ok_count);
      holds_hint : assert (ok_hint);
      holds_order0 : assert (ok_order[0]);
      holds_order1 : assert (ok_order[1]);
      holds_tag0 : assert (ok_tag[0]);
      holds_tag1 : assert (ok_tag[1]);
      holds_fifo : assert (ok_fifo);
      holds_sums : assert (ok_sums);
      holds_burst : assert (ok_burst);
      holds_assembly : assert (ok_assembly);
      holds_records : assert (ok_records);
      holds_collect : assert (ok_collect);
      holds_props : assert (ok_props);
      holds_room : assert (ok_room);
    end
  end

`ifdef JOBQ_SPLIT
  // Assume every group in the last cycle. A task that keeps the assertions of one
  // group then proves that group one cycle on, and the tasks of all groups together
  // make the full induction step. Each group is assumed on its own, so that a task
  // may drop the groups its step does not need, which only weakens what it assumes.
  logic [20:0] groups;
  logic [20:0] groups_q;

  assign groups = {ok_fetch, ok_check, ok_table, ok_queue[0], ok_queue[1],
                   ok_queue[2] && ok_queue[3] && ok_handout && ok_order[2] && ok_order[3]
                   && ok_tag[2] && ok_tag[3],
                   ok_window, ok_count, ok_hint, ok_order[0], ok_order[1], ok_tag[0], ok_tag[1],
                   ok_fifo, ok_sums, ok_burst, ok_assembly, ok_records, ok_collect, ok_props,
                   ok_room};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      groups_q <= '1;
    end else begin
      groups_q <= groups;
    end
  end

  always_comb begin
    if (rst_ni) begin
      was_fetch : assume (groups_q[20]);
      was_check : assume (groups_q[19]);
      was_table : assume (groups_q[18]);
      was_queue0 : assume (groups_q[17]);
      was_queue1 : assume (groups_q[16]);
      was_handout : assume (groups_q[15]);
      was_window : assume (groups_q[14]);
      was_count : assume (groups_q[13]);
      was_hint : assume (groups_q[12]);
      was_order0 : assume (groups_q[11]);
      was_order1 : assume (groups_q[10]);
      was_tag0 : assume (groups_q[9]);
      was_tag1 : assume (groups_q[8]);
      was_fifo : assume (groups_q[7]);
      was_sums : assume (groups_q[6]);
      was_burst : assume (groups_q[5]);
      was_assembly : assume (groups_q[4]);
      was_records : assume (groups_q[3]);
      was_collect : assume (groups_q[2]);
      was_props : assume (groups_q[1]);
      was_room : assume (groups_q[0]);
    end
  end
`endif

  // Reach an abort with jobs held, and a completion ring wrap. The wrap is a record
  // written into slot 0 of ring 0 a second time, with CQ_PROD past the ring size, so
  // that the index bit above the slot bits has toggled.
  logic wrap_write;

  assign wrap_write = rec_req_valid && rec_req_ready_i && (rec_req.ring == um_ring_t'(0))
                      && (rec_req.addr == ring_cfg[0].cq_base)
                      && (rec_req.records[0].index == RING_IDX_W'(1) << CQ_LOG2[0])
                      && (cq_prod[0] >= RING_IDX_W'(1) << CQ_LOG2[0]);

  always_comb begin
    if (rst_ni) begin
      cover_abort_held : cover (ring_aborting[0] && (u_jobq.u_table.held_q[0] != '0)
                                && (cq_prod[0] != '0));
      cover_cq_wrap : cover (wrap_write);
    end
  end

`ifdef JOBQ_WRAP_COVER
  // Keep ring 1 off, give only descriptors of a reserved mode, which finish at the
  // check stage, and answer every request at once, so that the wrap is found at a
  // smaller depth
  always_comb begin
    if (rst_ni) begin
      assume (!enable_write_i[1] && !doorbell_i[1]);
      assume ((abort_write_i == '0) && (disable_write_i == '0));
      assume (!desc_beat_error_i && !rec_done_error_i && (desc_kind_i == 2'd3));
      assume (!job_ready_i && !ld_fin_valid_i && !seq_fin_valid_i && !st_fin_valid_i);
      assume (desc_req_ready_i && rec_req_ready_i);
      assume (rec_done_valid_i == (u_jobq.u_jobq_props.flight_q != '0));
    end
  end
`endif

`ifdef JOBQ_PROGRESS
  // Bound the counted wait of each ring by a rank, the counted cycles the assembler
  // may still spend before it issues the ring's head. A burst collects for at most
  // 3 cycles per read it may still issue, plus the read pipeline, because a read can
  // wait two cycles for the next descriptor to arrive.
  localparam int unsigned WAIT_LIMIT = `JOBQ_PROGRESS_BOUND - 1;
  localparam int unsigned COLLECT_MAX = 3 * REC_BURST_MAX + 1;
  localparam int unsigned OWN_TURN = 1 + COLLECT_MAX;
  localparam int unsigned OTHER_TURN = COLLECT_MAX + 4;

  logic ok_progress;
  logic [7:0] rank[ACTIVE_RINGS];

  always_comb begin
    logic [7:0] collect_left;
    logic [7:0] fifo_full;
    collect_left = '0;
    if (ring_error[asm_ring]) begin
      collect_left = 8'd1;
    end else if (u_jobq.u_rec.stop_q) begin
      collect_left = u_jobq.u_rec.p2_valid_q ? 8'd2 : 8'd1;
    end else begin
      collect_left = 8'd3 * 8'(u_jobq.u_rec.cur_limit_q - u_jobq.u_rec.issued_q)
                     + (u_jobq.u_rec.p1_valid_q ? 8'd2 : (u_jobq.u_rec.p2_valid_q ? 8'd1 : 8'd0))
                     + 8'd1;
    end
    fifo_full = 8'(fifo_count == 3'(FIFO_DEPTH));

    ok_progress = 1'b1;
    for (int r = 0; r < ACTIVE_RINGS; r++) begin
      um_ring_t            other;
      logic                first;
      logic                passed;
      logic [RING_IDX_W:0] size;
      logic [RING_IDX_W:0] used_slots;
      logic [RING_IDX_W:0] slot;
      logic [RING_IDX_W:0] space;
      logic [7:0]          stale;
      logic [7:0]          stale_next;
      logic [7:0]          wait_count;
      logic                finished;
      um_ring_idx_t        flight;
      um_ring_idx_t        published;
      um_ring_idx_t        lag;

      other = um_ring_t'(1 - r);
      first = (r == 0) ? (u_jobq.u_rec.rr_q != 2'd1) : (u_jobq.u_rec.rr_q == 2'd1);
      passed = first || ring_error[other];

      // Distances between the completion ring indices, each modulo 2^16
      flight = issue_ptr[r] - cq_prod[r];
      published = cq_prod[r] - cq_cons_q[r];
      lag = cq_cons_q[r] - u_jobq.cfg_q[r].cq_cons;

      // Cycles until the burst limit sees the room that software has freed
      size = u_jobq.cq_size_q[r];
      used_slots = (RING_IDX_W + 1)'(RING_IDX_W'(issue_ptr[r] - u_jobq.cfg_q[r].cq_cons));
      slot = (RING_IDX_W + 1)'(issue_ptr[r]) & u_jobq.cq_mask_q[r];
      space = (used_slots > size) ? '0 : size - used_slots;
      if (u_jobq.u_rec.limit[r] != '0) begin
        stale = 8'd0;
      end else if ((space != '0) && (size != slot)) begin
        stale = 8'd1;
      end else begin
        stale = 8'd2;
      end
      stale_next = (stale == 8'd0) ? 8'd0 : stale - 8'd1;

      unique case (asm_state)
        A_IDLE: begin
          rank[r] = (passed && (stale == 8'd0)) ? 8'(OWN_TURN) + fifo_full
                    : 8'(OTHER_TURN + OWN_TURN) + fifo_full + stale;
        end
        A_SETTLE: begin
          rank[r] = 8'd1 + ((passed && (stale_next == 8'd0)) ? 8'(OWN_TURN) + fifo_full
                            : 8'(OTHER_TURN + OWN_TURN) + fifo_full + stale_next);
        end
        A_COLLECT: begin
          if (asm_ring != um_ring_t'(r)) begin
            rank[r] = collect_left + 8'd2 + 8'(OWN_TURN + 1);
          end else if (u_jobq.u_rec.stop_q && (asm_taken == '0)) begin
            rank[r] = collect_left + 8'd1
                      + (ring_error[other] ? 8'(OWN_TURN) : 8'(OTHER_TURN + OWN_TURN)) + fifo_full;
          end else begin
            rank[r] = collect_left;
          end
        end
        default: begin
          rank[r] = (asm_ring != um_ring_t'(r)) ? 8'd2 + 8'(OWN_TURN + 1) : 8'd0;
        end
      endcase

      finished = u_jobq.u_jobq_props.head_finished[r];
      wait_count = u_jobq.u_jobq_props.wait_q[r];

      if (rst_ni) begin
        `JOBQ_INV(ok_progress, (!finished || (16'(wait_count) + 16'(rank[r]) <= 16'(WAIT_LIMIT))));
        // The registered space lags the configuration copy of CQ_CONS, which only grows,
        // except in the cycle after a burst of the ring moved its issue pointer
        if (configured_q && !ring_error[r] && !start_q[r]
            && !((asm_state == A_SETTLE) && (asm_ring == um_ring_t'(r)))) begin
          `JOBQ_INV(ok_progress, ((RING_IDX_W + 1)'(u_jobq.u_rec.space_q[r])
                  <= ((space > (RING_IDX_W + 1)'(REC_BURST_MAX)) ? (RING_IDX_W + 1)'(REC_BURST_MAX) : space)));
        end
        if (!configured_q) begin
          `JOBQ_INV(ok_progress, ((issue_ptr[r] == '0) && (sq_prod_q[r] == '0) && (wait_count == '0)
                  && (u_jobq.cfg_q[r].cq_cons == '0)));
        end
        // Order the issue pointer, CQ_PROD, CQ_CONS and its registered copy. The sum is
        // wide enough that no distance can wrap it.
        if (configured_q && !start_q[r] && !ring_error[r]) begin
          `JOBQ_INV(ok_progress, ((RING_IDX_W + 2)'(flight) + (RING_IDX_W + 2)'(published)
                  + (RING_IDX_W + 2)'(lag) <= (RING_IDX_W + 2)'(size)));
        end
        if ((asm_state == A_COLLECT) && (asm_ring == um_ring_t'(r)) && u_jobq.u_rec.stop_q
            && (asm_taken == '0)) begin
          `JOBQ_INV(ok_progress, (wait_count == '0));
        end
        if ((asm_state == A_SETTLE) && (asm_ring == um_ring_t'(r))) begin
          `JOBQ_INV(ok_progress, (wait_count <= 8'd1));
        end
      end
    end

    if (rst_ni) begin
      for (int r = ACTIVE_RINGS; r < NUM_RINGS; r++) begin
        `JOBQ_INV(ok_progress, (u_jobq.u_jobq_props.wait_q[r] == '0));
      end
      `JOBQ_INV(ok_progress, ((32'(asm_ring) < ACTIVE_RINGS) && (32'(u_jobq.u_rec.rr_q) <= ACTIVE_RINGS)));
      // The round robin moves past the ring of a burst that ended without error
      if ((asm_state == A_REQ) || ((asm_state == A_SETTLE) && !ring_error[asm_ring])) begin
        `JOBQ_INV(ok_progress, (u_jobq.u_rec.rr_q == asm_ring + 1'b1));
      end

      // A burst is only started with a nonzero limit
      if ((asm_state == A_COLLECT) || (asm_state == A_REQ)) begin
        `JOBQ_INV(ok_progress, (u_jobq.u_rec.cur_limit_q != '0));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      holds_progress : assert (ok_progress);
    end
  end
`endif

endmodule
