// Sequencer re-read properties

module um_seq_reread_props
  import um_pkg::*;
  import um_step_pkg::*;
#(
    parameter int unsigned FLIGHT_DEPTH = 2,
    parameter int unsigned RETIRE_TAP = 1,
    parameter int unsigned INFLIGHT_W = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Sequencer ports
    input logic          start_valid_i,
    input logic          start_ready_o,
    input um_ctx_start_t start_i,
    input logic          ctx_free_valid_o,
    input um_ctx_id_t    ctx_free_o,
    input logic          reread_valid_o,
    input logic          reread_ready_i,
    input um_ctx_id_t    reread_ctx_o,
    input logic          reread_done_valid_i,
    input um_ctx_id_t    reread_done_ctx_i,

    // Phase machine
    input um_phase_e  [NUM_CTX-1:0] phase_q,
    input um_packed_t [NUM_CTX-1:0] next_q,
    input um_packed_t [NUM_CTX-1:0] spare_q,
    input logic       [NUM_CTX-1:0] ready_q,
    input logic       [NUM_CTX-1:0] last_sel_q,
    input logic                     hold_valid_q,
    input um_ctx_id_t               hold_ctx_q,
    input um_step_kind_e            hold_kind_q,
    input logic                     commit_valid_q,
    input um_ctx_id_t               commit_ctx_q,
    input um_step_kind_e            commit_kind_q,
    input um_flight_t [FLIGHT_DEPTH-1:0] flight_q,
    input logic [NUM_CTX-1:0][INFLIGHT_W-1:0] inflight_q,
    input logic                     resv_valid_q,
    input um_ctx_id_t               resv_ctx_q,
    input logic                     free_valid_q,
    input um_ctx_id_t               free_ctx_q,
    input logic                     free_out_valid_q,
    input um_ctx_id_t               free_out_ctx_q,
    input logic                     reread_valid_q,
    input um_ctx_id_t               reread_ctx_q,
    input logic                     done_valid_q,
    input um_ctx_id_t               done_ctx_q,

    // Packer outputs
    input logic       packed_valid,
    input um_packed_t packed_step
);

  // Follow the re-read that the load unit has accepted and not answered
  logic       pending_q;
  um_ctx_id_t pending_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_ctx_q <= '0;
    end else begin
      if (reread_done_valid_i) begin
        pending_q <= 1'b0;
      end
      if (reread_valid_o && reread_ready_i) begin
        pending_q <= 1'b1;
        pending_ctx_q <= reread_ctx_o;
      end
    end
  end

  // Find a release or start of the context from its request to its answer
  logic free_in_window;
  logic claim_in_window;

  assign free_in_window = ctx_free_valid_o
                       && (reread_valid_o && ctx_free_o == reread_ctx_o
                           || pending_q && ctx_free_o == pending_ctx_q);
  assign claim_in_window = start_valid_i && start_ready_o
                        && (reread_valid_o && start_i.ctx == reread_ctx_o
                            || pending_q && start_i.ctx == pending_ctx_q);

`ifdef FORMAL
  logic past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  // Phase machine invariants
  logic held_tracked;
  logic ready_phase;
  logic next_phase;
  logic spare_kind;
  logic inflight_match;

  always_comb begin
    inflight_match = 1'b1;
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      logic [INFLIGHT_W-1:0] count;
      count = '0;
      for (int unsigned i = 0; i <= RETIRE_TAP; i++) begin
        count += INFLIGHT_W'(flight_q[i].valid && flight_q[i].ctx == CTX_W'(x));
      end
      if (inflight_q[x] != count) begin
        inflight_match = 1'b0;
      end
    end
  end

  always_comb begin
    held_tracked = 1'b1;
    ready_phase = 1'b1;
    next_phase = 1'b1;
    spare_kind = 1'b1;
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      if (phase_q[x] == PH_HELD
          && !(pending_q && pending_ctx_q == CTX_W'(x))
          && !(done_valid_q && done_ctx_q == CTX_W'(x))) begin
        held_tracked = 1'b0;
      end
      if (ready_q[x] && !(phase_q[x] inside {PH_LOAD, PH_COMPUTE, PH_STORE})) begin
        ready_phase = 1'b0;
      end
      if (next_q[x].valid && next_q[x].kind == STEP_LOAD && phase_q[x] != PH_LOAD) begin
        next_phase = 1'b0;
      end
      if (next_q[x].valid && next_q[x].kind == STEP_STORE && phase_q[x] != PH_STORE) begin
        next_phase = 1'b0;
      end
      if (next_q[x].valid && !(next_q[x].kind inside {STEP_LOAD, STEP_STORE, STEP_COMPUTE})) begin
        next_phase = 1'b0;
      end
      if (spare_q[x].valid && spare_q[x].kind != STEP_COMPUTE) begin
        spare_kind = 1'b0;
      end
    end
  end

  // Match the kind of a staged step to the phase of its context
  function automatic logic kind_fits(um_step_kind_e kind, um_phase_e phase);
    case (kind)
      STEP_LOAD: return phase == PH_LOAD;
      STEP_STORE: return phase == PH_STORE;
      STEP_COMPUTE: return phase inside {PH_COMPUTE, PH_DRAIN};
      default: return 1'b0;
    endcase
  endfunction

  // Start from reset
  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  // The load unit answers only its accepted re-read, and the packer packs compute steps
  always_comb begin
    if (rst_ni && reread_done_valid_i) begin
      assume (pending_q && reread_done_ctx_i == pending_ctx_q);
    end
    if (rst_ni && packed_valid) begin
      assume (packed_step.kind == STEP_COMPUTE);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Re-read rule
      reread_not_freed : assert (!free_in_window);
      reread_not_claimed : assert (!claim_in_window);
      reread_held : assert (!reread_valid_q || phase_q[reread_ctx_q] == PH_REREAD);
      reread_answer : assert (!done_valid_q || phase_q[done_ctx_q] == PH_HELD);

      // Invariants
      reread_inv_pending_held : assert (!pending_q || phase_q[pending_ctx_q] == PH_HELD);
      reread_inv_held_tracked : assert (held_tracked);
      reread_inv_one_reread : assert (!(reread_valid_q && (pending_q || done_valid_q)));
      reread_inv_answer_alone : assert (!(done_valid_q && pending_q));
      reread_inv_resv : assert (!resv_valid_q || phase_q[resv_ctx_q] == PH_RESV_OUT);
      reread_inv_free : assert (!free_valid_q || phase_q[free_ctx_q] inside {PH_IDLE, PH_LOAD});
      reread_inv_free_out : assert (!free_out_valid_q
                             || phase_q[free_out_ctx_q] inside {PH_IDLE, PH_LOAD});
      reread_inv_ready : assert (ready_phase);
      reread_inv_hold : assert (!hold_valid_q || kind_fits(hold_kind_q, phase_q[hold_ctx_q]));
      reread_inv_commit : assert (!commit_valid_q || kind_fits(commit_kind_q, phase_q[commit_ctx_q]));
      reread_inv_last_sel : assert (last_sel_q == (hold_valid_q ? NUM_CTX'(1) << hold_ctx_q : '0));
      reread_inv_apart : assert (!(hold_valid_q && commit_valid_q && hold_ctx_q == commit_ctx_q));
      reread_inv_commit_ready : assert (!(commit_valid_q && ready_q[commit_ctx_q]));
      reread_inv_flight_hold : assert (flight_q[0].valid == (hold_valid_q && hold_kind_q != STEP_STORE)
                                && (!flight_q[0].valid || flight_q[0].ctx == hold_ctx_q));
      reread_inv_flight_commit : assert (flight_q[1].valid == (commit_valid_q && commit_kind_q != STEP_STORE)
                                  && (!flight_q[1].valid || flight_q[1].ctx == commit_ctx_q));
      reread_inv_inflight : assert (inflight_match);
      reread_inv_next : assert (next_phase);
      reread_inv_spare : assert (spare_kind);
    end
  end

  // Reach an answer, and a release and a start of other contexts inside a window
  always_comb begin
    if (rst_ni) begin
      cover_answer : cover (reread_done_valid_i);
      cover_other_free : cover (pending_q && ctx_free_valid_o && ctx_free_o != pending_ctx_q);
      cover_other_start : cover (pending_q && start_valid_i && start_ready_o
                                 && start_i.ctx != pending_ctx_q);
    end
  end
`endif

`ifndef SYNTHESIS
  // Same rules for the simulator
  seq_reread_answered_only :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    reread_done_valid_i |-> pending_q && reread_done_ctx_i == pending_ctx_q);
  seq_pack_compute :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    packed_valid |-> packed_step.kind == STEP_COMPUTE);

  seq_reread_not_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !free_in_window);
  seq_reread_not_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !claim_in_window);
`endif

endmodule

bind um_seq um_seq_reread_props #(
    .FLIGHT_DEPTH(um_seq_flow_pkg::FLIGHT_DEPTH),
    .RETIRE_TAP(um_seq_flow_pkg::RETIRE_TAP),
    .INFLIGHT_W(um_seq_flow_pkg::INFLIGHT_W)
) u_reread_props (
    .*
);
