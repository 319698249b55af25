// Job queue descriptor fetch

module um_jobq_fetch
  import um_pkg::*;
#(
    parameter int unsigned TABLE_ENTRIES = JOB_ENTRIES,
    parameter int unsigned DISPATCH_DEPTH = 32,
    parameter int unsigned DESC_OUTSTANDING = 2,
    localparam int unsigned HELD_W = JOB_ID_W + 1,
    localparam int unsigned DQ_W = $clog2(DISPATCH_DEPTH + 1),
    localparam int unsigned OUT_W = $clog2(DESC_OUTSTANDING + 1)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input um_ring_cfg_t [NUM_RINGS-1:0] ring_cfg_i,
    input logic         [NUM_RINGS-1:0] ring_start_i,
    input logic         [ RING_IDX_W:0] sq_size_i     [NUM_RINGS],
    input logic         [ RING_IDX_W:0] sq_mask_i     [NUM_RINGS],
    input logic         [ RING_IDX_W:0] cq_size_i     [NUM_RINGS],
    input um_ring_idx_t [NUM_RINGS-1:0] cq_prod_i,
    input logic                         quota_change_i,
    input logic         [NUM_RINGS-1:0] ring_gate_i,
    input logic         [   HELD_W-1:0] held_i        [NUM_RINGS],
    input logic         [     DQ_W-1:0] dq_count_i    [NUM_RINGS],

    // Descriptor arrival and check results
    input logic     beat_valid_i,
    input um_ring_t beat_ring_i,
    input logic     beat_last_i,
    input logic     result_valid_i,
    input um_ring_t result_ring_i,

    output logic         desc_req_valid_o,
    input  logic         desc_req_ready_i,
    output um_desc_req_t desc_req_o,

    output logic [HELD_W-1:0] reserved_o   [NUM_RINGS],
    output logic [ OUT_W-1:0] outstanding_o[NUM_RINGS]
);

  `include "um_assert.svh"

  // Burst sizing runs four stages ahead of the grant
  localparam int unsigned SIZE_STAGES = 4;
  localparam int unsigned QUIET_W = $clog2(SIZE_STAGES + 1);
  localparam int unsigned SIZE_W = RING_IDX_W + 1;
  localparam int unsigned SUM_W = HELD_W + 3;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned CREDIT_W = 8;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [HELD_W-1:0] held_t;
  typedef logic signed [CREDIT_W-1:0] credit_t;
  typedef logic signed [CREDIT_W+1:0] wide_credit_t;

  // Keep at most one burst less than eight descriptors of credit across a round
  localparam credit_t CREDIT_CARRY = credit_t'(DESC_BURST_MAX - 1);
  localparam credit_t CREDIT_MAX = credit_t'(8 * 15) + CREDIT_CARRY;

  // Fetch pointers and reservations
  um_ring_idx_t [NUM_RINGS-1:0]             sq_fetch_q;
  held_t                                    reserved_q   [NUM_RINGS];
  logic         [    OUT_W-1:0]             outstanding_q[NUM_RINGS];
  logic         [     DQ_W-1:0]             unresolved_q [NUM_RINGS];

  // Address the slot of each ring
  um_addr_t     [NUM_RINGS-1:0]             sq_base;
  logic         [NUM_RINGS-1:0][SIZE_W-1:0] sq_slot;
  um_addr_t     [NUM_RINGS-1:0]             sq_addr;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      sq_base[r] = ring_cfg_i[r].sq_base;
      sq_slot[r] = SIZE_W'(sq_fetch_q[r]) & sq_mask_i[r];
    end
  end

  um_jobq_slot_addr #(
      .SLOT_SHIFT(5)
  ) u_sq_addr (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .base_i(sq_base),
      .slot_i(sq_slot),
      .addr_o(sq_addr)
  );

  // Sizing pipeline
  held_t                        occ_q         [NUM_RINGS];
  count_t                       pend_q        [NUM_RINGS];
  count_t                       wrap_q        [NUM_RINGS];
  logic         [          6:0] low_q         [NUM_RINGS];
  logic         [       DQ_W:0] dq_used_q     [NUM_RINGS];
  um_addr_t                     addr1_q       [NUM_RINGS];
  held_t                        over_q        [NUM_RINGS];
  held_t                        own2_q        [NUM_RINGS];
  logic         [NUM_RINGS-1:0] backlog1_q;
  logic         [NUM_RINGS-1:0] backlog2_q;
  logic         [NUM_RINGS-1:0] backlog3_q;
  logic         [NUM_RINGS-1:0] backlog_q;
  logic         [NUM_RINGS-1:0] capped2_q;
  logic         [NUM_RINGS-1:0] capped3_q;
  logic         [NUM_RINGS-1:0] entry_block_q;
  logic         [NUM_RINGS-1:0] sized_q;
  logic         [NUM_RINGS-1:0] open_reads_q;
  um_ring_idx_t                 cq_ahead_q    [NUM_RINGS];
  um_ring_idx_t                 cq_occ_q      [NUM_RINGS];
  count_t                       cq_room_q     [NUM_RINGS];
  logic         [NUM_RINGS-1:0] cq_block_q;
  count_t                       part_q        [NUM_RINGS];
  um_addr_t                     addr2_q       [NUM_RINGS];
  held_t                        occ2_q        [NUM_RINGS];
  held_t                        free_shared_q;
  held_t                        total_free_q;
  held_t                        own3_q        [NUM_RINGS];
  count_t                       part3_q       [NUM_RINGS];
  um_addr_t                     addr3_q       [NUM_RINGS];
  count_t                       size_q        [NUM_RINGS];
  um_addr_t                     addr4_q       [NUM_RINGS];
  logic         [  QUIET_W-1:0] quiet_q;

  // Request register and arbitration state
  logic                         req_valid_q;
  um_desc_req_t                 req_q;
  um_ring_t                     cur_q;
  credit_t                      credit_q      [NUM_RINGS];
  logic         [NUM_RINGS-1:0] credited_q;
  logic                         load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        occ_q[r] <= '0;
        pend_q[r] <= '0;
        wrap_q[r] <= '0;
        low_q[r] <= '0;
        dq_used_q[r] <= '0;
        addr1_q[r] <= '0;
        over_q[r] <= '0;
        own2_q[r] <= '0;
        part_q[r] <= '0;
        addr2_q[r] <= '0;
        occ2_q[r] <= '0;
        own3_q[r] <= '0;
        part3_q[r] <= '0;
        addr3_q[r] <= '0;
        size_q[r] <= '0;
        addr4_q[r] <= '0;
        cq_ahead_q[r] <= '0;
        cq_occ_q[r] <= '0;
        cq_room_q[r] <= '0;
      end
      backlog1_q <= '0;
      backlog2_q <= '0;
      backlog3_q <= '0;
      backlog_q <= '0;
      capped2_q <= '0;
      capped3_q <= '0;
      entry_block_q <= '0;
      sized_q <= '0;
      cq_block_q <= '0;
      free_shared_q <= '0;
      total_free_q <= '0;
    end else begin
      // Stage 1: occupancy, pending, wrap and 4 KB offset
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic         [SIZE_W-1:0] size;
        logic         [SIZE_W-1:0] slot;
        logic         [SIZE_W-1:0] wrap;
        um_ring_idx_t              pending;
        size = sq_size_i[r];
        slot = sq_slot[r];
        wrap = size - slot;
        pending = ring_cfg_i[r].sq_prod - sq_fetch_q[r];
        backlog1_q[r] <= (pending != '0);
        occ_q[r] <= held_i[r] + reserved_q[r];
        pend_q[r] <= (pending > RING_IDX_W'(DESC_BURST_MAX)) ? count_t'(DESC_BURST_MAX)
                                                            : count_t'(pending);
        wrap_q[r] <= (wrap > SIZE_W'(DESC_BURST_MAX)) ? count_t'(DESC_BURST_MAX) : count_t'(wrap);
        low_q[r] <= ring_cfg_i[r].sq_base[11:5] + slot[6:0];
        dq_used_q[r] <= (DQ_W + 1)'(dq_count_i[r]) + (DQ_W + 1)'(unresolved_q[r]);
        addr1_q[r] <= sq_addr[r];
        cq_ahead_q[r] <= sq_fetch_q[r] - ring_cfg_i[r].cq_cons;
        cq_occ_q[r] <= cq_prod_i[r] - ring_cfg_i[r].cq_cons;
      end

      // Stage 2: quota terms and the per-ring bound
      for (int r = 0; r < NUM_RINGS; r++) begin
        held_t           quota;
        logic   [   7:0] room;
        logic   [DQ_W:0] dq_room;
        count_t          part;
        quota = HELD_W'(ring_cfg_i[r].quota);
        room = 8'd128 - 8'(low_q[r]);
        dq_room = (dq_used_q[r] >= (DQ_W + 1)'(DISPATCH_DEPTH)) ? '0
                  : (DQ_W + 1)'(DISPATCH_DEPTH) - dq_used_q[r];
        part = pend_q[r];
        if (wrap_q[r] < part) part = wrap_q[r];
        if (room < 8'(part)) part = count_t'(room);
        // Wait for dispatch room rather than cut the burst. A burst cut short
        // here can fall into step with the other outstanding fetch of its ring
        // and halve the descriptor supply for good.
        if (dq_room < (DQ_W + 1)'(part)) part = '0;
        over_q[r] <= (occ_q[r] > quota) ? occ_q[r] : quota;
        own2_q[r] <= (quota > occ_q[r]) ? quota - occ_q[r] : '0;
        capped2_q[r] <= (quota != '0);
        occ2_q[r] <= occ_q[r];
        part_q[r] <= part;
        addr2_q[r] <= addr1_q[r];
        backlog2_q[r] <= backlog1_q[r];
      end

      // Stage 2: completion slots not yet promised to a fetched descriptor. An
      // occupancy above the ring size comes from a stale CQ_CONS and counts as full.
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic [SIZE_W-1:0] cq_size;
        logic [SIZE_W-1:0] cq_room;
        logic              stale;
        cq_size = cq_size_i[r];
        cq_room = cq_size - SIZE_W'(cq_ahead_q[r]);
        stale   = (SIZE_W'(cq_occ_q[r]) > cq_size) || (SIZE_W'(cq_ahead_q[r]) > cq_size);
        if (stale) begin
          cq_room_q[r] <= '0;
        end else if (cq_room > SIZE_W'(DESC_BURST_MAX)) begin
          cq_room_q[r] <= count_t'(DESC_BURST_MAX);
        end else begin
          cq_room_q[r] <= count_t'(cq_room);
        end
      end

      // Stage 3: shared and total free entries
      begin
        logic [SUM_W-1:0] sum_over;
        logic [SUM_W-1:0] sum_occ;
        sum_over = '0;
        sum_occ  = '0;
        for (int r = 0; r < NUM_RINGS; r++) begin
          sum_over = sum_over + SUM_W'(over_q[r]);
          sum_occ  = sum_occ + SUM_W'(occ2_q[r]);
        end
        free_shared_q <= (sum_over >= SUM_W'(TABLE_ENTRIES)) ? '0
                         : HELD_W'(SUM_W'(TABLE_ENTRIES) - sum_over);
        total_free_q <= (sum_occ >= SUM_W'(TABLE_ENTRIES)) ? '0
                        : HELD_W'(SUM_W'(TABLE_ENTRIES) - sum_occ);
        for (int r = 0; r < NUM_RINGS; r++) begin
          own3_q[r] <= own2_q[r];
          part3_q[r] <= (cq_room_q[r] < part_q[r]) ? cq_room_q[r] : part_q[r];
          cq_block_q[r] <= (cq_room_q[r] == '0);
          addr3_q[r] <= addr2_q[r];
          capped3_q[r] <= capped2_q[r];
          backlog3_q[r] <= backlog2_q[r];
        end
      end

      // Stage 4: entries the ring may take and the burst length
      for (int r = 0; r < NUM_RINGS; r++) begin
        held_t  avail;
        count_t size;
        avail = capped3_q[r] ? own3_q[r] : free_shared_q;
        if (avail > total_free_q) avail = total_free_q;
        size = part3_q[r];
        if (avail < HELD_W'(size)) size = count_t'(avail);
        size_q[r] <= size;
        sized_q[r] <= (size != '0);
        addr4_q[r] <= addr3_q[r];
        backlog_q[r] <= backlog3_q[r];
        entry_block_q[r] <= (avail == '0) || cq_block_q[r];
      end
    end
  end

  // Deficit round robin over eligible rings
  logic     [NUM_RINGS-1:0] eligible;
  logic     [NUM_RINGS-1:0] credited;
  logic     [NUM_RINGS-1:0] waiting;
  logic     [NUM_RINGS-1:0] candidate;
  logic                     open;
  logic                     refill;
  um_ring_t                 pick;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      eligible[r] = sized_q[r] && ring_gate_i[r] && open_reads_q[r];
      credited[r] = credited_q[r];
      // A ring short of entries or completion slots waits on its own jobs or on
      // software, which may take without bound
      waiting[r] = credited[r] && ring_gate_i[r] && backlog_q[r] && !eligible[r]
                   && !entry_block_q[r];
    end
    open = !req_valid_q && (quiet_q == '0) && !quota_change_i;
    refill = open && (eligible != '0) && ((eligible & credited) == '0) && (waiting == '0);
    candidate = ((eligible & credited) != '0) ? (eligible & credited) : eligible;
    pick = cur_q;
    for (int k = NUM_RINGS; k >= 1; k--) begin
      if (candidate[2'(cur_q+2'(k))]) begin
        pick = 2'(cur_q + 2'(k));
      end
    end
  end

  assign load = open && (((eligible & credited) != '0) || refill);

  // Grow credits by eight descriptors per unit of weight and round. Every outcome
  // is formed from registers, so that the grant only selects one.
  credit_t [NUM_RINGS-1:0] credit_kept;
  credit_t [NUM_RINGS-1:0] credit_round;
  credit_t [NUM_RINGS-1:0] credit_kept_spent;
  credit_t [NUM_RINGS-1:0] credit_round_spent;
  logic    [NUM_RINGS-1:0] round_positive;
  logic    [NUM_RINGS-1:0] kept_spent_positive;
  logic    [NUM_RINGS-1:0] round_spent_positive;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      credit_t      quantum;
      wide_credit_t grown;
      quantum = credit_t'({4'd0, (ring_cfg_i[r].weight == '0) ? 4'd1 : ring_cfg_i[r].weight}) <<< 3;
      grown = wide_credit_t'(credit_q[r]) + wide_credit_t'(quantum);
      credit_kept[r] = credit_q[r];
      if (!backlog_q[r] || !ring_gate_i[r]) begin
        credit_round[r] = (credit_q[r] > 0) ? '0 : credit_q[r];
      end else if (grown > wide_credit_t'(quantum) + wide_credit_t'(CREDIT_CARRY)) begin
        credit_round[r] = quantum + CREDIT_CARRY;
      end else begin
        credit_round[r] = credit_t'(grown);
      end
      credit_kept_spent[r] = credit_kept[r] - credit_t'({1'b0, size_q[r]});
      credit_round_spent[r] = credit_round[r] - credit_t'({1'b0, size_q[r]});
      round_positive[r] = (credit_round[r] > 0);
      kept_spent_positive[r] = (credit_kept_spent[r] > 0);
      round_spent_positive[r] = (credit_round_spent[r] > 0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        credit_q[r] <= '0;
      end
      credited_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic granted;
        granted = load && (pick == um_ring_t'(r));
        if (ring_start_i[r]) begin
          credit_q[r]   <= '0;
          credited_q[r] <= 1'b0;
        end else begin
          // Keep the sign test of each outcome in a flag, off the grant path
          unique case ({
            refill, granted
          })
            2'b11: begin
              credit_q[r]   <= credit_round_spent[r];
              credited_q[r] <= round_spent_positive[r];
            end
            2'b10: begin
              credit_q[r]   <= credit_round[r];
              credited_q[r] <= round_positive[r];
            end
            2'b01: begin
              credit_q[r]   <= credit_kept_spent[r];
              credited_q[r] <= kept_spent_positive[r];
            end
            default: begin
              credit_q[r]   <= credit_kept[r];
              credited_q[r] <= credited_q[r];
            end
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      cur_q <= '0;
      quiet_q <= '0;
    end else begin
      if (load) begin
        req_valid_q <= 1'b1;
        req_q.ring <= pick;
        req_q.addr <= addr4_q[pick];
        req_q.beats <= size_q[pick];
        cur_q <= pick;
      end else if (desc_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
      // Hold the next grant until the sizing stages have seen this one or a new quota
      if (load || (ring_start_i != '0) || quota_change_i) begin
        quiet_q <= QUIET_W'(SIZE_STAGES);
      end else if (quiet_q != '0) begin
        quiet_q <= quiet_q - 1'b1;
      end
    end
  end

  // Track reservations per ring, selecting sums formed from registers
  um_ring_idx_t [NUM_RINGS-1:0] fetch_next;
  held_t        [NUM_RINGS-1:0] reserved_grant;
  held_t        [NUM_RINGS-1:0] reserved_grant_beat;
  held_t        [NUM_RINGS-1:0] reserved_beat;
  logic         [     DQ_W-1:0] unresolved_grant    [NUM_RINGS];
  logic         [    OUT_W-1:0] outstanding_next    [NUM_RINGS];

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      outstanding_next[r] = outstanding_q[r] + OUT_W'(load && (pick == um_ring_t'(r)))
                            - OUT_W'(beat_valid_i && (beat_ring_i == um_ring_t'(r)) && beat_last_i);
      fetch_next[r] = sq_fetch_q[r] + RING_IDX_W'(size_q[r]);
      reserved_grant[r] = reserved_q[r] + HELD_W'(size_q[r]);
      reserved_grant_beat[r] = reserved_q[r] + HELD_W'(size_q[r]) - 1'b1;
      reserved_beat[r] = reserved_q[r] - 1'b1;
      unresolved_grant[r] = unresolved_q[r] + DQ_W'(size_q[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_fetch_q <= '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        reserved_q[r] <= '0;
        outstanding_q[r] <= '0;
        open_reads_q[r] <= 1'b1;
        unresolved_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic granted;
        logic arrived;
        logic resolved;
        granted  = load && (pick == um_ring_t'(r));
        arrived  = beat_valid_i && (beat_ring_i == um_ring_t'(r));
        resolved = result_valid_i && (result_ring_i == um_ring_t'(r));
        if (ring_start_i[r]) begin
          sq_fetch_q[r] <= '0;
        end else if (granted) begin
          sq_fetch_q[r] <= fetch_next[r];
        end
        unique case ({
          granted, arrived
        })
          2'b11:   reserved_q[r] <= reserved_grant_beat[r];
          2'b10:   reserved_q[r] <= reserved_grant[r];
          2'b01:   reserved_q[r] <= reserved_beat[r];
          default: reserved_q[r] <= reserved_q[r];
        endcase
        outstanding_q[r] <= outstanding_next[r];
        open_reads_q[r]  <= (outstanding_next[r] < OUT_W'(DESC_OUTSTANDING));
        if (granted) begin
          unresolved_q[r] <= unresolved_grant[r] - DQ_W'(resolved);
        end else begin
          unresolved_q[r] <= unresolved_q[r] - DQ_W'(resolved);
        end
      end
    end
  end

  assign desc_req_valid_o = req_valid_q;
  assign desc_req_o = req_q;
  assign reserved_o = reserved_q;
  assign outstanding_o = outstanding_q;

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(1)

  // Check handshake, quota and credit rules
  logic [SUM_W-1:0] committed_after;

  always_comb begin
    committed_after = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      committed_after = committed_after + SUM_W'(held_i[r]) + SUM_W'(reserved_q[r]);
    end
    committed_after = committed_after + (load ? SUM_W'(size_q[pick]) : '0);
  end

  `UM_ASSERT(
      desc_req_stable,
      desc_req_valid_o && !desc_req_ready_i |=> !since_reset_q[1] || desc_req_valid_o && $stable
      (desc_req_o))
  `UM_ASSERT(
      desc_req_size,
      desc_req_valid_o |-> (desc_req_o.beats != '0) && (desc_req_o.beats <= 4'(DESC_BURST_MAX)))
  `UM_ASSERT(desc_table_rule, load |-> (committed_after <= SUM_W'(TABLE_ENTRIES)))
  `UM_ASSERT(
      desc_quota_cap,
      load && (ring_cfg_i[pick].quota != '0) |-> (SUM_W'(held_i[pick]) + SUM_W'(reserved_q[pick]) + SUM_W'(size_q[pick]) <= SUM_W'(ring_cfg_i[pick].quota)))
  `UM_ASSERT(desc_load_credit, load |-> (credit_q[pick] > 0) || refill)
  `UM_ASSERT(desc_arrival_reserved, beat_valid_i |-> (reserved_q[beat_ring_i] != '0))

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_credit_assert
    `UM_ASSERT(credit_range, (credit_q[r] >= -CREDIT_CARRY) && (credit_q[r] <= CREDIT_MAX))
    `UM_ASSERT(credited_flag, credited_q[r] == (credit_q[r] > 0))
    `UM_ASSERT(sized_flag, sized_q[r] == (size_q[r] != '0))
    `UM_ASSERT(open_reads_flag, open_reads_q[r] == (outstanding_q[r] < OUT_W'(DESC_OUTSTANDING)))
  end

endmodule
