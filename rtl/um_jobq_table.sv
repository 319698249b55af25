// Job queue job table

module um_jobq_table
  import um_pkg::*;
#(
    parameter  int unsigned ENTRIES  = JOB_ENTRIES,
    localparam int unsigned HELD_W   = JOB_ID_W + 1,
    localparam int unsigned STATUS_W = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation on descriptor arrival
    input  logic       alloc_valid_i,
    input  um_ring_t   alloc_ring_i,
    input  logic       alloc_parity_i,
    output um_job_id_t alloc_job_o,
    output logic       alloc_free_o,

    // Check result and burst end
    input logic       result_valid_i,
    input um_job_id_t result_job_i,
    input um_status_e result_status_i,
    input logic       commit_valid_i,
    input um_ring_t   commit_ring_i,
    input logic       commit_parity_i,
    input logic       commit_error_i,

    // Outcomes
    input logic        ld_fin_valid_i,
    input um_job_fin_t ld_fin_i,
    input logic        seq_fin_valid_i,
    input um_job_fin_t seq_fin_i,
    input logic        st_fin_valid_i,
    input um_job_fin_t st_fin_i,
    input logic        drain_valid_i,
    input um_job_id_t  drain_job_i,

    // Record side
    input  logic       [NUM_RINGS-1:0] ring_error_i,
    input  um_job_id_t                 read_job_i,
    output um_status_e                 read_status_o,
    output um_flags_t                  read_flags_o,
    output um_perm_t                   read_perm_o,
    output um_iter_t                   read_iterations_o,
    input  logic                       in_record_set_i,
    input  um_job_id_t                 in_record_job_i,
    input  logic       [  ENTRIES-1:0] in_record_clear_i,
    input  logic       [  ENTRIES-1:0] retire_set_i,

    // Entry state
    output logic [ENTRIES-1:0] used_o,
    output logic [ENTRIES-1:0] done_o,
    output logic [ENTRIES-1:0] in_burst_o,
    output logic [ HELD_W-1:0] held_o    [NUM_RINGS],

    // Completion events
    output logic          cpl_event_valid_o,
    output um_cpl_event_t cpl_event_o
);

  `include "um_assert.svh"

  typedef logic [STATUS_W-1:0] status_t;

  localparam int unsigned GROUP = (ENTRIES < 8) ? ENTRIES : 8;
  localparam int unsigned GROUPS = ENTRIES / GROUP;

  if ((ENTRIES % GROUP) != 0 || ENTRIES > JOB_ENTRIES) begin : g_bad_entries
    $error("um_jobq_table: %0d entries is no multiple of 8 or exceeds the job IDs", ENTRIES);
  end

  // Pick the lowest set bit, first among groups of eight and then within the group
  function automatic logic [ENTRIES-1:0] first_open(logic [ENTRIES-1:0] open);
    logic [ENTRIES-1:0] pick;
    logic [ GROUPS-1:0] group_open;
    logic [ GROUPS-1:0] group_first;
    logic               seen;
    for (int g = 0; g < GROUPS; g++) begin
      group_open[g] = |open[g*GROUP+:GROUP];
    end
    seen = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      group_first[g] = group_open[g] && !seen;
      seen = seen || group_open[g];
    end
    for (int g = 0; g < GROUPS; g++) begin
      logic inner_seen;
      inner_seen = 1'b0;
      for (int k = 0; k < GROUP; k++) begin
        pick[g*GROUP+k] = group_first[g] && open[g*GROUP+k] && !inner_seen;
        inner_seen = inner_seen || open[g*GROUP+k];
      end
    end
    return pick;
  endfunction

  // Mark the entries above a one-hot pick, by groups of eight
  function automatic logic [ENTRIES-1:0] above(logic [ENTRIES-1:0] pick);
    logic [ENTRIES-1:0] rest;
    logic               seen;
    seen = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      logic inner_seen;
      inner_seen = 1'b0;
      for (int k = 0; k < GROUP; k++) begin
        rest[g*GROUP+k] = seen || inner_seen;
        inner_seen = inner_seen || pick[g*GROUP+k];
      end
      seen = seen || (|pick[g*GROUP+:GROUP]);
    end
    return rest;
  endfunction

  logic       [ENTRIES-1:0] used_q;
  logic       [ENTRIES-1:0] done_q;
  logic       [ENTRIES-1:0] in_burst_q;
  logic       [ENTRIES-1:0] in_record_q;
  logic       [ENTRIES-1:0] retire_q;
  logic       [ENTRIES-1:0] parity_q;
  um_ring_t                 ring_q         [  ENTRIES];
  status_t                  status_q       [  ENTRIES];
  um_flags_t                flags_q        [  ENTRIES];
  um_perm_t                 perm_q         [  ENTRIES];
  um_iter_t                 iter_q         [  ENTRIES];
  logic       [ HELD_W-1:0] held_q         [NUM_RINGS];
  logic       [ENTRIES-1:0] free_next;
  logic       [ENTRIES-1:0] free_kept;
  logic       [ENTRIES-1:0] free_taken;
  um_job_id_t               free_job;
  logic                     free_any;
  logic       [ENTRIES-1:0] free_next_q;
  logic                     free_valid_q;

  // Pick the next entry to retire, round robin from a pointer mask. The pick is
  // registered, and the entry is freed and reported in the cycle after it.
  logic       [ENTRIES-1:0] retire_above;
  logic       [ENTRIES-1:0] retire_from;
  logic       [ENTRIES-1:0] retire_pick;
  logic       [ENTRIES-1:0] retire_rest;
  logic                     retire_any;
  logic       [ENTRIES-1:0] retire_mask_q;
  logic       [ENTRIES-1:0] retire_pick_q;
  logic                     retire_valid_q;

  always_comb begin
    retire_above = retire_q & retire_mask_q;
    retire_any   = |retire_q;
    retire_from  = (retire_above != '0) ? retire_above : retire_q;
    retire_pick  = first_open(retire_from);
    retire_rest  = above(retire_pick);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_mask_q  <= '0;
      retire_pick_q  <= '0;
      retire_valid_q <= 1'b0;
    end else begin
      retire_valid_q <= retire_any;
      retire_pick_q  <= retire_pick;
      if (retire_any) begin
        retire_mask_q <= retire_rest;
      end
    end
  end

  // Decode the writers of each entry
  logic [ENTRIES-1:0] alloc_hit;
  logic [ENTRIES-1:0] result_hit;
  logic [ENTRIES-1:0] commit_hit;
  logic [ENTRIES-1:0] ld_hit;
  logic [ENTRIES-1:0] seq_hit;
  logic [ENTRIES-1:0] st_hit;
  logic [ENTRIES-1:0] drain_hit;
  logic [ENTRIES-1:0] record_hit;
  logic [ENTRIES-1:0] error_hit;
  logic [ENTRIES-1:0] free_hit;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      alloc_hit[e] = alloc_valid_i && free_next_q[e];
      result_hit[e] = result_valid_i && (result_job_i == um_job_id_t'(e));
      commit_hit[e] = commit_valid_i && in_burst_q[e] && (ring_q[e] == commit_ring_i)
                      && (parity_q[e] == commit_parity_i);
      ld_hit[e] = ld_fin_valid_i && (ld_fin_i.job == um_job_id_t'(e));
      seq_hit[e] = seq_fin_valid_i && (seq_fin_i.job == um_job_id_t'(e));
      st_hit[e] = st_fin_valid_i && (st_fin_i.job == um_job_id_t'(e));
      drain_hit[e] = drain_valid_i && (drain_job_i == um_job_id_t'(e));
      record_hit[e] = in_record_set_i && (in_record_job_i == um_job_id_t'(e));
      // Ends a job of a ring in its error state without a record
      error_hit[e] = used_q[e] && ring_error_i[ring_q[e]] && done_q[e] && !in_record_q[e]
                     && !retire_q[e] && !retire_pick_q[e];
      free_hit[e] = retire_valid_q && retire_pick_q[e];
    end
  end

  // Update entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      done_q <= '0;
      in_burst_q <= '0;
      in_record_q <= '0;
      retire_q <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_hit[e]) begin
          used_q[e] <= 1'b1;
          done_q[e] <= 1'b0;
          in_burst_q[e] <= 1'b1;
          in_record_q[e] <= 1'b0;
          retire_q[e] <= 1'b0;
        end else begin
          if (free_hit[e]) begin
            used_q[e] <= 1'b0;
          end
          if (commit_hit[e]) begin
            in_burst_q[e] <= 1'b0;
          end
          if (free_hit[e]) begin
            done_q[e] <= 1'b0;
          end else if (commit_hit[e]) begin
            if (commit_error_i
                || (result_hit[e] && (result_status_i != ST_OK))
                || (!result_hit[e] && (status_q[e] != status_t'(ST_OK)))) begin
              done_q[e] <= 1'b1;
            end
          end else if (ld_hit[e] || seq_hit[e] || st_hit[e] || drain_hit[e]) begin
            done_q[e] <= 1'b1;
          end
          if (free_hit[e] || in_record_clear_i[e]) begin
            in_record_q[e] <= 1'b0;
          end else if (record_hit[e]) begin
            in_record_q[e] <= 1'b1;
          end
          if (retire_any && retire_pick[e]) begin
            retire_q[e] <= 1'b0;
          end else if (retire_set_i[e] || error_hit[e]) begin
            retire_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  // Store ring, status and outcome
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (alloc_hit[e]) begin
        ring_q[e]   <= alloc_ring_i;
        parity_q[e] <= alloc_parity_i;
        status_q[e] <= status_t'(ST_OK);
        flags_q[e]  <= '0;
        perm_q[e]   <= '0;
        iter_q[e]   <= '0;
      end else if (commit_hit[e] && commit_error_i) begin
        status_q[e] <= status_t'(ST_DESC_ERROR);
      end else if (result_hit[e]) begin
        status_q[e] <= status_t'(result_status_i);
      end else if (drain_hit[e]) begin
        status_q[e] <= status_t'(ST_ABORTED);
      end else if (ld_hit[e]) begin
        status_q[e] <= status_t'(ld_fin_i.status);
        flags_q[e]  <= ld_fin_i.flags;
        perm_q[e]   <= ld_fin_i.perm;
        iter_q[e]   <= ld_fin_i.iterations;
      end else if (seq_hit[e]) begin
        status_q[e] <= status_t'(seq_fin_i.status);
        flags_q[e]  <= seq_fin_i.flags;
        perm_q[e]   <= seq_fin_i.perm;
        iter_q[e]   <= seq_fin_i.iterations;
      end else if (st_hit[e]) begin
        status_q[e] <= status_t'(st_fin_i.status);
        flags_q[e]  <= st_fin_i.flags;
        perm_q[e]   <= st_fin_i.perm;
        iter_q[e]   <= st_fin_i.iterations;
      end
    end
  end

  // Read ring and status of the registered pick
  um_ring_t free_ring;
  status_t  free_status;

  always_comb begin
    free_ring   = '0;
    free_status = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      free_ring   = free_ring | (ring_q[e] & {RING_W{retire_pick_q[e]}});
      free_status = free_status | (status_q[e] & {STATUS_W{retire_pick_q[e]}});
    end
  end

  // Count entries held by each ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        held_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        held_q[r] <= held_q[r]
                     + HELD_W'(alloc_valid_i && (alloc_ring_i == um_ring_t'(r)))
                     - HELD_W'(retire_valid_q && (free_ring == um_ring_t'(r)));
      end
    end
  end

  // Report each freed entry once. Retire bits absorb any number of completions in one
  // cycle, so the event output needs no FIFO that could overflow.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_event_valid_o <= 1'b0;
      cpl_event_o <= '0;
    end else begin
      cpl_event_valid_o <= retire_valid_q;
      if (retire_valid_q) begin
        cpl_event_o.ring   <= free_ring;
        cpl_event_o.status <= um_status_e'(8'(free_status));
      end
    end
  end

  // Keep the next free entry as a one-hot. Both outcomes of this cycle's
  // allocation are searched, so that the arriving beat only selects between them.
  // An entry freed in this cycle is found from the next cycle on. The search runs
  // in groups of eight to keep the priority chains short.
  always_comb begin
    logic [ENTRIES-1:0] open_kept;
    logic [ENTRIES-1:0] open_taken;
    open_kept  = ~used_q;
    open_taken = ~used_q & ~free_next_q;
    free_kept  = first_open(open_kept);
    free_taken = first_open(open_taken);
    free_next  = alloc_valid_i ? free_taken : free_kept;
    free_any   = alloc_valid_i ? (open_taken != '0) : (open_kept != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_next_q  <= '0;
      free_valid_q <= 1'b0;
    end else begin
      free_next_q  <= free_next;
      free_valid_q <= free_any;
    end
  end

  // Encode the free entry for the order queue and the tag store
  always_comb begin
    free_job = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      free_job = free_job | (um_job_id_t'(e) & {JOB_ID_W{free_next_q[e]}});
    end
  end

  assign alloc_job_o = free_job;
  assign alloc_free_o = free_valid_q;

  assign read_status_o = um_status_e'(8'(status_q[read_job_i]));
  assign read_flags_o = flags_q[read_job_i];
  assign read_perm_o = perm_q[read_job_i];
  assign read_iterations_o = iter_q[read_job_i];
  assign used_o = used_q;
  assign done_o = done_q;
  assign in_burst_o = in_burst_q;
  assign held_o = held_q;

  // Check outcome rules
  `UM_ASSERT(table_alloc_free, alloc_valid_i |-> alloc_free_o)
  `UM_ASSERT(table_ld_fin_used, ld_fin_valid_i |-> used_q[ld_fin_i.job])
  `UM_ASSERT(table_seq_fin_used, seq_fin_valid_i |-> used_q[seq_fin_i.job])
  `UM_ASSERT(table_st_fin_used, st_fin_valid_i |-> used_q[st_fin_i.job])
  `UM_ASSERT(table_ld_fin_once,
             ld_fin_valid_i |-> !done_q[ld_fin_i.job] && !in_burst_q[ld_fin_i.job])
  `UM_ASSERT(table_seq_fin_once,
             seq_fin_valid_i |-> !done_q[seq_fin_i.job] && !in_burst_q[seq_fin_i.job])
  `UM_ASSERT(table_st_fin_once,
             st_fin_valid_i |-> !done_q[st_fin_i.job] && !in_burst_q[st_fin_i.job])
  `UM_ASSERT(table_drain_once, drain_valid_i |-> used_q[drain_job_i] && !done_q[drain_job_i])
  `UM_ASSERT(
      table_fin_distinct,
      !((ld_fin_valid_i && seq_fin_valid_i && (ld_fin_i.job == seq_fin_i.job)) || (ld_fin_valid_i && st_fin_valid_i && (ld_fin_i.job == st_fin_i.job)) || (seq_fin_valid_i && st_fin_valid_i && (seq_fin_i.job == st_fin_i.job))))
  `UM_ASSERT(table_record_done, in_record_set_i |-> done_q[in_record_job_i])
  `UM_ASSERT(table_retire_used, (retire_set_i & ~used_q) == '0)
  `UM_ASSERT(table_retire_once, (retire_set_i & (retire_q | retire_pick_q)) == '0)
  `UM_ASSERT(table_free_onehot, $onehot0(free_next_q) && (free_valid_q == |free_next_q))
  `UM_ASSERT(table_free_unused, (free_next_q & used_q) == '0)
  `UM_ASSERT(table_pick_used, retire_valid_q |-> $onehot(retire_pick_q)
                              && |(retire_pick_q & used_q))

endmodule
