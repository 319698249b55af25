// Job queue

module um_jobq
  import um_pkg::*;
#(
    parameter int unsigned TABLE_ENTRIES = JOB_ENTRIES,
    parameter int unsigned DISPATCH_DEPTH = 32,
    parameter int unsigned DESC_OUTSTANDING = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Rings
    input  um_ring_cfg_t    [NUM_RINGS-1:0] ring_cfg_i,
    input  logic            [NUM_RINGS-1:0] ring_start_i,
    input  logic            [NUM_RINGS-1:0] ring_abort_i,
    output um_ring_status_t [NUM_RINGS-1:0] ring_status_o,
    output logic            [NUM_RINGS-1:0] ring_aborting_o,
    output logic                            cpl_event_valid_o,
    output um_cpl_event_t                   cpl_event_o,
    output logic            [NUM_RINGS-1:0] rec_error_o,

    // Descriptor fetch
    output logic          desc_req_valid_o,
    input  logic          desc_req_ready_i,
    output um_desc_req_t  desc_req_o,
    input  logic          desc_beat_valid_i,
    input  um_desc_beat_t desc_beat_i,

    // Dispatch
    output logic    job_valid_o,
    input  logic    job_ready_i,
    output um_job_t job_o,

    // Outcomes
    input logic        ld_fin_valid_i,
    input um_job_fin_t ld_fin_i,
    input logic        seq_fin_valid_i,
    input um_job_fin_t seq_fin_i,
    input logic        st_fin_valid_i,
    input um_job_fin_t st_fin_i,

    // Completion records
    output logic         rec_req_valid_o,
    input  logic         rec_req_ready_i,
    output um_rec_req_t  rec_req_o,
    input  logic         rec_done_valid_i,
    input  um_rec_done_t rec_done_i
);

  `include "um_assert.svh"

  localparam int unsigned HELD_W = JOB_ID_W + 1;
  localparam int unsigned DQ_W = $clog2(DISPATCH_DEPTH + 1);
  localparam int unsigned OUT_W = $clog2(DESC_OUTSTANDING + 1);
  localparam int unsigned QUOTA_W = $bits(ring_cfg_i[0].quota);

  // Ring state
  um_ring_idx_t [    NUM_RINGS-1:0] sq_cons_q;
  logic         [    NUM_RINGS-1:0] parity_q;
  logic         [    NUM_RINGS-1:0] burst_error_q;
  logic         [    NUM_RINGS-1:0] aborting_q;
  logic         [    NUM_RINGS-1:0] busy;
  logic         [    NUM_RINGS-1:0] ring_gate;
  logic         [    NUM_RINGS-1:0] ring_error;
  logic         [    NUM_RINGS-1:0] rec_busy;
  um_ring_idx_t [    NUM_RINGS-1:0] cq_prod;
  um_ring_idx_t [    NUM_RINGS-1:0] error_index;
  um_ring_idx_t [    NUM_RINGS-1:0] issue_ptr;
  um_ring_idx_t [    NUM_RINGS-1:0] in_flight;
  logic         [       HELD_W-1:0] held            [NUM_RINGS];
  logic         [       HELD_W-1:0] reserved        [NUM_RINGS];
  logic         [        OUT_W-1:0] outstanding     [NUM_RINGS];
  logic         [         DQ_W-1:0] dq_count        [NUM_RINGS];

  // Job table access
  um_job_id_t                       alloc_job;
  logic                             alloc_free;
  logic         [  JOB_ENTRIES-1:0] used;
  logic         [  JOB_ENTRIES-1:0] done;
  logic         [  JOB_ENTRIES-1:0] in_burst;
  logic         [TABLE_ENTRIES-1:0] table_used;
  logic         [TABLE_ENTRIES-1:0] table_done;
  logic         [TABLE_ENTRIES-1:0] table_in_burst;
  um_job_id_t                       read_job;
  um_status_e                       read_status;
  um_flags_t                        read_flags;
  um_perm_t                         read_perm;
  um_iter_t                         read_iterations;
  logic                             in_record_set;
  um_job_id_t                       in_record_job;
  logic         [  JOB_ENTRIES-1:0] in_record_clear;
  logic         [  JOB_ENTRIES-1:0] retire_set;

  // Check results
  logic                             result_valid;
  um_ring_t                         result_ring;
  um_job_id_t                       result_job;
  logic                             result_parity;
  logic                             result_error;
  logic                             result_last;
  um_status_e                       result_status;
  um_job_t                          result_job_data;
  logic                             burst_failed;
  logic                             commit_valid;

  // Register the ring configuration and decode the ring sizes, so that no port
  // reaches the fetch and record adders
  um_ring_cfg_t [    NUM_RINGS-1:0] cfg_q;
  um_ring_cfg_t [    NUM_RINGS-1:0] fetch_cfg;
  logic         [     RING_IDX_W:0] sq_size_q       [NUM_RINGS];
  logic         [     RING_IDX_W:0] sq_mask_q       [NUM_RINGS];
  logic         [     RING_IDX_W:0] cq_size_q       [NUM_RINGS];
  logic         [     RING_IDX_W:0] cq_mask_q       [NUM_RINGS];
  logic         [      QUOTA_W-1:0] quota_q         [NUM_RINGS];
  logic         [    NUM_RINGS-1:0] gate_q;
  logic                             quota_change;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q  <= '0;
      gate_q <= '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        sq_size_q[r] <= '0;
        sq_mask_q[r] <= '0;
        cq_size_q[r] <= '0;
        cq_mask_q[r] <= '0;
        quota_q[r]   <= '0;
      end
    end else begin
      cfg_q <= ring_cfg_i;
      for (int r = 0; r < NUM_RINGS; r++) begin
        sq_size_q[r] <= (RING_IDX_W + 1)'(1) << ring_cfg_i[r].sq_log2_size;
        sq_mask_q[r] <= ((RING_IDX_W + 1)'(1) << ring_cfg_i[r].sq_log2_size) - 1'b1;
        cq_size_q[r] <= (RING_IDX_W + 1)'(1) << ring_cfg_i[r].cq_log2_size;
        cq_mask_q[r] <= ((RING_IDX_W + 1)'(1) << ring_cfg_i[r].cq_log2_size) - 1'b1;
        quota_q[r]   <= cfg_q[r].quota;
        gate_q[r]    <= ring_cfg_i[r].enable && !ring_abort_i[r] && !ring_start_i[r];
      end
    end
  end

  // Stop grants for a cycle when a new quota reaches the first register. The
  // sizing stages use the second register, which takes the value a cycle later.
  always_comb begin
    quota_change = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      quota_change = quota_change || (cfg_q[r].quota != quota_q[r]);
      fetch_cfg[r] = cfg_q[r];
      fetch_cfg[r].quota = quota_q[r];
    end
  end

  // Fetch only from enabled, idle-state rings. An abort or disable stops grants a
  // cycle after the port, which the abort rules allow for.
  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_gate[r] = gate_q[r] && !aborting_q[r] && !ring_error[r];
    end
  end

  um_jobq_fetch #(
      .TABLE_ENTRIES   (TABLE_ENTRIES),
      .DISPATCH_DEPTH  (DISPATCH_DEPTH),
      .DESC_OUTSTANDING(DESC_OUTSTANDING)
  ) u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ring_cfg_i      (fetch_cfg),
      .ring_start_i    (ring_start_i),
      .sq_size_i       (sq_size_q),
      .sq_mask_i       (sq_mask_q),
      .cq_size_i       (cq_size_q),
      .cq_prod_i       (cq_prod),
      .quota_change_i  (quota_change),
      .ring_gate_i     (ring_gate),
      .held_i          (held),
      .dq_count_i      (dq_count),
      .beat_valid_i    (desc_beat_valid_i),
      .beat_ring_i     (desc_beat_i.ring),
      .beat_last_i     (desc_beat_i.last),
      .result_valid_i  (result_valid),
      .result_ring_i   (result_ring),
      .desc_req_valid_o(desc_req_valid_o),
      .desc_req_ready_i(desc_req_ready_i),
      .desc_req_o      (desc_req_o),
      .reserved_o      (reserved),
      .outstanding_o   (outstanding)
  );

  // Consume descriptors in ring order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_cons_q <= '0;
      parity_q  <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_start_i[r]) begin
          sq_cons_q[r] <= '0;
        end else if (desc_beat_valid_i && (desc_beat_i.ring == um_ring_t'(r))) begin
          sq_cons_q[r] <= sq_cons_q[r] + 1'b1;
          if (desc_beat_i.last) begin
            parity_q[r] <= !parity_q[r];
          end
        end
      end
    end
  end

  um_jobq_check u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_cfg_i       (cfg_q),
      .beat_valid_i     (desc_beat_valid_i),
      .beat_i           (desc_beat_i),
      .beat_job_i       (alloc_job),
      .beat_parity_i    (parity_q[desc_beat_i.ring]),
      .result_valid_o   (result_valid),
      .result_ring_o    (result_ring),
      .result_job_o     (result_job),
      .result_parity_o  (result_parity),
      .result_error_o   (result_error),
      .result_last_o    (result_last),
      .result_status_o  (result_status),
      .result_job_data_o(result_job_data)
  );

  // Close a burst on its last beat, failing all of it on any read error
  assign burst_failed = burst_error_q[result_ring] || result_error;
  assign commit_valid = result_valid && result_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_error_q <= '0;
    end else if (result_valid) begin
      burst_error_q[result_ring] <= burst_failed && !result_last;
    end
  end

  // Queue checked jobs per ring. The slot after the tail is written for every result
  // of the ring, and only a valid job moves the tail, so that the late status
  // steers no write enable of the queue.
  logic    [NUM_RINGS-1:0] dq_write;
  logic    [NUM_RINGS-1:0] dq_push;
  logic    [NUM_RINGS-1:0] dq_commit;
  logic    [NUM_RINGS-1:0] dq_rollback;
  logic    [NUM_RINGS-1:0] dq_head_valid;
  um_job_t [NUM_RINGS-1:0] dq_head;
  logic    [NUM_RINGS-1:0] dq_pop;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_dispq
    logic here;

    assign here = result_valid && (result_ring == um_ring_t'(r));
    assign dq_write[r] = here;
    assign dq_push[r] = here && (result_status == ST_OK);
    assign dq_commit[r] = here && result_last && !burst_failed;
    assign dq_rollback[r] = here && result_last && burst_failed;

    um_jobq_dispq #(
        .DEPTH(DISPATCH_DEPTH)
    ) u_dispq (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .write_i     (dq_write[r]),
        .push_i      (dq_push[r]),
        .push_job_i  (result_job_data),
        .commit_i    (dq_commit[r]),
        .rollback_i  (dq_rollback[r]),
        .head_valid_o(dq_head_valid[r]),
        .head_o      (dq_head[r]),
        .pop_i       (dq_pop[r]),
        .count_o     (dq_count[r])
    );
  end

  // Hand jobs to the load unit, round robin over rings
  logic                     job_valid_q;
  um_job_t                  job_q;
  um_ring_t                 dispatch_rr_q;
  logic     [NUM_RINGS-1:0] dispatch_ready;
  logic                     dispatch_any;
  um_ring_t                 dispatch_pick;
  logic                     dispatch_load;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      dispatch_ready[r] = dq_head_valid[r] && !aborting_q[r];
    end
    dispatch_any  = |dispatch_ready;
    dispatch_pick = dispatch_rr_q;
    for (int k = NUM_RINGS - 1; k >= 0; k--) begin
      if (dispatch_ready[2'(dispatch_rr_q+2'(k))]) begin
        dispatch_pick = 2'(dispatch_rr_q + 2'(k));
      end
    end
  end

  // Hold the pick of a ring whose abort arrives in this cycle. The port term comes
  // last, because the round robin and the queue read behind it fill the cycle.
  assign dispatch_load = dispatch_any && (!job_valid_q || job_ready_i)
                         && !ring_abort_i[dispatch_pick];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_q <= '0;
      dispatch_rr_q <= '0;
    end else begin
      if (dispatch_load) begin
        job_valid_q <= 1'b1;
        job_q <= dq_head[dispatch_pick];
        job_q.ring <= dispatch_pick;
        dispatch_rr_q <= dispatch_pick + 1'b1;
      end else if (job_ready_i) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_o = job_q;

  // Drain queued jobs of aborting rings as aborted, lowest ring first
  logic     [NUM_RINGS-1:0] drain_ready;
  logic                     drain_valid;
  um_ring_t                 drain_ring;

  always_comb begin
    drain_ready = dq_head_valid & aborting_q;
    drain_valid = |drain_ready;
    drain_ring  = '0;
    for (int r = NUM_RINGS - 1; r >= 0; r--) begin
      if (drain_ready[r]) begin
        drain_ring = um_ring_t'(r);
      end
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      dq_pop[r] = (dispatch_load && (dispatch_pick == um_ring_t'(r)))
                  || (drain_valid && (drain_ring == um_ring_t'(r)));
    end
  end

  um_jobq_table #(
      .ENTRIES(TABLE_ENTRIES)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (desc_beat_valid_i),
      .alloc_ring_i     (desc_beat_i.ring),
      .alloc_parity_i   (parity_q[desc_beat_i.ring]),
      .alloc_job_o      (alloc_job),
      .alloc_free_o     (alloc_free),
      .result_valid_i   (result_valid),
      .result_job_i     (result_job),
      .result_status_i  (result_status),
      .commit_valid_i   (commit_valid),
      .commit_ring_i    (result_ring),
      .commit_parity_i  (result_parity),
      .commit_error_i   (burst_failed),
      .ld_fin_valid_i   (ld_fin_valid_i),
      .ld_fin_i         (ld_fin_i),
      .seq_fin_valid_i  (seq_fin_valid_i),
      .seq_fin_i        (seq_fin_i),
      .st_fin_valid_i   (st_fin_valid_i),
      .st_fin_i         (st_fin_i),
      .drain_valid_i    (drain_valid),
      .drain_job_i      (dq_head[drain_ring].job),
      .ring_error_i     (ring_error),
      .read_job_i       (read_job),
      .read_status_o    (read_status),
      .read_flags_o     (read_flags),
      .read_perm_o      (read_perm),
      .read_iterations_o(read_iterations),
      .in_record_set_i  (in_record_set),
      .in_record_job_i  (in_record_job),
      .in_record_clear_i(in_record_clear[TABLE_ENTRIES-1:0]),
      .retire_set_i     (retire_set[TABLE_ENTRIES-1:0]),
      .used_o           (table_used),
      .done_o           (table_done),
      .in_burst_o       (table_in_burst),
      .held_o           (held),
      .cpl_event_valid_o(cpl_event_valid_o),
      .cpl_event_o      (cpl_event_o)
  );

  // Widen the entry flags to job IDs
  assign used = JOB_ENTRIES'(table_used);
  assign done = JOB_ENTRIES'(table_done);
  assign in_burst = JOB_ENTRIES'(table_in_burst);

  um_jobq_rec u_rec (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_cfg_i       (cfg_q),
      .ring_start_i     (ring_start_i),
      .cq_size_i        (cq_size_q),
      .cq_mask_i        (cq_mask_q),
      .sq_cons_i        (sq_cons_q),
      .alloc_valid_i    (desc_beat_valid_i),
      .alloc_ring_i     (desc_beat_i.ring),
      .alloc_job_i      (alloc_job),
      .alloc_tag_i      (desc_beat_i.error ? 32'd0 : desc_beat_i.data[159:128]),
      .used_i           (used),
      .done_i           (done),
      .read_job_o       (read_job),
      .read_status_i    (read_status),
      .read_flags_i     (read_flags),
      .read_perm_i      (read_perm),
      .read_iterations_i(read_iterations),
      .in_record_set_o  (in_record_set),
      .in_record_job_o  (in_record_job),
      .in_record_clear_o(in_record_clear),
      .retire_set_o     (retire_set),
      .rec_req_valid_o  (rec_req_valid_o),
      .rec_req_ready_i  (rec_req_ready_i),
      .rec_req_o        (rec_req_o),
      .rec_done_valid_i (rec_done_valid_i),
      .rec_done_i       (rec_done_i),
      .ring_error_o     (ring_error),
      .cq_prod_o        (cq_prod),
      .error_index_o    (error_index),
      .issue_ptr_o      (issue_ptr),
      .in_flight_o      (in_flight),
      .rec_busy_o       (rec_busy),
      .rec_error_o      (rec_error_o)
  );

  // Abort until the ring holds nothing
  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      busy[r] = (held[r] != '0) || (reserved[r] != '0) || (outstanding[r] != '0) || rec_busy[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_abort_i[r]) begin
          aborting_q[r] <= 1'b1;
        end else if (!busy[r]) begin
          aborting_q[r] <= 1'b0;
        end
      end
    end
  end

  assign ring_aborting_o = aborting_q;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_status_o[r].sq_cons = sq_cons_q[r];
      ring_status_o[r].cq_prod = cq_prod[r];
      ring_status_o[r].busy = busy[r];
      ring_status_o[r].aborting = aborting_q[r];
      ring_status_o[r].error = ring_error[r];
      ring_status_o[r].error_index = error_index[r];
    end
  end

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(2)

  // Check handshakes
  `UM_ASSERT(job_stable,
             job_valid_o && !job_ready_i |=> !since_reset_q[1] || job_valid_o && $stable(job_o))
  `UM_ASSERT(job_entry_live, job_valid_o |-> used[job_o.job] && !done[job_o.job])
  `UM_ASSERT(beat_has_entry, desc_beat_valid_i |-> alloc_free)
  `UM_ASSERT(start_only_idle, (ring_start_i & busy) == '0)

`ifndef SYNTHESIS
  // Count entries held and reserved per ring, and last cycle's count
  logic [HELD_W-1:0] occupied  [NUM_RINGS];
  logic [HELD_W-1:0] occupied_q[NUM_RINGS];

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      occupied[r] = held[r] + reserved[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        occupied_q[r] <= '0;
      end
    end else begin
      occupied_q <= occupied;
    end
  end

`ifndef SYNTHESIS
  // Flag a CQ_CONS or CQ_SIZE change other than software consuming published
  // records, until the ring starts again. Only such a change can leave a ring
  // with more fetched jobs than completion slots.
  logic         [NUM_RINGS-1:0] cq_moved_back_q;
  um_ring_idx_t [NUM_RINGS-1:0] cq_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_moved_back_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        um_ring_idx_t consumed;
        um_ring_idx_t published;
        consumed  = ring_cfg_i[r].cq_cons - cfg_q[r].cq_cons;
        published = cq_prod[r] - cfg_q[r].cq_cons;
        if (ring_start_i[r]) begin
          cq_moved_back_q[r] <= 1'b0;
        end else if ((consumed > published)
                     || (ring_cfg_i[r].cq_log2_size != cfg_q[r].cq_log2_size)) begin
          cq_moved_back_q[r] <= 1'b1;
        end
      end
    end
  end

  // Check that every fetched job of a ring has a completion slot
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_cq_room_assert
    assign cq_ahead[r] = sq_cons_q[r] + RING_IDX_W'(reserved[r]) - cfg_q[r].cq_cons;

    `UM_ASSERT(jobs_within_cq_room,
               !cq_moved_back_q[r] |-> ((RING_IDX_W + 1)'(cq_ahead[r]) <= cq_size_q[r]))
  end
`endif

  // Check order queues, publication and quotas. The quota of a cycle is the second
  // QUOTA register, and a ring above a lowered quota may only shrink.
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_quota_assert
    `UM_ASSERT(held_within_quota,
               (quota_q[r] != '0) |-> (occupied[r] <= HELD_W'(quota_q[r]))
               || (occupied[r] <= occupied_q[r]))
  end
`endif

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring_assert
    `UM_ASSERT(order_queue_bound,
               RING_IDX_W'(sq_cons_q[r] - issue_ptr[r]) <= RING_IDX_W'(TABLE_ENTRIES))
    `UM_ASSERT(records_in_order,
               !ring_error[r] |-> (RING_IDX_W'(cq_prod[r] + in_flight[r]) == issue_ptr[r]))
    // Burst reports are registered once before they move CQ_PROD
    `UM_ASSERT(cq_prod_moves_on_done,
               !(rec_done_valid_i && (rec_done_i.ring == um_ring_t'(r))) |=> ##1 !since_reset_q[2] || $stable(
                   cq_prod[r]
               ) || $past(
                   ring_start_i[r]
               ))
  end

  // Check reorder invariants as immediate assertions, the form the formal flow reads
`ifndef SYNTHESIS
  logic checks_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (checks_on_q) begin
      logic [HELD_W+2:0] held_sum;
      logic [HELD_W+2:0] used_count;
      held_sum   = '0;
      used_count = '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        held_sum = held_sum + (HELD_W + 3)'(held[r]) + (HELD_W + 3)'(reserved[r]);
        assert (RING_IDX_W'(sq_cons_q[r] - issue_ptr[r]) <= RING_IDX_W'(TABLE_ENTRIES))
        else $error("%m: order queue of ring %0d overflows", r);
        assert (ring_error[r] || (RING_IDX_W'(cq_prod[r] + in_flight[r]) == issue_ptr[r]))
        else $error("%m: ring %0d publishes out of order", r);
        assert (ring_error[r] || (in_flight[r] <= RING_IDX_W'(4 * REC_BURST_MAX)))
        else $error("%m: ring %0d has too many records in flight", r);
        assert (held[r] >= HELD_W'(RING_IDX_W'(sq_cons_q[r] - issue_ptr[r])) || ring_error[r])
        else $error("%m: ring %0d queues a job without an entry", r);
        assert ((quota_q[r] == '0) || (occupied[r] <= HELD_W'(quota_q[r]))
                || (occupied[r] <= occupied_q[r]))
        else $error("%m: ring %0d holds more than its quota", r);
      end
      for (int e = 0; e < TABLE_ENTRIES; e++) begin
        used_count = used_count + (HELD_W + 3)'(used[e]);
        assert (used[e] || (!done[e] && !in_burst[e]))
        else $error("%m: free entry %0d carries state", e);
      end
      assert (held_sum <= (HELD_W + 3)'(TABLE_ENTRIES))
      else $error("%m: entries over-committed");
      assert (used_count == (HELD_W + 3)'(held[0]) + (HELD_W + 3)'(held[1])
              + (HELD_W + 3)'(held[2]) + (HELD_W + 3)'(held[3]))
      else $error("%m: held counts disagree with the table");
    end
  end
`endif

endmodule
