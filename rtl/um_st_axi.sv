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
  localparam int unsigned HALF_STRB = ST_REC_BYTES;
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(ST_BEAT_BYTES));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  logic                                  alive_q;

  // Ready jobs, in the order their last step was written
  logic                                  ready_push_ready;
  logic                                  ready_body_push;
  logic                                  ready_body_valid;
  logic                                  ready_body_pop;
  um_st_row_t                            ready_body_job;
  logic              [READY_COUNT_W-1:0] ready_body_count;
  logic                                  ready_load;
  um_st_row_t                            ready_next_job;
  /* verilator lint_off UNUSEDSIGNAL */
  um_st_job_t                            ready_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  ready_valid_q;
  um_st_row_t                            ready_job_q;
  um_st_head_t                           head_q;
  logic                                  ready_pop;

  // Output slots
  logic              [     ST_SLOTS-1:0] slot_busy_q;
  um_st_slot_entry_t [     ST_SLOTS-1:0] slots_q;
  logic                                  slot_avail;
  um_st_slot_t                           slot_free;

  // Job bursts
  logic                                  part_q;
  um_st_slot_t                           part_slot_q;
  logic                                  job_req;
  um_addr_t                              next_page;

  // Record bursts, in rec_req order
  um_st_rec_t        [ST_REC_BURSTS-1:0] rec_q;
  logic              [ST_REC_BURSTS-1:0] rec_b_q;
  logic              [ST_REC_BURSTS-1:0] rec_error_q;
  um_st_rec_ptr_t                        rec_in_ptr_q;
  um_st_rec_ptr_t                        rec_aw_ptr_q;
  um_st_rec_ptr_t                        rec_w_ptr_q;
  um_st_rec_ptr_t                        rec_out_ptr_q;
  um_st_rec_ptr_t                        rec_held;
  um_st_rec_ptr_t                        rec_open;
  um_st_rec_t                            rec_entry;
  // The AW side reads the address fields and W the data fields
  /* verilator lint_off UNUSEDSIGNAL */
  um_st_rec_t                            rec_aw;
  um_st_rec_t                            rec_w;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  rec_accept;
  logic                                  rec_req;
  logic                                  rec_b_found;
  logic              [ ST_REC_IDX_W-1:0] rec_b_idx;
  logic              [ ST_REC_IDX_W-1:0] rec_out_idx;
  logic                                  rec_head_b;
  logic                                  rec_report;

  // Write address
  logic              [      ISSUE_W-1:0] issued_q;
  logic                                  prefer_rec_q;
  logic                                  can_load;
  logic                                  load_rec;
  logic                                  load_job;
  logic                                  aw_load;
  um_st_aw_t                             aw_in;
  logic                                  aw_valid_q;
  um_st_aw_t                             aw_q;
  logic                                  aw_skid_valid_q;
  um_st_aw_t                             aw_skid_q;
  logic                                  aw_fire;

  // Write data
  logic                                  order_push_ready;
  logic                                  order_body_push;
  logic                                  order_body_valid;
  logic                                  order_body_pop;
  um_st_word_t                           order_body_word;
  logic              [ORDER_COUNT_W-1:0] order_body_count;
  logic                                  order_load;
  um_st_word_t                           order_word;
  logic                                  order_valid_q;
  um_st_word_t                           order_head_q;
  um_st_beats_t                          w_beat_q;
  logic              [              2:0] rec_beat;
  logic                                  w_in_valid;
  um_st_w_t                              w_in;
  logic                                  w_take;
  logic                                  w_end;
  logic                                  w_valid_q;
  um_st_w_t                              w_q;
  logic                                  w_skid_valid_q;
  um_st_w_t                              w_skid_q;
  logic                                  w_fire;

  // Write response
  logic                                  b_fire;
  logic                                  b_record;
  um_st_slot_t                           b_slot;
  logic                                  b_error;
  logic                                  fin_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Keep the head job in registers so that the AW stage reads no FIFO or
  // table by pointer
  um_fifo #(
      .WIDTH(ST_ROW_W),
      .DEPTH(ST_ROWS)
  ) u_ready_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ready_body_push),
      .push_ready_o(ready_push_ready),
      .push_data_i (stored_job_i),
      .pop_valid_o (ready_body_valid),
      .pop_ready_i (ready_body_pop),
      .pop_data_o  (ready_body_job),
      .count_o     (ready_body_count)
  );

  assign ready_load = !ready_valid_q || ready_pop;
  assign ready_body_pop = ready_load && ready_body_valid;
  assign ready_body_push = stored_valid_i && !(ready_load && !ready_body_valid);
  assign ready_next_job = ready_body_valid ? ready_body_job : stored_job_i;
  assign ready_next = jobs_i[ready_next_job];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_valid_q <= 1'b0;
    end else if (ready_load) begin
      ready_valid_q <= ready_body_valid || stored_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ready_load && (ready_body_valid || stored_valid_i)) begin
      ready_job_q <= ready_next_job;
      head_q.job <= ready_next.job;
      head_q.flags <= ready_next.flags;
      head_q.perm <= ready_next.pivoted ? ready_next.perm : '0;
      head_q.iterations <= ready_next.iterations;
      head_q.out_addr <= ready_next.out_addr;
      head_q.split <= ready_next.split;
      head_q.first_beats <= ready_next.first_beats;
      head_q.second_beats <= ready_next.second_beats;
    end
  end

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
  assign job_req   = ready_valid_q && (part_q || slot_avail);
  assign next_page = {head_q.out_addr[AXI_ADDR_W-1:12] + 1'b1, 12'd0};

  // Alternate between job and record bursts when both wait
  assign rec_req   = rec_aw_ptr_q != rec_in_ptr_q;
  assign can_load  = alive_q && !aw_skid_valid_q && (issued_q < ISSUE_W'(AXI_MAX_OUTSTANDING));
  assign load_rec  = can_load && rec_req && (!job_req || prefer_rec_q);
  assign load_job  = can_load && job_req && !load_rec;
  assign aw_load   = load_rec || load_job;
  assign ready_pop = load_job && (part_q || !head_q.split);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_rec_q <= 1'b0;
      part_q <= 1'b0;
      part_slot_q <= '0;
    end else if (load_rec) begin
      prefer_rec_q <= 1'b0;
    end else if (load_job) begin
      prefer_rec_q <= 1'b1;
      part_q <= !part_q && head_q.split;
      if (!part_q) begin
        part_slot_q <= slot_free;
      end
    end
  end

  // Build the AW. A record burst starts on the beat holding its first record.
  assign rec_aw = rec_q[rec_aw_ptr_q[ST_REC_IDX_W-1:0]];

  always_comb begin
    if (load_rec) begin
      aw_in.id   = ST_REC_ID_BASE | AXI_ID_W'(rec_aw.ring);
      aw_in.addr = {rec_aw.beat_addr, 5'd0};
      aw_in.len  = 8'(rec_aw.beats - 1'b1);
    end else if (part_q) begin
      aw_in.id   = AXI_ID_W'(part_slot_q);
      aw_in.addr = next_page;
      aw_in.len  = 8'(head_q.second_beats - 1'b1);
    end else begin
      aw_in.id   = AXI_ID_W'(slot_free);
      aw_in.addr = head_q.out_addr;
      aw_in.len  = 8'(head_q.first_beats - 1'b1);
    end
  end

  // Hold AW in an output register with a skid register behind it, so that
  // AWREADY reaches no logic but these two registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      aw_skid_valid_q <= 1'b0;
      aw_skid_q <= '0;
    end else if (!aw_valid_q || m_axi_awready_i) begin
      aw_valid_q <= aw_skid_valid_q || aw_load;
      aw_skid_valid_q <= 1'b0;
      if (aw_skid_valid_q) begin
        aw_q <= aw_skid_q;
      end else if (aw_load) begin
        aw_q <= aw_in;
      end
    end else if (aw_load) begin
      aw_skid_valid_q <= 1'b1;
      aw_skid_q <= aw_in;
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o = aw_q.id;
  assign m_axi_awaddr_o = aw_q.addr;
  assign m_axi_awlen_o = aw_q.len;
  assign m_axi_awsize_o = BEAT_SIZE;
  assign m_axi_awburst_o = BURST_INCR;
  assign m_axi_awcache_o = CACHE_MODIFIABLE;
  assign m_axi_awprot_o = 3'b000;
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;

  // Count transactions from AW load to B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= issued_q + ISSUE_W'(aw_load) - ISSUE_W'(b_fire);
    end
  end

  // Hand job transactions to the beat generator
  assign txn_valid_o = load_job;

  always_comb begin
    txn_o.job   = ready_job_q;
    txn_o.slot  = part_q ? part_slot_q : slot_free;
    txn_o.beats = part_q ? head_q.second_beats : head_q.first_beats;
    txn_o.first = !part_q;
    txn_o.last  = part_q || !head_q.split;
  end

  // Keep W in AW order, with the head of the order queue in a register
  always_comb begin
    order_word.record = load_rec;
    order_word.beats  = load_rec ? um_st_beats_t'(rec_aw.beats) : txn_o.beats;
  end

  um_fifo #(
      .WIDTH(WORD_BITS),
      .DEPTH(ST_TXN_DEPTH)
  ) u_order_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(order_body_push),
      .push_ready_o(order_push_ready),
      .push_data_i (order_word),
      .pop_valid_o (order_body_valid),
      .pop_ready_i (order_body_pop),
      .pop_data_o  (order_body_word),
      .count_o     (order_body_count)
  );

  assign order_load = !order_valid_q || w_end;
  assign order_body_pop = order_load && order_body_valid;
  assign order_body_push = aw_load && !(order_load && !order_body_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= 1'b0;
      order_head_q  <= '0;
    end else if (order_load) begin
      order_valid_q <= order_body_valid || aw_load;
      order_head_q  <= order_body_valid ? order_body_word : order_word;
    end
  end

  // Take the next beat from the record buffer or the beat generator
  assign rec_w = rec_q[rec_w_ptr_q[ST_REC_IDX_W-1:0]];
  assign rec_beat = w_beat_q[2:0];

  always_comb begin
    w_in.data = out_data_i;
    w_in.strb = '1;
    w_in.last = out_last_i;
    if (order_head_q.record) begin
      w_in.data = '0;
      w_in.strb = '0;
      for (int k = 0; k < ST_REC_BEATS; k++) begin
        if (rec_beat == 3'(k)) begin
          w_in.data = {rec_w.halves[2*k+1], rec_w.halves[2*k]};
          w_in.strb = {{HALF_STRB{rec_w.strobe[2*k+1]}}, {HALF_STRB{rec_w.strobe[2*k]}}};
        end
      end
      w_in.last = rec_beat == rec_w.beats - 1'b1;
    end
  end

  assign w_in_valid = order_valid_q && (order_head_q.record || out_valid_i);
  assign w_take = w_in_valid && !w_skid_valid_q;
  assign w_end = w_take && w_in.last;
  assign out_ready_o = w_take && !order_head_q.record;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_end) begin
      w_beat_q <= '0;
    end else if (w_take) begin
      w_beat_q <= w_beat_q + 1'b1;
    end
  end

  // Hold W in an output register with a skid register behind it. W of a
  // burst may start while its AW still waits, as AXI allows, because a
  // subordinate may hold AWREADY until it sees WVALID.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_skid_valid_q <= 1'b0;
    end else if (!w_valid_q || m_axi_wready_i) begin
      w_valid_q <= w_skid_valid_q || w_take;
      w_skid_valid_q <= 1'b0;
    end else if (w_take) begin
      w_skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!w_valid_q || m_axi_wready_i) begin
      if (w_skid_valid_q) begin
        w_q <= w_skid_q;
      end else if (w_take) begin
        w_q <= w_in;
      end
    end else if (w_take) begin
      w_skid_q <= w_in;
    end
  end

  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_wdata_o = w_q.data;
  assign m_axi_wstrb_o = w_q.strb;
  assign m_axi_wlast_o = w_q.last;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;

  // Lay out an accepted record burst on its beats, so that W only selects.
  // The strobes leave the other half of a shared beat untouched.
  always_comb begin
    rec_entry.ring = rec_req_i.ring;
    rec_entry.beat_addr = rec_req_i.addr[AXI_ADDR_W-1:5];
    rec_entry.beats = 3'(({1'b0, rec_req_i.count} + 5'(rec_req_i.addr[4]) + 5'd1) >> 1);
    for (int h = 0; h < ST_REC_HALVES; h++) begin
      rec_entry.strobe[h] = 1'b0;
      rec_entry.halves[h] = '0;
      if (rec_req_i.addr[4]) begin
        if ((h > 0) && (h <= REC_BURST_MAX) && (4'(h - 1) < rec_req_i.count)) begin
          rec_entry.strobe[h] = 1'b1;
          rec_entry.halves[h] = rec_req_i.records[h-1];
        end
      end else if ((h < REC_BURST_MAX) && (4'(h) < rec_req_i.count)) begin
        rec_entry.strobe[h] = 1'b1;
        rec_entry.halves[h] = rec_req_i.records[h];
      end
    end
  end

  // Accept up to four record bursts
  assign rec_held = rec_in_ptr_q - rec_out_ptr_q;
  assign rec_open = rec_aw_ptr_q - rec_out_ptr_q;
  // Count a burst as held through its rec_done cycle, so that no burst is
  // accepted in the same cycle as the report that frees its place
  assign rec_req_ready_o = alive_q
                        && ((rec_held + ST_REC_PTR_W'(rec_done_valid_o)) < ST_REC_PTR_W'(ST_REC_BURSTS));
  assign rec_accept = rec_req_valid_i && rec_req_ready_o;

  always_ff @(posedge clk_i) begin
    if (rec_accept) begin
      rec_q[rec_in_ptr_q[ST_REC_IDX_W-1:0]] <= rec_entry;
    end
  end

  // Take every B
  assign m_axi_bready_o = alive_q;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign b_record = m_axi_bid_i >= ST_REC_ID_BASE;
  assign b_slot = m_axi_bid_i[ST_SLOT_W-1:0];
  assign b_error = m_axi_bresp_i[1];
  assign fin_next = b_fire && !b_record && (slots_q[b_slot].parts == 2'd1);

  // Match a record B to the oldest burst of its ring still waiting, because
  // B responses keep their order only within one ID
  always_comb begin
    logic [ST_REC_IDX_W-1:0] idx;
    rec_b_found = 1'b0;
    rec_b_idx   = '0;
    for (int k = ST_REC_BURSTS - 1; k >= 0; k--) begin
      idx = rec_out_ptr_q[ST_REC_IDX_W-1:0] + ST_REC_IDX_W'(k);
      if ((ST_REC_PTR_W'(k) < rec_open) && !rec_b_q[idx]
          && (rec_q[idx].ring == m_axi_bid_i[RING_W-1:0])) begin
        rec_b_found = 1'b1;
        rec_b_idx   = idx;
      end
    end
  end

  // Report bursts in rec_req order, the oldest straight from its B. A burst
  // whose B came early waits in rec_b_q, and never goes out in the cycle of a
  // job report.
  assign rec_out_idx = rec_out_ptr_q[ST_REC_IDX_W-1:0];
  assign rec_head_b = b_fire && b_record && (rec_open != '0) && !rec_b_q[rec_out_idx]
                   && (rec_q[rec_out_idx].ring == m_axi_bid_i[RING_W-1:0]);
  assign rec_report = (rec_b_q[rec_out_idx] && !fin_next) || rec_head_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_in_ptr_q <= '0;
      rec_aw_ptr_q <= '0;
      rec_w_ptr_q <= '0;
      rec_out_ptr_q <= '0;
      rec_b_q <= '0;
      rec_error_q <= '0;
    end else begin
      if (rec_accept) begin
        rec_in_ptr_q <= rec_in_ptr_q + 1'b1;
      end
      if (load_rec) begin
        rec_aw_ptr_q <= rec_aw_ptr_q + 1'b1;
      end
      if (w_end && order_head_q.record) begin
        rec_w_ptr_q <= rec_w_ptr_q + 1'b1;
      end
      if (rec_report) begin
        rec_out_ptr_q <= rec_out_ptr_q + 1'b1;
        rec_b_q[rec_out_idx] <= 1'b0;
      end
      if (b_fire && b_record && rec_b_found && !rec_head_b) begin
        rec_b_q[rec_b_idx] <= 1'b1;
        rec_error_q[rec_b_idx] <= b_error;
      end
    end
  end

  // Track slots from the first AW to the last B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      if (load_job && !part_q) begin
        slot_busy_q[slot_free] <= 1'b1;
      end
      if (fin_next) begin
        slot_busy_q[b_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_job && !part_q) begin
      slots_q[slot_free].job <= head_q.job;
      slots_q[slot_free].flags <= head_q.flags;
      slots_q[slot_free].perm <= head_q.perm;
      slots_q[slot_free].iterations <= head_q.iterations;
      slots_q[slot_free].parts <= head_q.split ? 2'd2 : 2'd1;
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

  // Report the job after its last B. A failed job carries no flags,
  // permutation or iteration count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_o <= 1'b0;
      fin_o <= '0;
      rec_done_valid_o <= 1'b0;
      rec_done_o <= '0;
    end else begin
      fin_valid_o <= fin_next;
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
      rec_done_valid_o <= rec_report;
      if (rec_report) begin
        rec_done_o.ring  <= rec_q[rec_out_idx].ring;
        rec_done_o.error <= rec_head_b ? b_error : rec_error_q[rec_out_idx];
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

  // W may run ahead of AW by the bursts in both AW registers
  assign aw_beats = $signed(AHEAD_W'({1'b0, m_axi_awlen_o}) + AHEAD_W'(1));
  assign pending_beats = (aw_valid_q ? aw_beats : '0) + (aw_skid_valid_q ? $signed(
      AHEAD_W'({1'b0, aw_skid_q.len}) + AHEAD_W'(1)
  ) : '0);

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

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(1)

  `UM_ASSERT(axi_aw_stable,
             m_axi_awvalid_o && !m_axi_awready_i |=> !since_reset_q[1] || m_axi_awvalid_o && $stable
             ({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}))
  `UM_ASSERT(axi_w_stable,
             m_axi_wvalid_o && !m_axi_wready_i |=> !since_reset_q[1] || m_axi_wvalid_o && $stable
             ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}))
  `UM_ASSERT(axi_wlast_beat, w_in_valid |-> w_in.last == (w_beat_q == order_head_q.beats - 1'b1))
  `UM_ASSERT(axi_w_ahead, w_ahead_q <= pending_beats)
  `UM_ASSERT(
      axi_b_expected,
      m_axi_bvalid_i |-> (m_axi_bid_i < AXI_ID_W'(ST_WRITE_IDS)) && (id_open_q[m_axi_bid_i] != '0))
  `UM_ASSERT(axi_outstanding_max,
             (accepted_q <= issued_q) && (issued_q <= ISSUE_W'(AXI_MAX_OUTSTANDING)))
  `UM_ASSERT(axi_order_room, order_body_push |-> order_push_ready)
  `UM_ASSERT(axi_ready_room, ready_body_push |-> ready_push_ready)
  `UM_ASSERT(axi_flag_slot, flag_valid_i |-> slot_busy_q[flag_slot_i])
  `UM_ASSERT(axi_b_no_exokay, m_axi_bvalid_i |-> m_axi_bresp_i != AXI_RESP_EXOKAY)
  `UM_ASSERT(axi_rec_count,
             rec_req_valid_i |-> (rec_req_i.count != '0) && (rec_req_i.count <= 4'(REC_BURST_MAX)))
  `UM_ASSERT(axi_rec_hold,
             rec_req_valid_i && !rec_req_ready_o |=> !since_reset_q[1] || rec_req_valid_i && $stable
             (rec_req_i))
  `UM_ASSERT(
      axi_rec_pointers,
      (rec_held <= ST_REC_PTR_W'(ST_REC_BURSTS)) && (rec_open <= rec_held) && (um_st_rec_ptr_t'(rec_w_ptr_q - rec_out_ptr_q) <= rec_open))
  `UM_ASSERT(axi_rec_b_matched, b_fire && b_record |-> rec_b_found)
  `UM_ASSERT(axi_rec_head_b,
             b_fire && b_record |-> rec_head_b == (rec_b_found && (rec_b_idx == rec_out_idx)))
  `UM_ASSERT(axi_rec_w_after_aw, w_in_valid && order_head_q.record |-> rec_w_ptr_q != rec_aw_ptr_q)
  `UM_ASSERT(axi_ready_count,
             ISSUE_W'(ready_valid_q) + ISSUE_W'(ready_body_count) <= ISSUE_W'(ST_ROWS))
  `UM_ASSERT(axi_order_count, ISSUE_W'(order_valid_q) + ISSUE_W'(order_body_count) <= issued_q)
  `UM_ASSERT(
      axi_burst_page,
      m_axi_awvalid_o |-> ({1'b0, m_axi_awaddr_o[11:5]} + {1'b0, m_axi_awlen_o}) < 9'(ST_PAGE_BEATS))
  `UM_ASSERT(axi_w_strb_some, m_axi_wvalid_o |-> m_axi_wstrb_o != '0)
  `UM_ASSERT_KNOWN(axi_awvalid_known, m_axi_awvalid_o)
  `UM_ASSERT_KNOWN(axi_wvalid_known, m_axi_wvalid_o)
  `UM_ASSERT_KNOWN(axi_bready_known, m_axi_bready_o)
  `UM_ASSERT_KNOWN(axi_rec_ready_known, rec_req_ready_o)
`endif

endmodule
