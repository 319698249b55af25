// Ring registers and interrupt

module um_regs_ring
  import um_pkg::*;
  import um_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register writes and reads
    input  logic            wr_valid_i,
    input  um_ring_offset_t wr_offset_i,
    input  um_reg_data_t    wr_data_i,
    input  um_reg_strb_t    wr_strb_i,
    input  logic            quota_accept_i,
    input  um_ring_offset_t rd_offset_i,
    output um_reg_data_t    rd_data_o,

    // Job queue
    input  um_ring_status_t status_i,
    input  logic            rec_error_i,
    output um_ring_cfg_t    cfg_o,
    output logic            start_o,
    output logic            abort_o,

    // Events
    output logic refused_o,
    output logic index_error_o,
    output logic irq_o
);

  `include "um_assert.svh"

  localparam int unsigned BASE_LO_W = 32 - BASE_ALIGN_BITS;

  // CQ_PROD moves by one record burst a cycle at most, so the records published in a
  // cycle fit in a few bits
  localparam int unsigned STEP_W = $clog2(2 * REC_BURST_MAX);

  // Configuration
  logic         [     BASE_LO_W-1:0] sq_base_lo_q;
  logic         [     ADDR_HI_W-1:0] sq_base_hi_q;
  logic         [   LOG2_SIZE_W-1:0] sq_log2_size_q;
  um_ring_idx_t                      sq_prod_q;
  logic         [     BASE_LO_W-1:0] cq_base_lo_q;
  logic         [     ADDR_HI_W-1:0] cq_base_hi_q;
  logic         [   LOG2_SIZE_W-1:0] cq_log2_size_q;
  um_ring_idx_t                      cq_cons_q;
  logic         [              31:0] win_base_lo_q;
  logic         [     ADDR_HI_W-1:0] win_base_hi_q;
  logic         [              31:0] win_limit_lo_q;
  logic         [     ADDR_HI_W-1:0] win_limit_hi_q;
  logic         [      WEIGHT_W-1:0] weight_q;
  logic         [       QUOTA_W-1:0] quota_q;
  logic                              enable_q;
  logic                              start_q;
  logic                              abort_q;
  logic                              refused_q;
  logic                              index_error_q;

  // Interrupts and coalescing
  um_int_t                           int_status_q;
  um_int_t                           int_enable_q;
  logic         [  COAL_COUNT_W-1:0] coal_count_q;
  logic         [  COAL_TIMER_W-1:0] coal_timer_q;
  logic         [COAL_PENDING_W-1:0] pending_q;
  logic         [  COAL_TIMER_W-1:0] elapsed_q;
  um_ring_idx_t                      cq_prod_seen_q;
  logic                              aborting_seen_q;
  logic                              irq_q;

  // Register view by word offset
  localparam int unsigned VIEW_WORDS = 32;
  um_reg_data_t                           view               [VIEW_WORDS];

  // Write decode
  um_reg_data_t                           data;
  um_reg_data_t                           mask;
  um_reg_data_t                           write_value;
  logic                                   locked;
  logic                                   write_sq_base_lo;
  logic                                   write_sq_base_hi;
  logic                                   write_sq_size;
  logic                                   write_sq_prod;
  logic                                   write_cq_base_lo;
  logic                                   write_cq_base_hi;
  logic                                   write_cq_size;
  logic                                   write_cq_cons;
  logic                                   write_win_base_lo;
  logic                                   write_win_base_hi;
  logic                                   write_win_limit_lo;
  logic                                   write_win_limit_hi;
  logic                                   write_weight;
  logic                                   write_quota;
  logic                                   write_ctrl;
  logic                                   write_status;
  logic                                   write_int_status;
  logic                                   write_int_enable;
  logic                                   write_coal_count;
  logic                                   write_coal_timer;
  logic                                   write_config;
  logic                                   lock_refused;
  logic                                   size_refused;
  logic                                   quota_refused;
  logic                                   enable_refused;

  // Consumer index check
  um_ring_idx_t                           cq_cons_value;
  logic                                   cq_cons_from_cons;
  logic                                   cq_cons_to_prod;
  logic                                   cq_prod_wrapped;
  logic                                   cq_cons_in_range;
  logic                                   cq_cons_refused;

  // Control
  logic                                   ring_busy;
  logic                                   abort_request;
  logic                                   enable_value;
  logic                                   enable_request;
  logic                                   enable_accept;
  logic                                   disable_request;

  // Coalescing
  um_ring_idx_t                           published;
  logic         [             STEP_W-1:0] step;
  logic         [               STEP_W:0] pending_low;
  logic         [COAL_PENDING_W-STEP_W:0] pending_high_next;
  logic         [       COAL_PENDING_W:0] pending_sum;
  logic         [     COAL_PENDING_W-1:0] pending_next;
  logic                                   count_hit;
  logic                                   timer_hit;
  logic                                   cpl_event;
  logic                                   abort_done;
  um_int_t                                int_set;
  um_int_t                                int_clear;

  // Merge strobed bytes into the current value
  assign mask = strb_mask(wr_strb_i);
  assign data = wr_data_i & mask;
  assign write_value = strb_merge(view[wr_offset_i[6:2]], wr_data_i, wr_strb_i);

  // Decode the committed write
  always_comb begin
    write_sq_base_lo = 1'b0;
    write_sq_base_hi = 1'b0;
    write_sq_size = 1'b0;
    write_sq_prod = 1'b0;
    write_cq_base_lo = 1'b0;
    write_cq_base_hi = 1'b0;
    write_cq_size = 1'b0;
    write_cq_cons = 1'b0;
    write_win_base_lo = 1'b0;
    write_win_base_hi = 1'b0;
    write_win_limit_lo = 1'b0;
    write_win_limit_hi = 1'b0;
    write_weight = 1'b0;
    write_quota = 1'b0;
    write_ctrl = 1'b0;
    write_status = 1'b0;
    write_int_status = 1'b0;
    write_int_enable = 1'b0;
    write_coal_count = 1'b0;
    write_coal_timer = 1'b0;
    if (wr_valid_i) begin
      unique case (wr_offset_i)
        RING_SQ_BASE_LO:   write_sq_base_lo = 1'b1;
        RING_SQ_BASE_HI:   write_sq_base_hi = 1'b1;
        RING_SQ_SIZE:      write_sq_size = 1'b1;
        RING_SQ_PROD:      write_sq_prod = 1'b1;
        RING_CQ_BASE_LO:   write_cq_base_lo = 1'b1;
        RING_CQ_BASE_HI:   write_cq_base_hi = 1'b1;
        RING_CQ_SIZE:      write_cq_size = 1'b1;
        RING_CQ_CONS:      write_cq_cons = 1'b1;
        RING_WIN_BASE_LO:  write_win_base_lo = 1'b1;
        RING_WIN_BASE_HI:  write_win_base_hi = 1'b1;
        RING_WIN_LIMIT_LO: write_win_limit_lo = 1'b1;
        RING_WIN_LIMIT_HI: write_win_limit_hi = 1'b1;
        RING_WEIGHT:       write_weight = 1'b1;
        RING_QUOTA:        write_quota = 1'b1;
        RING_CTRL:         write_ctrl = 1'b1;
        RING_STATUS:       write_status = 1'b1;
        RING_INT_STATUS:   write_int_status = 1'b1;
        RING_INT_ENABLE:   write_int_enable = 1'b1;
        RING_COAL_COUNT:   write_coal_count = 1'b1;
        RING_COAL_TIMER:   write_coal_timer = 1'b1;
        default:           ;
      endcase
    end
  end

  // Treat any activity of the ring as busy
  assign ring_busy = status_i.busy || status_i.aborting || abort_q || rec_error_i;

  // Refuse locked and invalid configuration writes
  assign write_config = write_sq_base_lo || write_sq_base_hi || write_sq_size ||
                        write_cq_base_lo || write_cq_base_hi || write_cq_size ||
                        write_win_base_lo || write_win_base_hi ||
                        write_win_limit_lo || write_win_limit_hi;
  assign locked = enable_q || status_i.busy;
  assign lock_refused = write_config && locked;
  assign size_refused = !locked && (write_sq_size || write_cq_size) &&
                        (write_value[LOG2_SIZE_W-1:0] == '0);
  assign quota_refused = write_quota && !quota_accept_i;

  // Resolve enable and abort requests
  assign abort_request = write_ctrl && data[CTRL_ABORT_BIT];
  assign enable_value = wr_strb_i[0] ? wr_data_i[CTRL_ENABLE_BIT] : enable_q;
  assign enable_request = write_ctrl && !abort_request && enable_value && !enable_q;
  assign disable_request = write_ctrl && !abort_request && !enable_value;
  assign enable_refused = enable_request && ring_busy;
  assign enable_accept = enable_request && !ring_busy;

  assign refused_o = lock_refused || size_refused || quota_refused || enable_refused;

  // Hold configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_base_lo_q   <= '0;
      sq_base_hi_q   <= '0;
      sq_log2_size_q <= LOG2_SIZE_RESET;
      cq_base_lo_q   <= '0;
      cq_base_hi_q   <= '0;
      cq_log2_size_q <= LOG2_SIZE_RESET;
      win_base_lo_q  <= '0;
      win_base_hi_q  <= '0;
      win_limit_lo_q <= '0;
      win_limit_hi_q <= '0;
    end else if (!locked && !size_refused) begin
      if (write_sq_base_lo) begin
        sq_base_lo_q <= write_value[31:BASE_ALIGN_BITS];
      end
      if (write_sq_base_hi) begin
        sq_base_hi_q <= write_value[ADDR_HI_W-1:0];
      end
      if (write_sq_size) begin
        sq_log2_size_q <= write_value[LOG2_SIZE_W-1:0];
      end
      if (write_cq_base_lo) begin
        cq_base_lo_q <= write_value[31:BASE_ALIGN_BITS];
      end
      if (write_cq_base_hi) begin
        cq_base_hi_q <= write_value[ADDR_HI_W-1:0];
      end
      if (write_cq_size) begin
        cq_log2_size_q <= write_value[LOG2_SIZE_W-1:0];
      end
      if (write_win_base_lo) begin
        win_base_lo_q <= write_value;
      end
      if (write_win_base_hi) begin
        win_base_hi_q <= write_value[ADDR_HI_W-1:0];
      end
      if (write_win_limit_lo) begin
        win_limit_lo_q <= write_value;
      end
      if (write_win_limit_hi) begin
        win_limit_hi_q <= write_value[ADDR_HI_W-1:0];
      end
    end
  end

  // Hold arbitration settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= WEIGHT_RESET;
      quota_q  <= '0;
    end else begin
      if (write_weight) begin
        weight_q <= write_value[WEIGHT_W-1:0];
      end
      if (write_quota && quota_accept_i) begin
        quota_q <= write_value[QUOTA_W-1:0];
      end
    end
  end

  // Accept a CQ_CONS value from the register up to CQ_PROD, wrapping modulo 2^16. The
  // three compares run side by side, so one carry chain follows the write data.
  assign cq_cons_value = um_ring_idx_t'(strb_merge(32'(cq_cons_q), wr_data_i, wr_strb_i));
  assign cq_cons_from_cons = cq_cons_value >= cq_cons_q;
  assign cq_cons_to_prod = cq_cons_value <= status_i.cq_prod;
  assign cq_prod_wrapped = status_i.cq_prod < cq_cons_q;

  always_comb begin
    if (cq_prod_wrapped) begin
      cq_cons_in_range = cq_cons_from_cons || cq_cons_to_prod;
    end else begin
      cq_cons_in_range = cq_cons_from_cons && cq_cons_to_prod;
    end
  end

  assign cq_cons_refused = write_cq_cons && !cq_cons_in_range;

  // Clear software indices on an accepted enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_prod_q <= '0;
      cq_cons_q <= '0;
    end else if (enable_accept) begin
      sq_prod_q <= '0;
      cq_cons_q <= '0;
    end else begin
      if (write_sq_prod) begin
        sq_prod_q <= write_value[RING_IDX_W-1:0];
      end
      if (write_cq_cons && cq_cons_in_range) begin
        cq_cons_q <= cq_cons_value;
      end
    end
  end

  // Count each refused CQ_CONS write once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_error_q <= 1'b0;
    end else begin
      index_error_q <= cq_cons_refused;
    end
  end

  assign index_error_o = index_error_q;

  // Update enable, start and abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      start_q  <= 1'b0;
      abort_q  <= 1'b0;
    end else begin
      start_q <= enable_accept;
      abort_q <= abort_request;
      if (abort_request || disable_request || rec_error_i) begin
        enable_q <= 1'b0;
      end else if (enable_accept) begin
        enable_q <= 1'b1;
      end
    end
  end

  assign start_o = start_q;
  assign abort_o = abort_q;

  // Keep the sticky refusal
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else if (refused_o) begin
      refused_q <= 1'b1;
    end else if (write_status && data[STATUS_REFUSED_BIT]) begin
      refused_q <= 1'b0;
    end
  end

  // Count records published this cycle
  assign published = start_q ? '0 : status_i.cq_prod - cq_prod_seen_q;
  assign step = start_q ? '0 : status_i.cq_prod[STEP_W-1:0] - cq_prod_seen_q[STEP_W-1:0];

  // Add the step to the low pending bits and select the upper bits, incremented ahead
  // from the register, by the carry. A full add after the port misses the clock.
  assign pending_low = {1'b0, pending_q[STEP_W-1:0]} + {1'b0, step};
  assign pending_high_next = (COAL_PENDING_W - STEP_W + 1)'(pending_q[COAL_PENDING_W-1:STEP_W])
                             + 1'b1;

  always_comb begin
    if (pending_low[STEP_W]) begin
      pending_sum = {pending_high_next, pending_low[STEP_W-1:0]};
    end else begin
      pending_sum = {1'b0, pending_q[COAL_PENDING_W-1:STEP_W], pending_low[STEP_W-1:0]};
    end
  end
  assign pending_next = pending_sum[COAL_PENDING_W] ? '1 : pending_sum[COAL_PENDING_W-1:0];

  // Check both coalescing paths
  assign count_hit = (coal_count_q != '0) && (pending_q >= COAL_PENDING_W'(coal_count_q));
  assign timer_hit = (coal_timer_q != '0) && (pending_q != '0) && (elapsed_q >= coal_timer_q);
  assign cpl_event = count_hit || timer_hit;

  // Track published records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_prod_seen_q <= '0;
      pending_q <= '0;
      elapsed_q <= '0;
    end else if (start_q) begin
      cq_prod_seen_q <= '0;
      pending_q <= '0;
      elapsed_q <= '0;
    end else begin
      cq_prod_seen_q <= status_i.cq_prod;
      if (cpl_event) begin
        pending_q <= COAL_PENDING_W'(step);
        elapsed_q <= '0;
      end else begin
        pending_q <= pending_next;
        if (pending_q == '0) begin
          elapsed_q <= '0;
        end else if (elapsed_q != '1) begin
          elapsed_q <= elapsed_q + 1'b1;
        end
      end
    end
  end

  // Detect the end of an abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_seen_q <= 1'b0;
    end else begin
      aborting_seen_q <= status_i.aborting || abort_q;
    end
  end

  assign abort_done = aborting_seen_q && !status_i.aborting && !abort_q;

  // Set causes over their clears, so a new cause wins
  always_comb begin
    int_set = '0;
    int_set[INT_CPL_BIT] = cpl_event;
    int_set[INT_ERR_BIT] = rec_error_i;
    int_set[INT_ABORT_DONE_BIT] = abort_done;
  end

  assign int_clear = write_int_status ? data[INT_W-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      coal_count_q <= COAL_COUNT_RESET;
      coal_timer_q <= '0;
      irq_q <= 1'b0;
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | int_set;
      if (write_int_enable) begin
        int_enable_q <= write_value[INT_W-1:0];
      end
      if (write_coal_count) begin
        coal_count_q <= write_value[COAL_COUNT_W-1:0];
      end
      if (write_coal_timer) begin
        coal_timer_q <= write_value[COAL_TIMER_W-1:0];
      end
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Hold enable low during the start pulse, so the job queue clears its indices first
  always_comb begin
    cfg_o = '0;
    cfg_o.enable = enable_q && !start_q;
    cfg_o.sq_base = {sq_base_hi_q, sq_base_lo_q, BASE_ALIGN_BITS'(0)};
    cfg_o.sq_log2_size = sq_log2_size_q;
    cfg_o.sq_prod = sq_prod_q;
    cfg_o.cq_base = {cq_base_hi_q, cq_base_lo_q, BASE_ALIGN_BITS'(0)};
    cfg_o.cq_log2_size = cq_log2_size_q;
    cfg_o.cq_cons = cq_cons_q;
    cfg_o.win_base = {win_base_hi_q, win_base_lo_q};
    cfg_o.win_limit = {win_limit_hi_q, win_limit_lo_q};
    cfg_o.weight = weight_q;
    cfg_o.quota = quota_q;
  end

  // Build the register view
  always_comb begin
    for (int unsigned word = 0; word < VIEW_WORDS; word++) begin
      view[word] = '0;
    end
    view[RING_SQ_BASE_LO[6:2]] = {sq_base_lo_q, BASE_ALIGN_BITS'(0)};
    view[RING_SQ_BASE_HI[6:2]] = 32'(sq_base_hi_q);
    view[RING_SQ_SIZE[6:2]] = 32'(sq_log2_size_q);
    view[RING_SQ_PROD[6:2]] = 32'(sq_prod_q);
    view[RING_SQ_CONS[6:2]] = 32'(status_i.sq_cons);
    view[RING_CQ_BASE_LO[6:2]] = {cq_base_lo_q, BASE_ALIGN_BITS'(0)};
    view[RING_CQ_BASE_HI[6:2]] = 32'(cq_base_hi_q);
    view[RING_CQ_SIZE[6:2]] = 32'(cq_log2_size_q);
    view[RING_CQ_PROD[6:2]] = 32'(status_i.cq_prod);
    view[RING_CQ_CONS[6:2]] = 32'(cq_cons_q);
    view[RING_WIN_BASE_LO[6:2]] = win_base_lo_q;
    view[RING_WIN_BASE_HI[6:2]] = 32'(win_base_hi_q);
    view[RING_WIN_LIMIT_LO[6:2]] = win_limit_lo_q;
    view[RING_WIN_LIMIT_HI[6:2]] = 32'(win_limit_hi_q);
    view[RING_WEIGHT[6:2]] = 32'(weight_q);
    view[RING_QUOTA[6:2]] = 32'(quota_q);
    view[RING_CTRL[6:2]][CTRL_ENABLE_BIT] = enable_q;
    view[RING_STATUS[6:2]][STATUS_ENABLED_BIT] = enable_q;
    view[RING_STATUS[6:2]][STATUS_BUSY_BIT] = status_i.busy;
    view[RING_STATUS[6:2]][STATUS_ABORTING_BIT] = status_i.aborting || abort_q;
    view[RING_STATUS[6:2]][STATUS_ERROR_BIT] = status_i.error;
    view[RING_STATUS[6:2]][STATUS_REFUSED_BIT] = refused_q;
    view[RING_ERR_INDEX[6:2]] = 32'(status_i.error_index);
    view[RING_INT_STATUS[6:2]] = 32'(int_status_q);
    view[RING_INT_ENABLE[6:2]] = 32'(int_enable_q);
    view[RING_COAL_COUNT[6:2]] = 32'(coal_count_q);
    view[RING_COAL_TIMER[6:2]] = 32'(coal_timer_q);
  end

  assign rd_data_o = view[rd_offset_i[6:2]];

  // Byte lanes of the read offset are decoded by the caller
  logic unused;
  assign unused = ^rd_offset_i[1:0];

`ifndef SYNTHESIS
  // Track CQ_CONS and the unconsumed records of the cycle before
  um_ring_idx_t cq_cons_past_q;
  um_ring_idx_t cq_unconsumed_q;
  um_ring_idx_t cq_cons_moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_cons_past_q  <= '0;
      cq_unconsumed_q <= '0;
    end else begin
      cq_cons_past_q  <= cq_cons_q;
      cq_unconsumed_q <= status_i.cq_prod - cq_cons_q;
    end
  end

  assign cq_cons_moved = cq_cons_q - cq_cons_past_q;
`endif

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(1)

  // Check pulses and enable rules
  `UM_ASSERT(StartPulse, start_o |=> !since_reset_q[1] || !start_o)
  `UM_ASSERT(AbortPulse, abort_o |=> !since_reset_q[1] || !abort_o)
  `UM_ASSERT(StartNotBusy, start_o |-> !status_i.aborting)
  `UM_ASSERT(EnableOnlyWhenIdle, since_reset_q[1] && $rose(enable_q) |-> $past(!ring_busy))
  `UM_ASSERT(StartWithEnable, start_o |-> enable_q && !cfg_o.enable)
  `UM_ASSERT(NoStartAndAbort, !(start_o && abort_o))
  `UM_ASSERT(SizeNonZero, sq_log2_size_q != '0 && cq_log2_size_q != '0)
  `UM_ASSERT(PublishedFitsStep, published == um_ring_idx_t'(step))
  `UM_ASSERT(IrqFollowsStatus, since_reset_q[1] |-> irq_o == $past(|(int_status_q & int_enable_q)))

  // Keep CQ_CONS between its last value and CQ_PROD unless an enable clears it
  `UM_ASSERT(CqConsWithinPublished, since_reset_q[1] && !$past(enable_accept)
                                    |-> cq_cons_moved <= cq_unconsumed_q)
  `UM_ASSERT(CqConsEnableClears, since_reset_q[1] && $past(enable_accept) |-> cq_cons_q == '0)

  // The job queue clears CQ_PROD at the end of the start pulse, so a CQ_CONS write in that
  // cycle would be checked against the CQ_PROD from before the enable. Writes commit at
  // least three cycles apart, so none can.
  `UM_ASSERT(NoCqConsWriteAtStart, !(write_cq_cons && start_q))

  `UM_COVER(EnableRefused, enable_refused)
  `UM_COVER(QuotaRefused, quota_refused)
  `UM_COVER(CqConsRefused, cq_cons_refused)
  `UM_COVER(CqConsAcceptedAcrossWrap, write_cq_cons && cq_prod_wrapped && cq_cons_in_range)
  `UM_COVER(ClearMeetsCause, |(int_clear & int_set))
  `UM_COVER(TimerEvent, timer_hit && !count_hit)

endmodule
