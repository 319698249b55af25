// Job queue ordering properties

module um_jobq_props
  import um_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job queue ports
    input um_ring_cfg_t    [NUM_RINGS-1:0] ring_cfg_i,
    input logic            [NUM_RINGS-1:0] ring_start_i,
    input logic            [NUM_RINGS-1:0] ring_abort_i,
    input um_ring_status_t [NUM_RINGS-1:0] ring_status_o,
    input logic            [NUM_RINGS-1:0] ring_aborting_o,
    input logic                            desc_req_valid_o,
    input logic                            desc_req_ready_i,
    input um_desc_req_t                    desc_req_o,
    input logic                            desc_beat_valid_i,
    input um_desc_beat_t                   desc_beat_i,
    input logic                            job_valid_o,
    input logic                            job_ready_i,
    input um_job_t                         job_o,
    input logic                            ld_fin_valid_i,
    input um_job_fin_t                     ld_fin_i,
    input logic                            seq_fin_valid_i,
    input um_job_fin_t                     seq_fin_i,
    input logic                            st_fin_valid_i,
    input um_job_fin_t                     st_fin_i,
    input logic                            rec_req_valid_o,
    input logic                            rec_req_ready_i,
    input um_rec_req_t                     rec_req_o,
    input logic                            rec_done_valid_i,
    input um_rec_done_t                    rec_done_i,

    // Job table state and record assembly
    input um_job_id_t                   alloc_job,
    input logic       [JOB_ENTRIES-1:0] used,
    input logic       [JOB_ENTRIES-1:0] done,
    input logic       [JOB_ENTRIES-1:0] in_burst,
    input logic                         in_record_set,
    input um_job_id_t                   in_record_job,
    input um_status_e                   read_status,
    input logic       [  NUM_RINGS-1:0] ring_error
);

  localparam int unsigned BURSTS_MAX = 4;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned FLIGHT_W = $clog2(BURSTS_MAX + 1);
  localparam int unsigned POS_W = JOB_ID_W;
  localparam int unsigned WAIT_W = 8;

  // Counted cycles within which the oldest finished record of a ring is issued. The
  // proof sets its own bound. The default allows one burst of every other ring.
`ifdef JOBQ_PROGRESS_BOUND
  localparam int unsigned PROGRESS_BOUND = `JOBQ_PROGRESS_BOUND;
`else
  localparam int unsigned PROGRESS_BOUND = NUM_RINGS * (REC_BURST_MAX + 8);
`endif

  typedef logic [COUNT_W-1:0] count_t;

  // Handshakes seen at the ports
  logic rec_take;
  logic job_take;

  assign rec_take = rec_req_valid_o && rec_req_ready_i;
  assign job_take = job_valid_o && job_ready_i;

  // Count consumed, issued and acknowledged records per ring
  um_ring_idx_t [  NUM_RINGS-1:0] consumed_q;
  um_ring_idx_t [  NUM_RINGS-1:0] issued_q;
  um_ring_idx_t [  NUM_RINGS-1:0] acked_q;
  logic         [            4:0] beats_due_q  [  NUM_RINGS];
  logic         [   FLIGHT_W-1:0] bursts_q     [  NUM_RINGS];

  // Record bursts in flight over all rings, in the order the store unit answers them
  logic         [   FLIGHT_W-1:0] flight_q;
  um_ring_t                       flight_ring_q [BURSTS_MAX];
  count_t                         flight_count_q[BURSTS_MAX];
  logic         [  NUM_RINGS-1:0] ack_q;
  logic                           ack_error_q;
  count_t                         ack_count_q;
  logic         [     JOB_ID_W:0] jobs_out_q   [  NUM_RINGS];

  // Entries handed to the load unit and not yet finished
  logic         [JOB_ENTRIES-1:0] job_out_q;
  um_ring_t                       job_ring_q   [JOB_ENTRIES];
  logic         [JOB_ENTRIES-1:0] fin_seen_q;
  um_status_e                     fin_status_q [JOB_ENTRIES];

  logic         [JOB_ENTRIES-1:0] fin_hit;
  logic         [  NUM_RINGS-1:0] fin_ring_hit [          3];

  always_comb begin
    fin_hit = '0;
    for (int p = 0; p < 3; p++) begin
      fin_ring_hit[p] = '0;
    end
    if (ld_fin_valid_i) begin
      fin_hit[ld_fin_i.job] = 1'b1;
      fin_ring_hit[0][job_ring_q[ld_fin_i.job]] = 1'b1;
    end
    if (seq_fin_valid_i) begin
      fin_hit[seq_fin_i.job] = 1'b1;
      fin_ring_hit[1][job_ring_q[seq_fin_i.job]] = 1'b1;
    end
    if (st_fin_valid_i) begin
      fin_hit[st_fin_i.job] = 1'b1;
      fin_ring_hit[2][job_ring_q[st_fin_i.job]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consumed_q <= '0;
      issued_q <= '0;
      acked_q <= '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        beats_due_q[r] <= '0;
        bursts_q[r] <= '0;
        jobs_out_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic beat;
        logic request;
        logic issue;
        logic ack;
        beat = desc_beat_valid_i && (desc_beat_i.ring == um_ring_t'(r));
        request = desc_req_valid_o && desc_req_ready_i && (desc_req_o.ring == um_ring_t'(r));
        issue = rec_take && (rec_req_o.ring == um_ring_t'(r));
        ack = rec_done_valid_i && (rec_done_i.ring == um_ring_t'(r));

        beats_due_q[r] <= beats_due_q[r] + (request ? 5'(desc_req_o.beats) : 5'd0) - 5'(beat);
        jobs_out_q[r] <= jobs_out_q[r] + (JOB_ID_W + 1)'(job_take && (job_o.ring == um_ring_t'(r)))
                         - (JOB_ID_W + 1)'(fin_ring_hit[0][r]) - (JOB_ID_W + 1)'(fin_ring_hit[1][r])
                         - (JOB_ID_W + 1)'(fin_ring_hit[2][r]);

        bursts_q[r] <= bursts_q[r] + FLIGHT_W'(issue) - FLIGHT_W'(ack);

        if (ring_start_i[r]) begin
          consumed_q[r] <= '0;
          issued_q[r] <= '0;
          acked_q[r] <= '0;
        end else begin
          consumed_q[r] <= consumed_q[r] + RING_IDX_W'(beat);
          issued_q[r]   <= issued_q[r] + (issue ? RING_IDX_W'(rec_req_o.count) : '0);
          // The job queue registers each report once before CQ_PROD moves
          if (ack_q[r] && !ack_error_q && !ring_error[r]) begin
            acked_q[r] <= acked_q[r] + RING_IDX_W'(ack_count_q);
          end
        end
      end
    end
  end

  // Delay each report by the register at the job queue's input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= '0;
      ack_error_q <= 1'b0;
      ack_count_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        ack_q[r] <= rec_done_valid_i && (rec_done_i.ring == um_ring_t'(r)) && !ring_start_i[r];
      end
      ack_error_q <= rec_done_i.error;
      ack_count_q <= flight_count_q[0];
    end
  end

  // Keep the record bursts in flight as a shift register, oldest first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      for (int b = 0; b < BURSTS_MAX; b++) begin
        flight_ring_q[b]  <= '0;
        flight_count_q[b] <= '0;
      end
    end else begin
      logic [FLIGHT_W-1:0] kept;
      kept = flight_q - FLIGHT_W'(rec_done_valid_i);
      if (rec_done_valid_i) begin
        for (int b = 0; b < BURSTS_MAX - 1; b++) begin
          flight_ring_q[b]  <= flight_ring_q[b+1];
          flight_count_q[b] <= flight_count_q[b+1];
        end
      end
      if (rec_take && (kept < FLIGHT_W'(BURSTS_MAX))) begin
        flight_ring_q[kept[1:0]]  <= rec_req_o.ring;
        flight_count_q[kept[1:0]] <= rec_req_o.count;
      end
      flight_q <= kept + FLIGHT_W'(rec_take);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_out_q  <= '0;
      fin_seen_q <= '0;
    end else begin
      job_out_q <= (job_out_q & ~fin_hit) | (job_take ? (JOB_ENTRIES'(1) << job_o.job) : '0);
      fin_seen_q <= (fin_seen_q & used & ~(job_take ? (JOB_ENTRIES'(1) << job_o.job) : '0))
                    | fin_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      job_ring_q[job_o.job] <= job_o.ring;
    end
    if (ld_fin_valid_i) begin
      fin_status_q[ld_fin_i.job] <= ld_fin_i.status;
    end
    if (seq_fin_valid_i) begin
      fin_status_q[seq_fin_i.job] <= seq_fin_i.status;
    end
    if (st_fin_valid_i) begin
      fin_status_q[st_fin_i.job] <= st_fin_i.status;
    end
  end

  // Check each record burst against the consumed descriptors
  logic                 rec_in_order;
  logic                 rec_consumed;
  logic [NUM_RINGS-1:0] idle_complete;
  logic [NUM_RINGS-1:0] abort_clean;
  logic [NUM_RINGS-1:0] counts_match;
  logic [NUM_RINGS-1:0] aborting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_q <= '0;
    end else begin
      aborting_q <= ring_aborting_o;
    end
  end

  always_comb begin
    um_ring_t     ring;
    um_ring_idx_t pending;
    ring = rec_req_o.ring;
    pending = consumed_q[ring] - issued_q[ring];
    rec_in_order = (rec_req_o.count != '0) && (rec_req_o.count <= count_t'(REC_BURST_MAX));
    for (int k = 0; k < REC_BURST_MAX; k++) begin
      if ((count_t'(k) < rec_req_o.count)
          && (rec_req_o.records[k].index != issued_q[ring] + RING_IDX_W'(k))) begin
        rec_in_order = 1'b0;
      end
    end
    rec_consumed = (RING_IDX_W'(rec_req_o.count) <= pending);

    for (int r = 0; r < NUM_RINGS; r++) begin
      logic quiet;
      quiet = (beats_due_q[r] == '0) && (jobs_out_q[r] == '0) && (bursts_q[r] == '0);
      idle_complete[r] = ring_status_o[r].busy || ring_error[r]
                         || (quiet && (consumed_q[r] == issued_q[r]) && (acked_q[r] == issued_q[r]));
      abort_clean[r] = !(aborting_q[r] && !ring_aborting_o[r])
                       || (quiet && (ring_error[r]
                                     || ((consumed_q[r] == issued_q[r]) && (acked_q[r] == issued_q[r]))));
      counts_match[r] = (ring_status_o[r].sq_cons == consumed_q[r])
                        && (ring_error[r] || (ring_status_o[r].cq_prod == acked_q[r]));
    end
  end

  // Keep each descriptor's tag and job entry by ring position
  logic       [31:0] desc_tag_q[NUM_RINGS][JOB_ENTRIES];
  um_job_id_t        desc_job_q[NUM_RINGS][JOB_ENTRIES];

  always_ff @(posedge clk_i) begin
    if (desc_beat_valid_i) begin
      desc_tag_q[desc_beat_i.ring][consumed_q[desc_beat_i.ring][POS_W-1:0]] <=
          desc_beat_i.error ? 32'd0 : desc_beat_i.data[159:128];
      desc_job_q[desc_beat_i.ring][consumed_q[desc_beat_i.ring][POS_W-1:0]] <= alloc_job;
    end
  end

  // Check that each record carries the tag of the descriptor at its index
  logic rec_tagged;

  always_comb begin
    um_ring_t ring;
    ring = rec_req_o.ring;
    rec_tagged = 1'b1;
    for (int k = 0; k < REC_BURST_MAX; k++) begin
      um_ring_idx_t position;
      logic  [31:0] expected;
      position = issued_q[ring] + RING_IDX_W'(k);
      expected = (rec_req_o.records[k].status == ST_DESC_ERROR) ? 32'd0
                 : desc_tag_q[ring][position[POS_W-1:0]];
      if ((count_t'(k) < rec_req_o.count) && (rec_req_o.records[k].tag != expected)) begin
        rec_tagged = 1'b0;
      end
    end
  end

  // Count the cycles in which a ring could publish its oldest record and has not. A
  // cycle counts only while the completion ring has room, fewer than four bursts are
  // in flight and no burst waits for the store unit.
  logic [NUM_RINGS-1:0] head_finished;
  logic [NUM_RINGS-1:0] may_publish;
  logic [NUM_RINGS-1:0] has_room;
  logic [   WAIT_W-1:0] wait_q        [NUM_RINGS];

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      um_job_id_t        head;
      logic [RING_IDX_W:0] room;
      head = desc_job_q[r][issued_q[r][POS_W-1:0]];
      room = ((RING_IDX_W + 1)'(1) << ring_cfg_i[r].cq_log2_size)
             - (RING_IDX_W + 1)'(RING_IDX_W'(issued_q[r] - ring_cfg_i[r].cq_cons));
      head_finished[r] = (consumed_q[r] != issued_q[r]) && done[head] && !ring_error[r];
      has_room[r] = !room[RING_IDX_W] && (room != '0);
      may_publish[r] = head_finished[r] && has_room[r] && (flight_q < FLIGHT_W'(BURSTS_MAX))
                       && !(rec_req_valid_o && !rec_req_ready_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        wait_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (!head_finished[r] || ring_start_i[r] || (rec_take && (rec_req_o.ring == um_ring_t'(r)))) begin
          wait_q[r] <= '0;
        end else if (may_publish[r] && (wait_q[r] != '1)) begin
          wait_q[r] <= wait_q[r] + 1'b1;
        end
      end
    end
  end

  logic progress_met;
  logic progress_room;

  // Check the bound, and that no cycle counts before the completion ring has room,
  // which only grows until the head is issued. The room rule holds only while software
  // keeps CQ_CONS within the published records.
  always_comb begin
    progress_met  = 1'b1;
    progress_room = 1'b1;
    for (int r = 0; r < NUM_RINGS; r++) begin
      logic cq_valid;
      cq_valid = ((RING_IDX_W + 1)'(RING_IDX_W'(ring_status_o[r].cq_prod - ring_cfg_i[r].cq_cons))
                  <= ((RING_IDX_W + 1)'(1) << ring_cfg_i[r].cq_log2_size));
      if (wait_q[r] >= WAIT_W'(PROGRESS_BOUND)) begin
        progress_met = 1'b0;
      end
      if (cq_valid && head_finished[r] && !has_room[r] && (wait_q[r] != '0)) begin
        progress_room = 1'b0;
      end
    end
  end

  // Check fins and record assembly against the entries handed out
  logic fin_live;
  logic record_finished;
  logic record_status;
  logic record_source;
  logic unit_status;

  always_comb begin
    fin_live = 1'b1;
    if (ld_fin_valid_i && !(used[ld_fin_i.job] && !done[ld_fin_i.job] && !in_burst[ld_fin_i.job])) begin
      fin_live = 1'b0;
    end
    if (seq_fin_valid_i && !(used[seq_fin_i.job] && !done[seq_fin_i.job] && !in_burst[seq_fin_i.job])) begin
      fin_live = 1'b0;
    end
    if (st_fin_valid_i && !(used[st_fin_i.job] && !done[st_fin_i.job] && !in_burst[st_fin_i.job])) begin
      fin_live = 1'b0;
    end
    record_finished = !in_record_set || !job_out_q[in_record_job];
    record_status = !in_record_set || !fin_seen_q[in_record_job]
                    || (read_status == fin_status_q[in_record_job]);

    // Only the load, sequencer and store units give these statuses
    unit_status = (read_status == ST_OK) || (read_status == ST_NONFINITE)
                  || (read_status == ST_NOT_HERMITIAN) || (read_status == ST_READ_ERROR)
                  || (read_status == ST_WRITE_ERROR);
    record_source = !in_record_set || !unit_status || fin_seen_q[in_record_job];
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      rec_order : assert (!rec_take || rec_in_order);
      rec_flight_bound : assert (!rec_take || (flight_q < FLIGHT_W'(BURSTS_MAX)));
      rec_of_consumed : assert (!rec_take || rec_consumed);
      rec_tag_match : assert (!rec_take || rec_tagged);
      rec_progress : assert (progress_met);
      rec_progress_room : assert (progress_room);
      idle_nothing_lost : assert (&idle_complete);
      abort_done_empty : assert (&abort_clean);
      index_match : assert (&counts_match);
      fin_of_live_entry : assert (fin_live);
      dispatch_fresh : assert (!job_take || !job_out_q[job_o.job]);
      record_after_fin : assert (record_finished);
      record_keeps_fin : assert (record_status);
      record_has_source : assert (record_source);
    end
  end

  // Reach the interesting cases
  always_comb begin
    if (rst_ni) begin
      cover_fetch : cover (desc_req_valid_o && desc_req_ready_i);
      cover_dispatch : cover (job_take);
      cover_assemble : cover (in_record_set);
      cover_record : cover (rec_take);
      cover_second_ring :
      cover (rec_take && (rec_req_o.ring != um_ring_t'(0)) && (issued_q[0] != '0));
      cover_bursts_in_flight : cover (rec_take && (flight_q != '0));
      cover_abort_done : cover (aborting_q[0] && !ring_aborting_o[0] && (issued_q[0] != '0));
      cover_idle_after_fin : cover (!ring_status_o[0].busy && (acked_q[0] >= RING_IDX_W'(2)));
      cover_error_idle : cover (ring_error[0] && !ring_status_o[0].busy && (consumed_q[0] != '0));
      cover_table_full : cover (&used);
      cover_multi_record : cover (rec_take && (rec_req_o.count >= count_t'(2)));
    end
  end
`endif

`ifndef SYNTHESIS
  jobq_rec_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_take |-> rec_in_order);
  jobq_rec_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_take |-> flight_q < FLIGHT_W'(BURSTS_MAX));
  jobq_rec_of_consumed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_take |-> rec_consumed);
  jobq_rec_tag_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_take |-> rec_tagged);
  jobq_rec_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress_met);
  jobq_rec_progress_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress_room);
  jobq_idle_nothing_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &idle_complete);
  jobq_abort_done_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &abort_clean);
  jobq_index_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &counts_match);
  jobq_fin_of_live_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &fin_live);
  jobq_dispatch_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_take |-> !job_out_q[job_o.job]);
  jobq_record_after_fin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_finished);
  jobq_record_keeps_fin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_status);
  jobq_record_has_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_source);

  // Interface rules the surrounding units must keep
  jobq_fin_of_dispatched :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    (!ld_fin_valid_i || job_out_q[ld_fin_i.job]) && (!seq_fin_valid_i || job_out_q[seq_fin_i.job])
    && (!st_fin_valid_i || job_out_q[st_fin_i.job]));
  jobq_rec_done_expected :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    rec_done_valid_i |-> (flight_q != '0) && (rec_done_i.ring == flight_ring_q[0]));
  jobq_beat_expected :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    desc_beat_valid_i |-> beats_due_q[desc_beat_i.ring] != '0);
`endif

endmodule

bind um_jobq um_jobq_props u_jobq_props (.*);
