// Job queue completion records

module um_jobq_rec
  import um_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input um_ring_cfg_t [NUM_RINGS-1:0] ring_cfg_i,
    input logic         [NUM_RINGS-1:0] ring_start_i,
    input logic         [ RING_IDX_W:0] cq_size_i   [NUM_RINGS],
    input logic         [ RING_IDX_W:0] cq_mask_i   [NUM_RINGS],
    input um_ring_idx_t [NUM_RINGS-1:0] sq_cons_i,

    // Order queue and tag writes on arrival
    input logic              alloc_valid_i,
    input um_ring_t          alloc_ring_i,
    input um_job_id_t        alloc_job_i,
    input logic       [31:0] alloc_tag_i,

    // Job table access
    input  logic       [JOB_ENTRIES-1:0] used_i,
    input  logic       [JOB_ENTRIES-1:0] done_i,
    output um_job_id_t                   read_job_o,
    input  um_status_e                   read_status_i,
    input  um_flags_t                    read_flags_i,
    input  um_perm_t                     read_perm_i,
    input  um_iter_t                     read_iterations_i,
    output logic                         in_record_set_o,
    output um_job_id_t                   in_record_job_o,
    output logic       [JOB_ENTRIES-1:0] in_record_clear_o,
    output logic       [JOB_ENTRIES-1:0] retire_set_o,

    // Record bursts
    output logic         rec_req_valid_o,
    input  logic         rec_req_ready_i,
    output um_rec_req_t  rec_req_o,
    input  logic         rec_done_valid_i,
    input  um_rec_done_t rec_done_i,

    // Ring state
    output logic         [NUM_RINGS-1:0] ring_error_o,
    output um_ring_idx_t [NUM_RINGS-1:0] cq_prod_o,
    output um_ring_idx_t [NUM_RINGS-1:0] error_index_o,
    output um_ring_idx_t [NUM_RINGS-1:0] issue_ptr_o,
    output um_ring_idx_t [NUM_RINGS-1:0] in_flight_o,
    output logic         [NUM_RINGS-1:0] rec_busy_o,
    output logic         [NUM_RINGS-1:0] rec_error_o
);

  `include "um_assert.svh"

  localparam int unsigned REC_OUTSTANDING = 4;
  localparam int unsigned FLIGHT_W = $clog2(REC_OUTSTANDING * REC_BURST_MAX + 1);
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned SLOT_W = $clog2(REC_BURST_MAX);
  localparam int unsigned POS_W = JOB_ID_W;
  localparam int unsigned OQ_ADDR_W = RING_W + POS_W;
  localparam int unsigned SIZE_W = RING_IDX_W + 1;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [FLIGHT_W-1:0] flight_t;

  typedef struct packed {
    um_ring_t                       ring;
    count_t                         count;
    um_job_id_t [REC_BURST_MAX-1:0] jobs;
  } burst_t;

  typedef enum logic [1:0] {
    A_IDLE,
    A_COLLECT,
    A_REQ,
    A_SETTLE
  } asm_state_e;

  // Ring pointers and error state
  um_ring_idx_t [    NUM_RINGS-1:0] issue_ptr_q;
  um_ring_idx_t [    NUM_RINGS-1:0] cq_prod_q;
  um_ring_idx_t [    NUM_RINGS-1:0] error_index_q;
  flight_t      [    NUM_RINGS-1:0] in_flight_q;
  logic         [    NUM_RINGS-1:0] error_q;
  logic         [    NUM_RINGS-1:0] rec_error_q;
  logic         [    NUM_RINGS-1:0] hint_valid_q;
  um_job_id_t   [    NUM_RINGS-1:0] hint_job_q;
  count_t       [    NUM_RINGS-1:0] limit;
  um_addr_t     [    NUM_RINGS-1:0] addr_q;

  // Assembler state
  asm_state_e                       state_q;
  um_ring_t                         cur_q;
  um_ring_t                         rr_q;
  um_ring_idx_t                     next_pos_q;
  count_t                           issued_q;
  count_t                           taken_q;
  count_t                           cur_limit_q;
  logic                             stop_q;
  logic                             p1_valid_q;
  logic                             p2_valid_q;
  logic         [       SLOT_W-1:0] p2_slot_q;
  um_status_e                       p2_status_q;
  um_flags_t                        p2_flags_q;
  um_perm_t                         p2_perm_q;
  um_iter_t                         p2_iter_q;
  um_job_id_t   [REC_BURST_MAX-1:0] list_q;
  um_addr_t                         burst_addr_q;
  um_record_t   [REC_BURST_MAX-1:0] records_q;

  // Register the burst reports before they reach the pointer adders
  logic                             done_valid_q;
  um_rec_done_t                     done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
    end else begin
      done_valid_q <= rec_done_valid_i;
      done_q <= rec_done_i;
    end
  end

  // Keep up to four bursts of any rings in flight, because a write round trip of about
  // 100 cycles would otherwise hold the records below one every 12 cycles. The store
  // unit reports the bursts in the order it accepted them.
  logic         fifo_push;
  logic         fifo_pop;
  logic         fifo_ready;
  logic         fifo_valid;
  burst_t       fifo_data;
  logic   [2:0] fifo_count;
  burst_t       push_burst;

  assign push_burst.ring = cur_q;
  assign push_burst.count = taken_q;
  assign push_burst.jobs = list_q;
  assign fifo_push = (state_q == A_REQ) && rec_req_ready_i;
  assign fifo_pop = done_valid_q;

  um_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(REC_OUTSTANDING)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fifo_push),
      .push_ready_o(fifo_ready),
      .push_data_i (push_burst),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (fifo_pop),
      .pop_data_o  (fifo_data),
      .count_o     (fifo_count)
  );

  // Order queue and tags
  logic                       oq_read;
  logic       [OQ_ADDR_W-1:0] oq_read_addr;
  um_job_id_t                 oq_job;
  logic                       tag_read;
  logic       [         31:0] tag_data;

  um_ram_1r1w #(
      .WIDTH(JOB_ID_W),
      .DEPTH(NUM_RINGS * JOB_ENTRIES)
  ) u_order (
      .clk_i    (clk_i),
      .rd_en_i  (oq_read),
      .rd_addr_i(oq_read_addr),
      .rd_data_o(oq_job),
      .wr_en_i  (alloc_valid_i),
      .wr_addr_i({alloc_ring_i, sq_cons_i[alloc_ring_i][POS_W-1:0]}),
      .wr_data_i(alloc_job_i)
  );

  um_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(JOB_ENTRIES)
  ) u_tag (
      .clk_i    (clk_i),
      .rd_en_i  (tag_read),
      .rd_addr_i(oq_job),
      .rd_data_o(tag_data),
      .wr_en_i  (alloc_valid_i),
      .wr_addr_i(alloc_job_i),
      .wr_data_i(alloc_tag_i)
  );

  // Precompute the three burst bounds and the address per ring, each bound already
  // limited to a burst. Their minimum is taken when a ring is chosen.
  count_t   [NUM_RINGS-1:0]             space_q;
  count_t   [NUM_RINGS-1:0]             wrap_q;
  count_t   [NUM_RINGS-1:0]             room_q;

  // Address the slot of each ring
  um_addr_t [NUM_RINGS-1:0]             cq_base;
  logic     [NUM_RINGS-1:0][SIZE_W-1:0] cq_slot;
  um_addr_t [NUM_RINGS-1:0]             cq_addr;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      cq_base[r] = ring_cfg_i[r].cq_base;
      cq_slot[r] = SIZE_W'(issue_ptr_q[r]) & cq_mask_i[r];
    end
  end

  um_jobq_slot_addr #(
      .SLOT_SHIFT(4)
  ) u_cq_addr (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .base_i(cq_base),
      .slot_i(cq_slot),
      .addr_o(cq_addr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_q <= '0;
      wrap_q  <= '0;
      room_q  <= '0;
      addr_q  <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic [SIZE_W-1:0] size;
        logic [SIZE_W-1:0] used;
        logic [SIZE_W-1:0] slot;
        logic [SIZE_W-1:0] space;
        logic [SIZE_W-1:0] wrap;
        logic [       7:0] low;
        logic [       8:0] room;
        size  = cq_size_i[r];
        used  = SIZE_W'(um_ring_idx_t'(issue_ptr_q[r] - ring_cfg_i[r].cq_cons));
        slot  = cq_slot[r];
        space = (used > size) ? '0 : size - used;
        wrap  = size - slot;
        low   = ring_cfg_i[r].cq_base[11:4] + slot[7:0];
        room  = 9'd256 - 9'(low);
        space_q[r] <= (space > SIZE_W'(REC_BURST_MAX)) ? count_t'(REC_BURST_MAX) : count_t'(space);
        wrap_q[r]  <= (wrap > SIZE_W'(REC_BURST_MAX)) ? count_t'(REC_BURST_MAX) : count_t'(wrap);
        room_q[r]  <= (room > 9'(REC_BURST_MAX)) ? count_t'(REC_BURST_MAX) : count_t'(room);
        addr_q[r]  <= cq_addr[r];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      limit[r] = space_q[r];
      if (wrap_q[r] < limit[r]) limit[r] = wrap_q[r];
      if (room_q[r] < limit[r]) limit[r] = room_q[r];
    end
  end

  // Choose a ring with a finished head, round robin
  logic     [NUM_RINGS-1:0] candidate;
  logic                     pick_valid;
  um_ring_t                 pick;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      // A ring starts only while idle, with nothing left to publish, so the start
      // pulse needs no term here
      candidate[r] = !error_q[r] && (issue_ptr_q[r] != sq_cons_i[r])
                     && (limit[r] != '0) && fifo_ready
                     && (!hint_valid_q[r] || done_i[hint_job_q[r]]);
    end
    pick_valid = |candidate;
    pick = rr_q;
    for (int k = NUM_RINGS - 1; k >= 0; k--) begin
      if (candidate[2'(rr_q+2'(k))]) begin
        pick = 2'(rr_q + 2'(k));
      end
    end
  end

  // Collect finished jobs in ring order
  logic take;
  logic miss;
  logic issue;
  logic collect_end;
  logic abandon;

  assign abandon = (state_q == A_COLLECT) && error_q[cur_q];
  assign take = (state_q == A_COLLECT) && p1_valid_q && !stop_q && !error_q[cur_q]
                && used_i[oq_job] && done_i[oq_job];
  assign miss = (state_q == A_COLLECT) && p1_valid_q && !stop_q && !take;
  // Issue without waiting for this cycle's miss, which comes late from the order queue
  // and the table. A read issued in the miss cycle finds stop_q set and is dropped.
  assign issue = (state_q == A_COLLECT) && !stop_q && !error_q[cur_q]
                 && (issued_q < cur_limit_q) && (next_pos_q != sq_cons_i[cur_q]);
  assign collect_end = (state_q == A_COLLECT) && !issue && (!p1_valid_q || stop_q || miss)
                       && !take && !p2_valid_q;

  assign oq_read = issue;
  assign oq_read_addr = {cur_q, next_pos_q[POS_W-1:0]};
  assign tag_read = take;
  assign read_job_o = oq_job;
  assign in_record_set_o = take;
  assign in_record_job_o = oq_job;

  always_comb begin
    in_record_clear_o = '0;
    if (abandon) begin
      for (int k = 0; k < REC_BURST_MAX; k++) begin
        if (count_t'(k) < taken_q) begin
          in_record_clear_o[list_q[k]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= A_IDLE;
      cur_q <= '0;
      rr_q <= '0;
      next_pos_q <= '0;
      issued_q <= '0;
      taken_q <= '0;
      cur_limit_q <= '0;
      stop_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p2_slot_q <= '0;
      hint_valid_q <= '0;
      hint_job_q <= '0;
      burst_addr_q <= '0;
    end else begin
      p1_valid_q <= issue;
      p2_valid_q <= take;
      unique case (state_q)
        A_IDLE: begin
          if (pick_valid) begin
            state_q <= A_COLLECT;
            cur_q <= pick;
            next_pos_q <= issue_ptr_q[pick];
            issued_q <= '0;
            taken_q <= '0;
            cur_limit_q <= limit[pick];
            stop_q <= 1'b0;
            burst_addr_q <= addr_q[pick];
            hint_valid_q[pick] <= 1'b0;
          end
        end
        A_COLLECT: begin
          if (issue) begin
            next_pos_q <= next_pos_q + 1'b1;
            issued_q   <= issued_q + 1'b1;
          end
          if (take) begin
            taken_q   <= taken_q + 1'b1;
            p2_slot_q <= SLOT_W'(taken_q);
          end
          // Remember a head that is not finished so the ring is not polled again
          if (miss) begin
            stop_q <= 1'b1;
            if (taken_q == '0) begin
              hint_valid_q[cur_q] <= 1'b1;
              hint_job_q[cur_q]   <= oq_job;
            end
          end
          if (abandon) begin
            state_q <= A_SETTLE;
            p1_valid_q <= 1'b0;
            p2_valid_q <= 1'b0;
          end else if (collect_end) begin
            state_q <= (taken_q != '0) ? A_REQ : A_SETTLE;
            rr_q <= cur_q + 1'b1;
          end
        end
        A_REQ: begin
          if (rec_req_ready_i) begin
            state_q <= A_SETTLE;
          end
        end
        // Wait one cycle so the burst limits see the new issue pointer
        default: begin
          state_q <= A_IDLE;
        end
      endcase
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_start_i[r]) begin
          hint_valid_q[r] <= 1'b0;
        end
      end
    end
  end

  // Keep the list and records of the burst
  always_ff @(posedge clk_i) begin
    if ((state_q == A_IDLE) && pick_valid) begin
      records_q <= '0;
    end
    if (take) begin
      list_q[taken_q[SLOT_W-1:0]] <= oq_job;
      p2_status_q <= read_status_i;
      p2_flags_q <= read_flags_i;
      p2_perm_q <= read_perm_i;
      p2_iter_q <= read_iterations_i;
    end
    // Clear outcome fields of failed jobs and the tag of an unread descriptor
    if (p2_valid_q) begin
      records_q[p2_slot_q] <= '0;
      records_q[p2_slot_q].tag <= (p2_status_q == ST_DESC_ERROR) ? '0 : tag_data;
      records_q[p2_slot_q].index <= issue_ptr_q[cur_q] + RING_IDX_W'(p2_slot_q);
      records_q[p2_slot_q].status <= p2_status_q;
      if (p2_status_q == ST_OK) begin
        records_q[p2_slot_q].flags <= p2_flags_q;
        records_q[p2_slot_q].perm <= p2_perm_q;
        records_q[p2_slot_q].iterations <= p2_iter_q;
      end
    end
  end

  assign rec_req_valid_o = (state_q == A_REQ);
  assign rec_req_o.ring = cur_q;
  assign rec_req_o.addr = burst_addr_q;
  assign rec_req_o.count = taken_q;
  assign rec_req_o.records = records_q;

  // Free the jobs of a returned burst
  burst_t done_burst;

  assign done_burst = fifo_data;

  always_comb begin
    retire_set_o = '0;
    if (done_valid_q) begin
      for (int k = 0; k < REC_BURST_MAX; k++) begin
        if (count_t'(k) < done_burst.count) begin
          retire_set_o[done_burst.jobs[k]] = 1'b1;
        end
      end
    end
  end

  // Advance pointers and latch record-write errors. The sums are formed from
  // registers, and the handshakes of this cycle only select among them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ptr_q <= '0;
      cq_prod_q <= '0;
      error_index_q <= '0;
      in_flight_q <= '0;
      error_q <= '0;
      rec_error_q <= '0;
    end else begin
      rec_error_q <= '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic         pushed;
        logic         returned;
        um_ring_idx_t added;
        um_ring_idx_t removed;
        pushed = fifo_push && (cur_q == um_ring_t'(r));
        returned = fifo_pop && (done_burst.ring == um_ring_t'(r));
        added = RING_IDX_W'(taken_q);
        removed = RING_IDX_W'(done_burst.count);
        if (ring_start_i[r]) begin
          issue_ptr_q[r] <= '0;
          cq_prod_q[r] <= '0;
          error_index_q[r] <= '0;
          in_flight_q[r] <= '0;
          error_q[r] <= 1'b0;
        end else begin
          if (pushed) begin
            issue_ptr_q[r] <= issue_ptr_q[r] + added;
          end
          unique case ({
            pushed, returned
          })
            2'b10: in_flight_q[r] <= in_flight_q[r] + flight_t'(taken_q);
            2'b01: in_flight_q[r] <= in_flight_q[r] - flight_t'(done_burst.count);
            2'b11:
            in_flight_q[r] <= in_flight_q[r] + flight_t'(taken_q) - flight_t'(done_burst.count);
            default: in_flight_q[r] <= in_flight_q[r];
          endcase
          if (returned && done_q.error) begin
            rec_error_q[r] <= 1'b1;
            if (!error_q[r]) begin
              error_q[r] <= 1'b1;
              error_index_q[r] <= cq_prod_q[r];
            end
          end else if (returned && !error_q[r]) begin
            cq_prod_q[r] <= cq_prod_q[r] + removed;
          end
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      rec_busy_o[r] = (in_flight_q[r] != '0) || ((state_q != A_IDLE) && (cur_q == um_ring_t'(r)));
    end
  end

  assign ring_error_o = error_q;
  assign cq_prod_o = cq_prod_q;
  assign error_index_o = error_index_q;
  assign issue_ptr_o = issue_ptr_q;
  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      in_flight_o[r] = RING_IDX_W'(in_flight_q[r]);
    end
  end
  assign rec_error_o = rec_error_q;

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(1)

  // Check handshake and ordering rules
  `UM_ASSERT(rec_req_stable,
             rec_req_valid_o && !rec_req_ready_i |=> !since_reset_q[1] || rec_req_valid_o && $stable
             (rec_req_o))
  `UM_ASSERT(rec_done_expected, done_valid_q |-> fifo_valid)
  `UM_ASSERT(rec_done_in_order, done_valid_q |-> (done_q.ring == fifo_data.ring))
  `UM_ASSERT(rec_push_room, fifo_push |-> fifo_ready)
  `UM_ASSERT(rec_start_idle, (ring_start_i & candidate) == '0)
  `UM_ASSERT(rec_busy_in_flight, (fifo_count == '0) |-> (in_flight_q == '0))
  `UM_ASSERT(
      rec_burst_in_order,
      rec_req_valid_o |-> (rec_req_o.records[0].index == issue_ptr_q[rec_req_o.ring]) && (rec_req_o.count != '0) && (rec_req_o.count <= count_t'(REC_BURST_MAX)))
  `UM_ASSERT(
      rec_burst_consecutive,
      rec_req_valid_o |-> (rec_req_o.count < 2) || (rec_req_o.records[1].index == rec_req_o.records[0].index + 1'b1))
  `UM_ASSERT(rec_take_ring, take |-> used_i[oq_job])

endmodule
