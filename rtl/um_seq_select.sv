// Sequencer select, hold and commit stages

module um_seq_select
  import um_pkg::*;
  import um_step_pkg::*;
  import um_seq_flow_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Context state
    input logic          [NUM_CTX-1:0] ready_i,
    input um_packed_t    [NUM_CTX-1:0] next_i,
    input um_ctx_start_t [NUM_CTX-1:0] job_i,
    input um_gen_t       [NUM_CTX-1:0] gen_i,
    input um_map_t       [NUM_CTX-1:0] map_i,
    input um_layout_t    [NUM_CTX-1:0] layout_i,

    // Select stage
    output logic                     sel_valid_o,
    output um_ctx_id_t               sel_ctx_o,
    output um_packed_t               sel_next_o,
    output logic       [NUM_CTX-1:0] grant_o,
    output logic       [NUM_CTX-1:0] last_sel_o,
    output um_flight_t               expand_step_o,

    // Hold and commit stages
    output logic          hold_valid_o,
    output um_ctx_id_t    hold_ctx_o,
    output um_step_kind_e hold_kind_o,
    output logic          commit_valid_o,
    output um_ctx_id_t    commit_ctx_o,
    output um_step_kind_e commit_kind_o,
    output um_step_idx_t  commit_index_o,
    output logic          commit_last_o,
    output logic          commit_done_o,
    output logic          commit_decide_o,

    // Steps in flight
    output um_flight_t      [FLIGHT_DEPTH-1:0] flight_o,
    output logic                               clear_valid_o,
    output um_ctx_id_t                         clear_ctx_o,
    output um_elem_mask_t                      clear_mask_o,
    output um_scalar_mask_t                    clear_smask_o,
    output um_dir_mask_t                       clear_dmask_o,
    output logic                               retire_valid_o,
    output um_ctx_id_t                         retire_ctx_o,
    output um_step_kind_e                      retire_kind_o,
    output um_flight_t                         write_tap_o,

    // Load request
    output logic         load_req_valid_o,
    output um_load_req_t load_req_o
);

  `include "um_assert.svh"

  // Select stage
  logic                               sel_valid;
  um_ctx_id_t                         sel_ctx;
  ctx_vec_t                           grant;
  ctx_vec_t                           rr_mask_q;
  ctx_vec_t                           request;
  ctx_vec_t                           last_sel_q;
  um_packed_t                         sel_next;
  um_flight_t                         sel_flight;
  um_scalar_mask_t                    sel_sset;
  um_dir_mask_t                       sel_dset;
  logic                               expand_valid_q;
  um_flight_t                         expand_q;
  um_flight_t                         expand_step;
  um_stage_slot_t                     expand_slot_q;
  logic                               load_valid_q;
  um_stage_slot_t                     load_slot_q;
  um_step_idx_t                       load_index_q;
  logic                               load_last_q;
  logic                               load_wait_q;
  um_load_req_t                       load_wait_req_q;

  // Hold and commit stages after a select
  logic                               hold_valid_q;
  um_ctx_id_t                         hold_ctx_q;
  um_step_kind_e                      hold_kind_q;
  um_step_idx_t                       hold_index_q;
  logic                               hold_last_q;
  logic                               hold_done_q;
  logic                               hold_decide_q;
  logic                               commit_valid_q;
  um_ctx_id_t                         commit_ctx_q;
  um_step_kind_e                      commit_kind_q;
  um_step_idx_t                       commit_index_q;
  logic                               commit_last_q;
  logic                               commit_done_q;
  logic                               commit_decide_q;

  // Steps in flight
  um_flight_t      [FLIGHT_DEPTH-1:0] flight_q;
  um_elem_mask_t   [     CLEAR_TAP:0] flight_clear_q;
  um_scalar_mask_t [     CLEAR_TAP:0] flight_sclear_q;
  um_dir_mask_t    [     CLEAR_TAP:0] flight_dclear_q;
  um_elem_mask_t                      sel_clear;

  // Load request
  logic                               load_req_valid_q;
  um_load_req_t                       load_req_q;

  // Select a ready context
  // The context selected in the previous cycle is masked, because its ready
  // bit was computed before that selection. The grant stays one-hot, so that
  // each context sets its own pending bits from its own packed step and no
  // wide multiplexer sits between the arbiter and the context table.
  always_comb begin
    request = ready_i & ~last_sel_q;
    grant = rr_grant(request, rr_mask_q);
    sel_valid = (request != '0);
    sel_ctx = onehot_index(grant);
    sel_next = next_i[sel_ctx];

    sel_flight = '0;
    sel_flight.valid = sel_valid;
    sel_flight.ctx = sel_ctx;
    sel_flight.kind = sel_next.kind;
    sel_flight.index = sel_next.index;
    sel_flight.last = sel_next.last;
    sel_flight.decide = sel_next.decide && (gen_i[sel_ctx].seg inside {SEG_DECIDE, SEG_WINDOW});
    sel_flight.gmd = (gen_i[sel_ctx].mode == MODE_GMD);
    sel_flight.count = sel_next.count;
    sel_flight.group = sel_next.group;
    sel_flight.vbase = sel_next.vbase;
    sel_flight.bbase = sel_next.bbase;
    sel_flight.layout = layout_i[sel_ctx];
    sel_flight.map = map_i[sel_ctx];

    // Load steps hold the whole context until the last one has written
    sel_sset = '0;
    sel_dset = '0;
    case (sel_next.kind)
      STEP_LOAD: begin
        sel_clear = sel_next.last ? '1 : '0;
      end
      STEP_COMPUTE: begin
        sel_clear = sel_next.touch;
        sel_sset  = sel_next.stouch;
        sel_dset  = sel_next.dtouch;
      end
      default: begin
        sel_clear = '0;
      end
    endcase
  end

  // Expand the selected step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expand_valid_q <= 1'b0;
    end else begin
      expand_valid_q <= sel_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    expand_q <= sel_flight;
    expand_slot_q <= job_i[sel_ctx].slot;
  end

  always_comb begin
    expand_step = expand_q;
    expand_step.valid = expand_valid_q;
  end

  // Steps in flight
  assign clear_valid_o  = flight_q[CLEAR_TAP].valid;
  assign clear_ctx_o    = flight_q[CLEAR_TAP].ctx;
  assign clear_mask_o   = flight_clear_q[CLEAR_TAP];
  assign clear_smask_o  = flight_sclear_q[CLEAR_TAP];
  assign clear_dmask_o  = flight_dclear_q[CLEAR_TAP];
  assign retire_valid_o = flight_q[RETIRE_TAP].valid;
  assign retire_ctx_o   = flight_q[RETIRE_TAP].ctx;
  assign retire_kind_o  = flight_q[RETIRE_TAP].kind;
  assign write_tap_o    = flight_q[WRITE_TAP];

  // Round-robin mask and last selection
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_sel_q <= '0;
      rr_mask_q  <= '1;
    end else begin
      last_sel_q <= grant;
      if (sel_valid) begin
        rr_mask_q <= spread_up(grant << 1);
      end
    end
  end

  // Hold and commit stages and flight line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      commit_valid_q <= 1'b0;
      flight_q <= '0;
    end else begin
      hold_valid_q <= sel_valid;
      commit_valid_q <= hold_valid_q;
      flight_q[0] <= sel_flight;
      flight_q[0].valid <= sel_valid && (sel_next.kind != STEP_STORE);
      for (int unsigned i = 1; i < FLIGHT_DEPTH; i++) begin
        flight_q[i] <= flight_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    flight_clear_q <= {flight_clear_q[CLEAR_TAP-1:0], sel_clear};
    flight_sclear_q <= {flight_sclear_q[CLEAR_TAP-1:0], sel_sset};
    flight_dclear_q <= {flight_dclear_q[CLEAR_TAP-1:0], sel_dset};
    hold_ctx_q <= sel_ctx;
    hold_kind_q <= sel_next.kind;
    hold_index_q <= sel_next.index;
    hold_last_q <= sel_next.last;
    hold_done_q <= sel_next.done;
    hold_decide_q <= sel_next.decide;
    commit_ctx_q <= hold_ctx_q;
    commit_kind_q <= hold_kind_q;
    commit_index_q <= hold_index_q;
    commit_last_q <= hold_last_q;
    commit_done_q <= hold_done_q;
    commit_decide_q <= hold_decide_q;
  end

  // Step and load request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
      load_wait_q <= 1'b0;
      load_req_valid_q <= 1'b0;
    end else begin
      load_valid_q <= expand_valid_q && (expand_q.kind == STEP_LOAD);
      load_wait_q <= load_valid_q;
      load_req_valid_q <= load_wait_q;
    end
  end

  always_ff @(posedge clk_i) begin
    load_slot_q <= expand_slot_q;
    load_index_q <= expand_q.index;
    load_last_q <= expand_q.last;
    load_wait_req_q.slot <= load_slot_q;
    load_wait_req_q.step <= load_index_q;
    load_wait_req_q.last <= load_last_q;
    load_req_q <= load_wait_req_q;
  end

  // Stage outputs
  assign sel_valid_o = sel_valid;
  assign sel_ctx_o = sel_ctx;
  assign sel_next_o = sel_next;
  assign grant_o = grant;
  assign last_sel_o = last_sel_q;
  assign expand_step_o = expand_step;
  assign hold_valid_o = hold_valid_q;
  assign hold_ctx_o = hold_ctx_q;
  assign hold_kind_o = hold_kind_q;
  assign commit_valid_o = commit_valid_q;
  assign commit_ctx_o = commit_ctx_q;
  assign commit_kind_o = commit_kind_q;
  assign commit_index_o = commit_index_q;
  assign commit_last_o = commit_last_q;
  assign commit_done_o = commit_done_q;
  assign commit_decide_o = commit_decide_q;
  assign flight_o = flight_q;
  assign load_req_valid_o = load_req_valid_q;
  assign load_req_o = load_req_q;

  // Invariants
  `UM_ASSERT(seq_select_packed, sel_valid |-> sel_next.valid)
  `UM_ASSERT(seq_not_consecutive, sel_valid && hold_valid_q |-> sel_ctx != hold_ctx_q)
  `UM_ASSERT(seq_not_committing, sel_valid && commit_valid_q |-> sel_ctx != commit_ctx_q)

endmodule
