// EVD decisions

module um_evd
  import um_pkg::*;
  import um_step_pkg::*;
  import um_evd_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input um_glob_cfg_t glob_cfg_i,

    // Context starts
    input logic          start_valid_i,
    input logic          start_ready_i,
    input um_ctx_start_t start_i,

    // Written steps
    input um_wb_data_t wb_data_i,

    // Requests and answers
    input  logic        req_valid_i,
    input  um_dec_req_t req_i,
    output logic        rsp_valid_o,
    output um_dec_rsp_t rsp_o
);

  `include "um_assert.svh"

  localparam int unsigned DEFL_STAGES = 4;

  typedef logic [NUM_CTX-1:0] ctx_vec_t;

  // Take the accepted starts
  logic start_valid;

  assign start_valid = start_valid_i && start_ready_i;

  // Per-context state
  ctx_vec_t      known;
  ctx_vec_t      asked;
  ctx_vec_t      waiting;
  ctx_vec_t      written_q;
  um_evd_mask_t  range_q   [NUM_CTX];
  um_evd_count_t cap_q     [NUM_CTX];
  um_evd_count_t count_q   [NUM_CTX];

  // A start drops the decision of the context's previous job
  function automatic logic killed(logic valid, um_ctx_id_t ctx, logic start, um_ctx_id_t start_at);
    return valid && start && start_at == ctx;
  endfunction

  // Keep the copy of the tridiagonal
  logic        decide_valid;
  um_ctx_id_t  decide_ctx;
  logic        pick_valid_q;
  um_ctx_id_t  pick_ctx_q;
  um_evd_tri_t tri_word;

  um_evd_copy u_copy (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_valid_i (start_valid),
      .start_i       (start_i),
      .wb_data_i     (wb_data_i),
      .decide_valid_o(decide_valid),
      .decide_ctx_o  (decide_ctx),
      .rd_en_i       (pick_valid_q),
      .rd_ctx_i      (pick_ctx_q),
      .tri_o         (tri_word)
  );

  // Pick a context that has asked and whose marked step is in
  ctx_vec_t   ready;
  logic       pick;
  um_ctx_id_t pick_ctx;

  assign ready = waiting & written_q;

  always_comb begin
    pick = 1'b0;
    pick_ctx = '0;
    for (int x = NUM_CTX - 1; x >= 0; x--) begin
      if (ready[x]) begin
        pick = 1'b1;
        pick_ctx = CTX_W'(x);
      end
    end
  end

  // Read the copy and the context state
  typedef struct packed {
    um_ctx_id_t    ctx;
    um_evd_mask_t  range;
    logic          capped;
    um_evd_count_t count;
  } view_t;

  view_t view_q;
  logic  view_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      view_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= pick && !killed(pick, pick_ctx, start_valid, start_i.ctx);
      view_valid_q <= pick_valid_q && !killed(pick_valid_q, pick_ctx_q, start_valid, start_i.ctx);
    end
  end

  always_ff @(posedge clk_i) begin
    pick_ctx_q    <= pick_ctx;
    view_q.ctx    <= pick_ctx_q;
    view_q.range  <= range_q[pick_ctx_q];
    view_q.capped <= count_q[pick_ctx_q] >= cap_q[pick_ctx_q];
    view_q.count  <= count_q[pick_ctx_q];
  end

  // Test every off-diagonal element
  um_evd_mask_t nonzero;
  um_evd_mask_t deflate;
  um_evd_mask_t rising;

  for (genvar k = 0; k < EVD_OFF; k++) begin : g_defl
    um_evd_defl u_defl (
        .clk_i    (clk_i),
        .a_i      (tri_word.diag[k]),
        .b_i      (tri_word.diag[k+1]),
        .e_i      (tri_word.off[k]),
        .shift_i  (glob_cfg_i.defl_shift),
        .nonzero_o(nonzero[k]),
        .deflate_o(deflate[k]),
        .rising_o (rising[k])
    );
  end

  // Carry the context along the tests
  view_t                   view_line_q  [DEFL_STAGES];
  logic  [DEFL_STAGES-1:0] valid_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_line_q <= '0;
    end else begin
      valid_line_q[0] <= view_valid_q && !killed(
          view_valid_q, view_q.ctx, start_valid, start_i.ctx
      );
      for (int unsigned s = 1; s < DEFL_STAGES; s++) begin
        valid_line_q[s] <= valid_line_q[s-1] &&
            !killed(valid_line_q[s-1], view_line_q[s-1].ctx, start_valid, start_i.ctx);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    view_line_q[0] <= view_q;
    for (int unsigned s = 1; s < DEFL_STAGES; s++) begin
      view_line_q[s] <= view_line_q[s-1];
    end
  end

  // Find the bottom-most unreduced block
  view_t         last;
  um_evd_mask_t  alive;
  um_evd_mask_t  mask;
  logic          empty;
  um_evd_index_t top;
  um_evd_index_t bottom;
  logic          upper;

  assign last  = view_line_q[DEFL_STAGES-1];
  assign alive = nonzero & ~deflate & last.range;
  assign mask  = nonzero & deflate & last.range;
  assign empty = alive == '0;

  always_comb begin
    top = '0;
    for (int unsigned k = 0; k < EVD_OFF; k++) begin
      if (alive[k]) begin
        top = EVD_INDEX_W'(k);
      end
    end
    bottom = top;
    for (int k = EVD_OFF - 2; k >= 0; k--) begin
      if (alive[k] && bottom == EVD_INDEX_W'(k + 1)) begin
        bottom = EVD_INDEX_W'(k);
      end
    end
    upper = !empty && rising[top];
  end

  // Answer
  logic        answer;
  um_ctx_id_t  answer_ctx;
  logic        capped;
  logic        ending;
  um_dec_rsp_t rsp;

  assign answer = valid_line_q[DEFL_STAGES-1] && !killed(
      valid_line_q[DEFL_STAGES-1], last.ctx, start_valid, start_i.ctx
  );
  assign answer_ctx = last.ctx;
  assign capped = !empty && last.capped;
  assign ending = empty || last.capped;

  always_comb begin
    rsp = '0;
    rsp.ctx = answer_ctx;
    rsp.done = ending;
    rsp.flags[FLAG_ITER_CAP] = capped;
    rsp.iterations = um_iter_t'(last.count);
    rsp.payload[EVD_MASK_LSB+:EVD_OFF] = mask;
    rsp.payload[EVD_UPPER_BIT] = upper;
    if (!ending) begin
      rsp.payload[EVD_LO_LSB+:EVD_INDEX_W] = bottom;
      rsp.payload[EVD_HI_LSB+:EVD_INDEX_W] = top + 1'b1;
    end
  end

  // Answer and update the context state
  logic take_req;

  assign take_req = req_valid_i && req_i.mode == MODE_EVD && req_i.point == DEC_WINDOW;

  um_dec_port u_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_valid_i (start_valid),
      .start_ctx_i   (start_i.ctx),
      .start_own_i   (start_i.mode == MODE_EVD),
      .req_valid_i   (take_req),
      .req_ctx_i     (req_i.ctx),
      .pick_valid_i  (pick),
      .pick_ctx_i    (pick_ctx),
      .answer_valid_i(answer),
      .answer_ctx_i  (answer_ctx),
      .answer_end_i  (ending),
      .rsp_valid_i   (answer),
      .rsp_i         (rsp),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_o         (rsp_o),
      .known_o       (known),
      .asked_o       (asked),
      .waiting_o     (waiting)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int unsigned x = 0; x < NUM_CTX; x++) begin
        if (start_valid && start_i.ctx == CTX_W'(x)) begin
          written_q[x] <= 1'b0;
        end else if (decide_valid && decide_ctx == CTX_W'(x)) begin
          written_q[x] <= 1'b1;
        end else if (pick && pick_ctx == CTX_W'(x)) begin
          written_q[x] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      if (start_valid && start_i.ctx == CTX_W'(x)) begin
        cap_q[x]   <= um_evd_count_t'(start_i.iter_cap);
        count_q[x] <= '0;
        for (int unsigned k = 0; k < EVD_OFF; k++) begin
          range_q[x][k] <= k + 1 < 32'(start_i.order);
        end
      end else if (answer && answer_ctx == CTX_W'(x) && !ending) begin
        count_q[x] <= count_q[x] + 1'b1;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{req_i.order, req_i.k, req_i.pair, start_i, glob_cfg_i.herm_shift,
                           glob_cfg_i.rank_shift};

  logic unused_asked;
  assign unused_asked = ^asked;

  // Handshakes
  `UM_ASSERT(evd_req_point, req_valid_i && req_i.mode == MODE_EVD |-> req_i.point == DEC_WINDOW)
  `UM_ASSERT(evd_req_round, take_req |-> req_i.round == $bits(req_i.round)'(count_q[req_i.ctx]))
  `UM_ASSERT(evd_decide_once, decide_valid |-> !written_q[decide_ctx])
  `UM_ASSERT(evd_decide_known, decide_valid |-> known[decide_ctx])
  `UM_ASSERT(evd_pick_one, pick_valid_q |-> !ready[pick_ctx_q])

  // Jobs of EVD have an order of 2 to 8 and a cap of 1 to 64
  logic job_fits;

  assign job_fits = start_i.order >= um_order_t'(ORDER_MIN) &&
      start_i.order <= um_order_t'(ORDER_MAX) && start_i.iter_cap >= 7'd1 &&
      start_i.iter_cap <= 7'(ITER_CAP_MAX);

  `UM_ASSERT(evd_start_job, start_valid && start_i.mode == MODE_EVD |-> job_fits)

  // The iteration count never passes the cap
  for (genvar x = 0; x < NUM_CTX; x++) begin : g_count_bound
    `UM_ASSERT(evd_count_cap, known[x] |-> count_q[x] <= cap_q[x])
  end

endmodule
