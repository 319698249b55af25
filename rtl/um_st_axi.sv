// Store unit AXI writes

module um_st_axi
  import um_pkg::*;
  import um_st_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager, write channels
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,

    // Buffered jobs
    input  logic                      stored_valid_i,
    input  um_st_row_t                stored_job_i,
    // Only the address and completion fields of the shared table are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  um_st_job_t  [ST_ROWS-1:0] jobs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      txn_valid_o,
    output um_st_txn_t                txn_o,
    input  logic                      out_valid_i,
    output logic                      out_ready_o,
    input  um_beat_t                  out_data_i,
    input  logic                      out_last_i,
    input  logic                      flag_valid_i,
    input  um_st_slot_t               flag_slot_i,
    input  um_flags_t                 flag_i,

    // Job outcome
    output logic        fin_valid_o,
    output um_job_fin_t fin_o,

    // Completion records
    input  logic         rec_req_valid_i,
    output logic         rec_req_ready_o,
    input  um_rec_req_t  rec_req_i,
    output logic         rec_done_valid_o,
    output um_rec_done_t rec_done_o
);

  `include "um_assert.svh"

  localparam int unsigned ISSUE_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int unsigned READY_COUNT_W = $clog2(ST_ROWS + 1);
  localparam int unsigned ORDER_COUNT_W = $clog2(ST_TXN_DEPTH + 1);
  localparam int unsigned WORD_BITS = $bits(um_st_word_t);
  localparam int unsigned AHEAD_W = 12;
  localparam int unsigned REC_BITS = 8 * ST_REC_BYTES;
  localparam int unsigned HALF_STRB = ST_REC_BYTES;
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(ST_BEAT_BYTES));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  logic                                  alive_q;

  // Ready jobs, in the order their last step was written
  logic                                  ready_valid;
  logic                                  ready_pop;
  um_st_row_t                            ready_job;
  logic                                  ready_push_ready;
  logic              [READY_COUNT_W-1:0] ready_count;
  /* verilator lint_off UNUSEDSIGNAL */
  um_st_job_t                            head;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output slots
  logic              [     ST_SLOTS-1:0] slot_busy_q;
  um_st_slot_entry_t [     ST_SLOTS-1:0] slots_q;
  logic                                  slot_avail;
  um_st_slot_t                           slot_free;

  // Job bursts
  logic                                  part_q;
  um_st_slot_t                           part_slot_q;
  logic                                  job_req;

  // Record buffer
  logic                                  rec_valid_q;
  logic                                  rec_aw_q;
  um_rec_req_t                           rec_q;
  um_st_beats_t                          rec_beats;
  logic                                  rec_req;

  // Write address
  logic                                  awvalid_q;
  um_axi_id_t                            awid_q;
  um_addr_t                              awaddr_q;
  logic              [              7:0] awlen_q;
  logic              [      ISSUE_W-1:0] issued_q;
  logic                                  prefer_rec_q;
  logic                                  aw_free;
  logic                                  can_load;
  logic                                  load_rec;
  logic                                  load_job;
  logic                                  aw_fire;

  // Write data
  logic                                  order_push_ready;
  logic                                  order_valid;
  um_st_word_t                           order_head;
  um_st_word_t                           order_word;
  logic              [ORDER_COUNT_W-1:0] order_count;
  um_st_beats_t                          w_beat_q;
  logic              [              3:0] rec_lo;
  logic              [              3:0] rec_hi;
  logic                                  rec_lo_valid;
  logic                                  rec_hi_valid;
  um_beat_t                              rec_data;
  logic              [   AXI_STRB_W-1:0] rec_strb;
  logic                                  w_fire;
  logic                                  w_end;

  // Write response
  logic                                  b_fire;
  logic                                  b_record;
  um_st_slot_t                           b_slot;
  logic                                  b_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  um_fifo #(
      .WIDTH(ST_ROW_W),
      .DEPTH(ST_ROWS)
  ) u_ready_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(stored_valid_i),
      .push_ready_o(ready_push_ready),
      .push_data_i (stored_job_i),
      .pop_valid_o (ready_valid),
      .pop_ready_i (ready_pop),
      .pop_data_o  (ready_job),
      .count_o     (ready_count)
  );

  assign head = jobs_i[ready_job];

  // Pick the lowest free slot
  always_comb begin
    slot_avail = 1'b0;
    slot_free  = '0;
    for (int s = ST_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        slot_avail = 1'b1;
        slot_free  = ST_SLOT_W'(s);
      end
    end
  end

  // Send a job's one or two bursts
  assign job_req   = ready_valid && (part_q || slot_avail);

  // Count record beats, two records a beat
  assign rec_beats = ST_BEATS_W'(({1'b0, rec_q.count} + 5'(rec_q.addr[4]) + 5'd1) >> 1);
  assign rec_req   = rec_valid_q && !rec_aw_q;

  // Alternate between job and record bursts when both wait
  assign aw_free   = !awvalid_q || m_axi_awready_i;
  assign can_load  = alive_q && aw_free && (issued_q < ISSUE_W'(AXI_MAX_OUTSTANDING));
  assign load_rec  = can_load && rec_req && (!job_req || prefer_rec_q);
  assign load_job  = can_load && job_req && !load_rec;
  assign aw_fire   = m_axi_awvalid_o && m_axi_awready_i;
  assign ready_pop = load_job && (part_q || !head.split);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
      awid_q <= '0;
      awaddr_q <= '0;
      awlen_q <= '0;
      prefer_rec_q <= 1'b0;
      part_q <= 1'b0;
      part_slot_q <= '0;
    end else begin
      // A record burst starts on the beat holding its first record, and the
      // strobes leave the other half of a shared beat untouched.
      if (load_rec) begin
        awvalid_q <= 1'b1;
        awid_q <= ST_REC_ID_BASE | AXI_ID_W'(rec_q.ring);
        awaddr_q <= {rec_q.addr[AXI_ADDR_W-1:5], 5'd0};
        awlen_q <= 8'(rec_beats - 1'b1);
        prefer_rec_q <= 1'b0;
      end else if (load_job) begin
        awvalid_q <= 1'b1;
        prefer_rec_q <= 1'b1;
        if (part_q) begin
          awid_q   <= AXI_ID_W'(part_slot_q);
          awaddr_q <= {head.out_addr[AXI_ADDR_W-1:12] + 1'b1, 12'd0};
          awlen_q  <= 8'(head.second_beats - 1'b1);
          part_q   <= 1'b0;
        end else begin
          awid_q <= AXI_ID_W'(slot_free);
          awaddr_q <= head.out_addr;
          awlen_q <= 8'(head.first_beats - 1'b1);
          part_q <= head.split;
          part_slot_q <= slot_free;
        end
      end else if (aw_fire) begin
        awvalid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awvalid_o = awvalid_q;
  assign m_axi_awid_o = awid_q;
  assign m_axi_awaddr_o = awaddr_q;
  assign m_axi_awlen_o = awlen_q;
  assign m_axi_awsize_o = BEAT_SIZE;
  assign m_axi_awburst_o = BURST_INCR;
  assign m_axi_awcache_o = CACHE_MODIFIABLE;
  assign m_axi_awprot_o = 3'b000;

  // Count transactions from AW load to B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= issued_q + ISSUE_W'(load_rec || load_job) - ISSUE_W'(b_fire);
    end
  end

  // Hand job transactions to the beat generator
  assign txn_valid_o = load_job;

  always_comb begin
    txn_o.job   = ready_job;
    txn_o.slot  = part_q ? part_slot_q : slot_free;
    txn_o.beats = part_q ? head.second_beats : head.first_beats;
    txn_o.first = !part_q;
    txn_o.last  = part_q || !head.split;
  end

  // Keep W in AW order
  always_comb begin
    order_word.record = load_rec;
    order_word.beats  = load_rec ? rec_beats : txn_o.beats;
  end

  um_fifo #(
      .WIDTH(WORD_BITS),
      .DEPTH(ST_TXN_DEPTH)
  ) u_order_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(load_rec || load_job),
      .push_ready_o(order_push_ready),
      .push_data_i (order_word),
      .pop_valid_o (order_valid),
      .pop_ready_i (w_end),
      .pop_data_o  (order_head),
      .count_o     (order_count)
  );

  // Place records on their half beats
  assign rec_lo = {w_beat_q[2:0], 1'b0} - 4'(rec_q.addr[4]);
  assign rec_hi = {w_beat_q[2:0], 1'b1} - 4'(rec_q.addr[4]);
  assign rec_lo_valid = rec_lo < rec_q.count;
  assign rec_hi_valid = rec_hi < rec_q.count;

  always_comb begin
    rec_data = '0;
    if (rec_lo_valid) begin
      rec_data[REC_BITS-1:0] = rec_q.records[rec_lo[2:0]];
    end
    if (rec_hi_valid) begin
      rec_data[2*REC_BITS-1:REC_BITS] = rec_q.records[rec_hi[2:0]];
    end
    rec_strb = {{HALF_STRB{rec_hi_valid}}, {HALF_STRB{rec_lo_valid}}};
  end

  // Send W from the record buffer or the job queue. W of a burst may start
  // while its AW is still waiting, as AXI allows, because a subordinate may
  // hold AWREADY until it sees WVALID.
  assign m_axi_wvalid_o = order_valid && (order_head.record || out_valid_i);
  assign m_axi_wdata_o = order_head.record ? rec_data : out_data_i;
  assign m_axi_wstrb_o = !m_axi_wvalid_o ? '0 : order_head.record ? rec_strb : '1;
  assign m_axi_wlast_o = m_axi_wvalid_o
                      && (order_head.record ? (w_beat_q == order_head.beats - 1'b1) : out_last_i);
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign w_end = w_fire && m_axi_wlast_o;
  assign out_ready_o = w_fire && !order_head.record;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_end) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= w_beat_q + 1'b1;
    end
  end

  // Hold one record burst until its last beat is sent
  assign rec_req_ready_o = alive_q && !rec_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_aw_q <= 1'b0;
    end else if (rec_req_valid_i && rec_req_ready_o) begin
      rec_valid_q <= 1'b1;
      rec_aw_q <= 1'b0;
    end else begin
      if (load_rec) begin
        rec_aw_q <= 1'b1;
      end
      if (w_end && order_head.record) begin
        rec_valid_q <= 1'b0;
        rec_aw_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_req_valid_i && rec_req_ready_o) begin
      rec_q <= rec_req_i;
    end
  end

  // Take every B
  assign m_axi_bready_o = alive_q;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign b_record = m_axi_bid_i >= ST_REC_ID_BASE;
  assign b_slot = m_axi_bid_i[ST_SLOT_W-1:0];
  assign b_error = m_axi_bresp_i[1];

  // Track slots from the first AW to the last B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      if (load_job && !part_q) begin
        slot_busy_q[slot_free] <= 1'b1;
      end
      if (b_fire && !b_record && (slots_q[b_slot].parts == 2'd1)) begin
        slot_busy_q[b_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_job && !part_q) begin
      slots_q[slot_free].job <= head.job;
      slots_q[slot_free].flags <= head.flags;
      slots_q[slot_free].perm <= head.pivoted ? head.perm : '0;
      slots_q[slot_free].iterations <= head.iterations;
      slots_q[slot_free].parts <= head.split ? 2'd2 : 2'd1;
      slots_q[slot_free].error <= 1'b0;
    end
    if (flag_valid_i) begin
      slots_q[flag_slot_i].flags <= slots_q[flag_slot_i].flags | flag_i;
    end
    if (b_fire && !b_record) begin
      slots_q[b_slot].parts <= slots_q[b_slot].parts - 1'b1;
      slots_q[b_slot].error <= slots_q[b_slot].error || b_error;
    end
  end

  // Report the job after its last B, and each record burst after its B.
  // A failed job carries no flags, permutation or iteration count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_o <= 1'b0;
      fin_o <= '0;
      rec_done_valid_o <= 1'b0;
      rec_done_o <= '0;
    end else begin
      fin_valid_o <= b_fire && !b_record && (slots_q[b_slot].parts == 2'd1);
      if (b_fire && !b_record) begin
        fin_o <= '0;
        fin_o.job <= slots_q[b_slot].job;
        if (slots_q[b_slot].error || b_error) begin
          fin_o.status <= ST_WRITE_ERROR;
        end else begin
          fin_o.status <= ST_OK;
          fin_o.flags <= slots_q[b_slot].flags;
          fin_o.perm <= slots_q[b_slot].perm;
          fin_o.iterations <= slots_q[b_slot].iterations;
        end
      end
      rec_done_valid_o <= b_fire && b_record;
      if (b_fire && b_record) begin
        rec_done_o.ring  <= m_axi_bid_i[RING_W-1:0];
        rec_done_o.error <= b_error;
      end
    end
  end

`ifndef SYNTHESIS
  // Protocol bookkeeping for the assertions below
  logic        [ST_WRITE_IDS-1:0][ISSUE_W-1:0] id_open_q;
  logic        [     ISSUE_W-1:0]              accepted_q;
  logic signed [     AHEAD_W-1:0]              w_ahead_q;
  logic signed [     AHEAD_W-1:0]              aw_beats;
  logic signed [     AHEAD_W-1:0]              pending_beats;

  assign aw_beats = $signed(AHEAD_W'({1'b0, m_axi_awlen_o}) + AHEAD_W'(1));
  assign pending_beats = m_axi_awvalid_o ? aw_beats : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_open_q  <= '0;
      accepted_q <= '0;
      w_ahead_q  <= '0;
    end else begin
      for (int i = 0; i < ST_WRITE_IDS; i++) begin
        id_open_q[i] <= id_open_q[i]
                      + ISSUE_W'(aw_fire && (m_axi_awid_o == AXI_ID_W'(i)))
                      - ISSUE_W'(b_fire && (m_axi_bid_i == AXI_ID_W'(i)));
      end
      accepted_q <= accepted_q + ISSUE_W'(aw_fire) - ISSUE_W'(b_fire);
      w_ahead_q  <= w_ahead_q + AHEAD_W'(w_fire) - (aw_fire ? aw_beats : '0);
    end
  end

  `UM_ASSERT(axi_aw_stable, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                            ({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}))
  `UM_ASSERT(axi_w_stable, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                           ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}))
  `UM_ASSERT(axi_wlast_beat,
             m_axi_wvalid_o |-> m_axi_wlast_o == (w_beat_q == order_head.beats - 1'b1))
  `UM_ASSERT(axi_w_ahead, w_ahead_q <= pending_beats)
  `UM_ASSERT(
      axi_b_expected,
      m_axi_bvalid_i |-> (m_axi_bid_i < AXI_ID_W'(ST_WRITE_IDS)) && (id_open_q[m_axi_bid_i] != '0))
  `UM_ASSERT(axi_outstanding_max,
             (accepted_q <= issued_q) && (issued_q <= ISSUE_W'(AXI_MAX_OUTSTANDING)))
  `UM_ASSERT(axi_order_room, (load_rec || load_job) |-> order_push_ready)
  `UM_ASSERT(axi_order_count, order_count <= ORDER_COUNT_W'(issued_q))
  `UM_ASSERT(axi_ready_room, stored_valid_i |-> ready_push_ready)
  `UM_ASSERT(axi_ready_count, ready_count <= READY_COUNT_W'(ST_ROWS))
  `UM_ASSERT(axi_flag_slot, flag_valid_i |-> slot_busy_q[flag_slot_i])
  `UM_ASSERT(axi_b_no_exokay, m_axi_bvalid_i |-> m_axi_bresp_i != AXI_RESP_EXOKAY)
  `UM_ASSERT(axi_rec_count,
             rec_valid_q |-> (rec_q.count != '0) && (rec_q.count <= 4'(REC_BURST_MAX)))
  `UM_ASSERT(axi_rec_hold, rec_req_valid_i && !rec_req_ready_o |=> rec_req_valid_i && $stable
                           (rec_req_i))
  `UM_ASSERT(
      axi_burst_page,
      m_axi_awvalid_o |-> ({1'b0, m_axi_awaddr_o[11:5]} + {1'b0, m_axi_awlen_o}) < 9'(ST_PAGE_BEATS))
  `UM_ASSERT_KNOWN(axi_awvalid_known, m_axi_awvalid_o)
  `UM_ASSERT_KNOWN(axi_wvalid_known, m_axi_wvalid_o)
  `UM_ASSERT_KNOWN(axi_bready_known, m_axi_bready_o)
`endif

endmodule
