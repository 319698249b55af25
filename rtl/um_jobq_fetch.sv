// Job queue descriptor fetch

module um_jobq_fetch
  import um_pkg::*;
#(
    parameter int unsigned DISPATCH_DEPTH = 16,
    parameter int unsigned DESC_OUTSTANDING = 2,
    localparam int unsigned HELD_W = JOB_ID_W + 1,
    localparam int unsigned DQ_W = $clog2(DISPATCH_DEPTH + 1),
    localparam int unsigned OUT_W = $clog2(DESC_OUTSTANDING + 1)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input um_ring_cfg_t [NUM_RINGS-1:0] ring_cfg_i,
    input logic         [NUM_RINGS-1:0] ring_start_i,
    input logic         [NUM_RINGS-1:0] ring_gate_i,
    input logic         [   HELD_W-1:0] held_i      [NUM_RINGS],
    input logic         [     DQ_W-1:0] dq_count_i  [NUM_RINGS],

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

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [HELD_W-1:0] held_t;

  // Fetch pointers and reservations
  um_ring_idx_t [NUM_RINGS-1:0] sq_fetch_q;
  held_t                        reserved_q    [NUM_RINGS];
  logic         [    OUT_W-1:0] outstanding_q [NUM_RINGS];
  logic         [     DQ_W-1:0] unresolved_q  [NUM_RINGS];

  // Sizing pipeline
  held_t                        occ_q         [NUM_RINGS];
  count_t                       pend_q        [NUM_RINGS];
  count_t                       wrap_q        [NUM_RINGS];
  logic         [          6:0] low_q         [NUM_RINGS];
  logic         [       DQ_W:0] dq_used_q     [NUM_RINGS];
  um_addr_t                     addr1_q       [NUM_RINGS];
  held_t                        over_q        [NUM_RINGS];
  held_t                        own2_q        [NUM_RINGS];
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
  logic         [          3:0] credit_q;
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
      end
      free_shared_q <= '0;
      total_free_q  <= '0;
    end else begin
      // Stage 1: occupancy, pending, wrap and 4 KB offset
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic         [SIZE_W-1:0] size;
        logic         [SIZE_W-1:0] slot;
        logic         [SIZE_W-1:0] wrap;
        um_ring_idx_t              pending;
        size = SIZE_W'(1) << ring_cfg_i[r].sq_log2_size;
        slot = SIZE_W'(sq_fetch_q[r]) & (size - 1'b1);
        wrap = size - slot;
        pending = ring_cfg_i[r].sq_prod - sq_fetch_q[r];
        occ_q[r] <= held_i[r] + reserved_q[r];
        pend_q[r] <= (pending > RING_IDX_W'(DESC_BURST_MAX)) ? count_t'(DESC_BURST_MAX)
                                                            : count_t'(pending);
        wrap_q[r] <= (wrap > SIZE_W'(DESC_BURST_MAX)) ? count_t'(DESC_BURST_MAX) : count_t'(wrap);
        low_q[r] <= ring_cfg_i[r].sq_base[11:5] + slot[6:0];
        dq_used_q[r] <= (DQ_W + 1)'(dq_count_i[r]) + (DQ_W + 1)'(unresolved_q[r]);
        addr1_q[r] <= ring_cfg_i[r].sq_base + (AXI_ADDR_W'(slot) << 5);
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
        if (dq_room < (DQ_W + 1)'(part)) part = count_t'(dq_room);
        over_q[r]  <= (occ_q[r] > quota) ? occ_q[r] : quota;
        own2_q[r]  <= (quota > occ_q[r]) ? quota - occ_q[r] : '0;
        occ2_q[r]  <= occ_q[r];
        part_q[r]  <= part;
        addr2_q[r] <= addr1_q[r];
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
        free_shared_q <= (sum_over >= SUM_W'(JOB_ENTRIES)) ? '0
                         : HELD_W'(SUM_W'(JOB_ENTRIES) - sum_over);
        total_free_q <= (sum_occ >= SUM_W'(JOB_ENTRIES)) ? '0
                        : HELD_W'(SUM_W'(JOB_ENTRIES) - sum_occ);
        for (int r = 0; r < NUM_RINGS; r++) begin
          own3_q[r]  <= own2_q[r];
          part3_q[r] <= part_q[r];
          addr3_q[r] <= addr2_q[r];
        end
      end

      // Stage 4: entries the ring may take and the burst length
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic   [HELD_W:0] avail;
        count_t            size;
        avail = (HELD_W + 1)'(own3_q[r]) + (HELD_W + 1)'(free_shared_q);
        if (avail > (HELD_W + 1)'(total_free_q)) avail = (HELD_W + 1)'(total_free_q);
        size = part3_q[r];
        if (avail < (HELD_W + 1)'(size)) size = count_t'(avail);
        size_q[r]  <= size;
        addr4_q[r] <= addr3_q[r];
      end
    end
  end

  // Weighted round robin over eligible rings
  logic     [NUM_RINGS-1:0] eligible;
  logic                     pick_valid;
  um_ring_t                 pick;
  logic                     stay;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      eligible[r] = (size_q[r] != '0) && ring_gate_i[r]
                    && (outstanding_q[r] < OUT_W'(DESC_OUTSTANDING));
    end
    stay = eligible[cur_q] && (credit_q != '0);
    pick_valid = |eligible;
    pick = cur_q;
    if (!stay) begin
      for (int k = NUM_RINGS; k >= 1; k--) begin
        if (eligible[2'(cur_q+2'(k))]) begin
          pick = 2'(cur_q + 2'(k));
        end
      end
    end
  end

  assign load = !req_valid_q && (quiet_q == '0) && pick_valid && (ring_start_i == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      cur_q <= '0;
      credit_q <= '0;
      quiet_q <= '0;
    end else begin
      if (load) begin
        req_valid_q <= 1'b1;
        req_q.ring <= pick;
        req_q.addr <= addr4_q[pick];
        req_q.beats <= size_q[pick];
        cur_q <= pick;
        if (stay) begin
          credit_q <= credit_q - 1'b1;
        end else begin
          credit_q <= (ring_cfg_i[pick].weight == '0) ? '0 : ring_cfg_i[pick].weight - 1'b1;
        end
      end else if (desc_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
      // Hold the next grant until the sizing stages have seen this one
      if (load || (ring_start_i != '0)) begin
        quiet_q <= QUIET_W'(SIZE_STAGES);
      end else if (quiet_q != '0) begin
        quiet_q <= quiet_q - 1'b1;
      end
    end
  end

  // Track reservations per ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_fetch_q <= '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        reserved_q[r] <= '0;
        outstanding_q[r] <= '0;
        unresolved_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic   granted;
        logic   arrived;
        logic   resolved;
        count_t size;
        granted = load && (pick == um_ring_t'(r));
        arrived = beat_valid_i && (beat_ring_i == um_ring_t'(r));
        resolved = result_valid_i && (result_ring_i == um_ring_t'(r));
        size = granted ? size_q[r] : '0;
        if (ring_start_i[r]) begin
          sq_fetch_q[r] <= '0;
        end else begin
          sq_fetch_q[r] <= sq_fetch_q[r] + RING_IDX_W'(size);
        end
        reserved_q[r] <= reserved_q[r] + HELD_W'(size) - HELD_W'(arrived);
        outstanding_q[r] <= outstanding_q[r] + OUT_W'(granted) - OUT_W'(arrived && beat_last_i);
        unresolved_q[r] <= unresolved_q[r] + DQ_W'(size) - DQ_W'(resolved);
      end
    end
  end

  assign desc_req_valid_o = req_valid_q;
  assign desc_req_o = req_q;
  assign reserved_o = reserved_q;
  assign outstanding_o = outstanding_q;

  // Check handshake and quota rules
  logic [SUM_W-1:0] quota_sum_after;

  always_comb begin
    quota_sum_after = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      held_t occ;
      occ = held_i[r] + reserved_q[r] + ((load && (pick == um_ring_t'(r))) ? HELD_W'(size_q[r]) : '0);
      quota_sum_after = quota_sum_after
                        + SUM_W'((occ > HELD_W'(ring_cfg_i[r].quota)) ? occ
                                 : HELD_W'(ring_cfg_i[r].quota));
    end
  end

  `UM_ASSERT(desc_req_stable, desc_req_valid_o && !desc_req_ready_i |=> desc_req_valid_o && $stable
                              (desc_req_o))
  `UM_ASSERT(
      desc_req_size,
      desc_req_valid_o |-> (desc_req_o.beats != '0) && (desc_req_o.beats <= 4'(DESC_BURST_MAX)))
  `UM_ASSERT(desc_quota_rule, load |-> (quota_sum_after <= SUM_W'(JOB_ENTRIES)))
  `UM_ASSERT(desc_arrival_reserved, beat_valid_i |-> (reserved_q[beat_ring_i] != '0))

endmodule
