// Step sequencer

module um_seq
  import um_pkg::*;
  import um_step_pkg::*;
  import um_seq_gmd_pkg::*;
  import um_seq_evd_pkg::*;
  import um_seq_gen_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input um_glob_cfg_t                 glob_cfg_i,
    input logic         [NUM_RINGS-1:0] ring_aborting_i,

    // Context start and release
    input  logic          start_valid_i,
    output logic          start_ready_o,
    input  um_ctx_start_t start_i,
    output logic          load_req_valid_o,
    output um_load_req_t  load_req_o,
    output logic          ctx_free_valid_o,
    output um_ctx_id_t    ctx_free_o,

    // Steps
    output logic     step_valid_o,
    output um_step_t step_o,
    input  um_wb_t   wb_i,

    // Store reservation
    output logic           resv_valid_o,
    input  logic           resv_ready_i,
    output um_store_resv_t resv_o,

    // Decisions
    output logic        dec_req_valid_o,
    output um_dec_req_t dec_req_o,
    input  logic        dec_rsp_valid_i,
    input  um_dec_rsp_t dec_rsp_i,
    input  logic        gmd_rsp_valid_i,
    input  um_dec_rsp_t gmd_rsp_i,
    input  logic        evd_rsp_valid_i,
    input  um_dec_rsp_t evd_rsp_i,

    // Re-read of a GMD job that restarts as sorted QRD
    output logic                 reread_valid_o,
    input  logic                 reread_ready_i,
    output um_ctx_id_t           reread_ctx_o,
    output um_job_id_t           reread_job_o,
    output um_ring_t             reread_ring_o,
    output um_order_t            reread_order_o,
    output um_in_fmt_e           reread_fmt_o,
    output logic           [7:0] reread_block_exp_o,
    output um_addr_t             reread_addr_o,
    input  logic                 reread_done_valid_i,
    input  um_ctx_id_t           reread_done_ctx_i,
    input  um_status_e           reread_done_status_i,
    input  um_stage_slot_t       reread_done_slot_i,
    input  um_scale_t            reread_done_scale_i,
    input  um_flags_t            reread_done_flags_i,

    // Aborted jobs and failed re-reads
    output logic        fin_valid_o,
    output um_job_fin_t fin_o
);

  `include "um_assert.svh"

  // A step is selected ISSUE_LEAD cycles before it issues, and one flight
  // entry serves its write half and its pending clear. The pending bits
  // clear ISSUE_LEAD cycles before the write, because a dependent step
  // selected in the next cycle issues ISSUE_LEAD cycles later and reads its
  // banks after the write. The write half is expanded in WRITE_STAGES cycles
  // and meets the PE results in cycle issue + STEP_WB_OFFSET - 1.
  localparam int unsigned ISSUE_LEAD = 4;
  localparam int unsigned WRITE_STAGES = 3;
  localparam int unsigned CLEAR_TAP = STEP_WB_OFFSET - 1;
  localparam int unsigned WRITE_TAP = ISSUE_LEAD + STEP_WB_OFFSET - 2 - WRITE_STAGES;
  localparam int unsigned FLIGHT_DEPTH = ((CLEAR_TAP > WRITE_TAP) ? CLEAR_TAP : WRITE_TAP) + 1;
  localparam int unsigned LAST_STEP = LOAD_STEPS_MAX - 1;
  localparam int unsigned INFLIGHT_W = 6;
  localparam logic [INFLIGHT_W-1:0] INFLIGHT_MAX = '1;

  typedef logic [NUM_CTX-1:0] ctx_vec_t;

  // Check the dependent-issue budget
  if (STEP_WB_OFFSET + 1 > DEP_ISSUE_MAX) begin : g_budget
    $error(
        "um_seq: dependent issue after %0d cycles exceeds %0d", STEP_WB_OFFSET + 1, DEP_ISSUE_MAX
    );
  end

  // Context table
  um_phase_e [NUM_CTX-1:0] phase_q, phase_d;
  um_ctx_start_t [NUM_CTX-1:0] job_q, job_d;
  um_gen_t [NUM_CTX-1:0] gen_q, gen_d;
  um_map_t [NUM_CTX-1:0] map_q, map_d;
  um_packed_t [NUM_CTX-1:0] next_q, next_d;
  um_packed_t [NUM_CTX-1:0] spare_q, spare_d;
  um_elem_mask_t [NUM_CTX-1:0] pending_q, pending_d;
  um_scalar_mask_t [NUM_CTX-1:0] spending_q, spending_d;
  um_dir_mask_t [NUM_CTX-1:0] dpending_q, dpending_d;
  ctx_vec_t need_pack_q, need_pack_d;
  ctx_vec_t packing_q, packing_d;
  logic [NUM_CTX-1:0][INFLIGHT_W-1:0] inflight_q, inflight_d;
  ctx_vec_t aborted_q, aborted_d;
  ctx_vec_t live_q, live_d;
  ctx_vec_t ready_q, ready_d;
  um_iter_t [NUM_CTX-1:0] iter_q, iter_d;
  um_status_e [NUM_CTX-1:0] status_q, status_d;
  um_layout_t      [     NUM_CTX-1:0] layout;
  ctx_vec_t                           abort_now;
  logic            [   NUM_RINGS-1:0] aborting_q;
  ctx_vec_t                           retiring;
  um_elem_mask_t   [     NUM_CTX-1:0] cleared;
  um_scalar_mask_t [     NUM_CTX-1:0] scleared;
  um_dir_mask_t    [     NUM_CTX-1:0] dcleared;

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
  logic                               issue_valid;
  um_step_issue_t                     issue;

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

  // Packer
  logic                               pick_valid;
  um_ctx_id_t                         pick_ctx;
  um_ctx_id_t                         pick_rr_q;
  logic                               packed_valid;
  um_ctx_id_t                         packed_ctx;
  um_packed_t                         packed_step;
  um_gen_t                            packed_gen;

  // Decisions
  logic                               dec_req_valid_q;
  um_dec_req_t                        dec_req_q;
  logic                               rsp_valid_q;
  um_ctx_id_t                         rsp_ctx_q;
  logic            [             2:0] rsp_pivot_q;
  um_map_t                            rsp_map;
  logic                               gmd_valid_q;
  um_dec_rsp_t                        gmd_rsp_q;
  logic                               evd_valid_q;
  um_dec_rsp_t                        evd_rsp_q;
  um_gen_t                            gmd_next;
  um_gen_t                            evd_next;
  um_dec_point_e                      commit_point;

  // Steps in flight
  um_flight_t      [FLIGHT_DEPTH-1:0] flight_q;
  um_elem_mask_t   [FLIGHT_DEPTH-1:0] flight_clear_q;
  um_scalar_mask_t [FLIGHT_DEPTH-1:0] flight_sclear_q;
  um_dir_mask_t    [FLIGHT_DEPTH-1:0] flight_dclear_q;
  um_elem_mask_t                      sel_clear;
  um_flight_t                         write_tap;
  logic                               clear_valid;
  um_ctx_id_t                         clear_ctx;
  um_step_kind_e                      clear_kind;
  um_elem_mask_t                      clear_mask;
  um_scalar_mask_t                    clear_smask;
  um_dir_mask_t                       clear_dmask;
  um_step_write_t                     write;

  // Outputs
  logic                               load_req_valid_q;
  um_load_req_t                       load_req_q;
  logic                               start_accept;
  ctx_vec_t                           starting_q;
  logic                               active_q;

  // Reservation and release
  logic                               resv_valid_q;
  um_ctx_id_t                         resv_ctx_q;
  um_store_resv_t                     resv_q;
  logic                               resv_found;
  logic                               resv_pick_valid;
  um_ctx_id_t                         resv_pick;
  um_ctx_id_t                         resv_rr_q;
  logic                               free_pick_valid;
  um_ctx_id_t                         free_pick;
  um_ctx_id_t                         free_rr_q;
  logic                               free_valid_q;
  um_ctx_id_t                         free_ctx_q;
  logic                               fin_valid_q;
  um_job_fin_t                        fin_q;
  logic                               free_out_valid_q;
  um_ctx_id_t                         free_out_ctx_q;
  logic                               fin_out_valid_q;
  um_job_fin_t                        fin_out_q;

  // Re-read
  logic                               reread_valid_q;
  um_ctx_id_t                         reread_ctx_q;
  logic                               reread_pick_valid;
  um_ctx_id_t                         reread_pick;
  um_ctx_id_t                         reread_rr_q;
  logic                               done_valid_q;
  um_ctx_id_t                         done_ctx_q;
  um_status_e                         done_status_q;
  um_stage_slot_t                     done_slot_q;
  um_scale_t                          done_scale_q;
  um_flags_t                          done_flags_q;

  logic                               unused_cfg;
  assign unused_cfg = ^glob_cfg_i;

  // Round-robin pick, first request at or after the pointer
  function automatic logic [CTX_W:0] rr_pick(ctx_vec_t requests, um_ctx_id_t pointer);
    logic [2*NUM_CTX-1:0] doubled;
    doubled = {requests, requests} >> pointer;
    for (int unsigned i = 0; i < NUM_CTX; i++) begin
      if (doubled[i]) begin
        return {1'b1, CTX_W'(pointer + CTX_W'(i))};
      end
    end
    return '0;
  endfunction

  // One-hot round-robin grant, first request at or above the mask
  function automatic ctx_vec_t rr_grant(ctx_vec_t requests, ctx_vec_t mask);
    ctx_vec_t upper;
    upper = requests & mask;
    return (upper != '0) ? first_one(upper) : first_one(requests);
  endfunction

  // Every bit at or above a set bit, through a log-depth prefix OR
  function automatic ctx_vec_t spread_up(ctx_vec_t bits);
    ctx_vec_t spread;
    spread = bits;
    for (int unsigned span = 1; span < NUM_CTX; span *= 2) begin
      spread |= spread << span;
    end
    return spread;
  endfunction

  // Lowest set bit alone
  function automatic ctx_vec_t first_one(ctx_vec_t bits);
    return bits & ~spread_up(bits << 1);
  endfunction

  // Index of a one-hot vector
  function automatic um_ctx_id_t onehot_index(ctx_vec_t bits);
    um_ctx_id_t index;
    index = '0;
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      if (bits[x]) begin
        index |= CTX_W'(x);
      end
    end
    return index;
  endfunction

  // Load or store step, which carries no groups
  function automatic um_packed_t transfer_step(um_step_kind_e kind, um_step_idx_t index,
                                               logic last);
    um_packed_t value;
    value = '0;
    value.valid = 1'b1;
    value.kind = kind;
    value.index = index;
    value.last = last;
    return value;
  endfunction

  // Layout of every context
  always_comb begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      layout[x].order = job_q[x].order;
      layout[x].wide = (job_q[x].order > 4'd4);
      layout[x].quarter = job_q[x].quarter;
      abort_now[x] = aborting_q[job_q[x].ring]
                  && (phase_q[x] inside {PH_COMPUTE, PH_DECIDE, PH_RESV});
    end
  end

  // Take the ring abort levels
  // The levels are registered to keep the inputs off the context table, so
  // an abort takes effect in the sequencer one cycle after the input rises.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_q <= '0;
    end else begin
      aborting_q <= ring_aborting_i;
    end
  end

  // Select a ready context
  // The context selected in the previous cycle is masked, because its ready
  // bit was computed before that selection. The grant stays one-hot, so that
  // each context sets its own pending bits from its own packed step and no
  // wide multiplexer sits between the arbiter and the context table.
  always_comb begin
    request = ready_q & ~last_sel_q;
    grant = rr_grant(request, rr_mask_q);
    sel_valid = (request != '0);
    sel_ctx = onehot_index(grant);
    sel_next = next_q[sel_ctx];

    sel_flight = '0;
    sel_flight.valid = sel_valid;
    sel_flight.ctx = sel_ctx;
    sel_flight.kind = sel_next.kind;
    sel_flight.index = sel_next.index;
    sel_flight.last = sel_next.last;
    sel_flight.decide = sel_next.decide && (gen_q[sel_ctx].seg inside {SEG_DECIDE, SEG_WINDOW});
    sel_flight.gmd = (gen_q[sel_ctx].mode == MODE_GMD);
    sel_flight.count = sel_next.count;
    sel_flight.group = sel_next.group;
    sel_flight.vbase = sel_next.vbase;
    sel_flight.bbase = sel_next.bbase;
    sel_flight.layout = layout[sel_ctx];
    sel_flight.map = map_q[sel_ctx];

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
    expand_slot_q <= job_q[sel_ctx].slot;
  end

  always_comb begin
    expand_step = expand_q;
    expand_step.valid = expand_valid_q;
  end

  um_seq_issue u_issue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (expand_step),
      .valid_o(issue_valid),
      .issue_o(issue)
  );

  // Pick a context whose next step is to be packed
  always_comb begin
    logic [CTX_W:0] pick;
    pick = rr_pick(need_pack_q, pick_rr_q);
    pick_valid = pick[CTX_W];
    pick_ctx = pick[CTX_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_rr_q <= '0;
    end else if (pick_valid) begin
      pick_rr_q <= pick_ctx + CTX_W'(1);
    end
  end

  um_seq_pack u_pack (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (pick_valid),
      .ctx_i   (pick_ctx),
      .gen_i   (gen_q[pick_ctx]),
      .map_i   (map_q[pick_ctx]),
      .order_i (layout[pick_ctx].order),
      .wide_i  (layout[pick_ctx].wide),
      .valid_o (packed_valid),
      .ctx_o   (packed_ctx),
      .packed_o(packed_step),
      .gen_o   (packed_gen)
  );

  // Steps in flight
  assign clear_valid = flight_q[CLEAR_TAP].valid;
  assign clear_ctx   = flight_q[CLEAR_TAP].ctx;
  assign clear_kind  = flight_q[CLEAR_TAP].kind;
  assign clear_mask  = flight_clear_q[CLEAR_TAP];
  assign clear_smask = flight_sclear_q[CLEAR_TAP];
  assign clear_dmask = flight_dclear_q[CLEAR_TAP];
  assign write_tap   = flight_q[WRITE_TAP];

  um_seq_write u_write (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (write_tap),
      .write_o(write)
  );

  // Reservation and release picks
  // The reservation pick leaves out the abort levels, and a pick whose ring
  // is aborting is dropped in its cycle instead, which keeps the abort levels
  // off the pick and the reservation fields. The dropped context drains from
  // the next cycle on.
  always_comb begin
    ctx_vec_t           waiting;
    ctx_vec_t           freeing;
    logic     [CTX_W:0] pick;
    logic               held;
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      waiting[x] = (phase_q[x] == PH_RESV);
      freeing[x] = (phase_q[x] == PH_FREE);
    end
    pick = rr_pick(waiting, resv_rr_q);
    resv_found = pick[CTX_W] && !resv_valid_q;
    resv_pick = pick[CTX_W-1:0];
    resv_pick_valid = resv_found && !aborting_q[job_q[resv_pick].ring];
    pick = rr_pick(freeing, free_rr_q);
    free_pick_valid = pick[CTX_W];
    free_pick = pick[CTX_W-1:0];

    // A context asks for its re-read once nothing of it is in flight
    // Only one re-read is outstanding until its answer, because the load
    // unit keeps one pending re-read.
    held = 1'b0;
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      waiting[x] = (phase_q[x] == PH_REREAD) && (inflight_q[x] == '0) && !packing_q[x];
      held |= (phase_q[x] == PH_HELD);
    end
    pick = rr_pick(waiting, reread_rr_q);
    reread_pick_valid = pick[CTX_W] && !reread_valid_q && !held;
    reread_pick = pick[CTX_W-1:0];
  end

  // Accept starts only out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign start_ready_o = active_q && (phase_q[start_i.ctx] == PH_IDLE);
  assign start_accept  = start_valid_i && start_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starting_q <= '0;
    end else begin
      for (int unsigned x = 0; x < NUM_CTX; x++) begin
        starting_q[x] <= start_accept && (start_i.ctx == CTX_W'(x));
      end
    end
  end

  // Take a pivot choice
  // Answers for a context that is no longer waiting, after an abort, are
  // dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= dec_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_ctx_q   <= dec_rsp_i.ctx;
    rsp_pivot_q <= dec_rsp_i.payload[2:0];
  end

  logic unused_rsp;
  assign unused_rsp = ^{dec_rsp_i.payload[DEC_PAYLOAD_W-1:3], dec_rsp_i.done, dec_rsp_i.fallback,
                        dec_rsp_i.flags, dec_rsp_i.iterations};

  // Take a GMD answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gmd_valid_q <= 1'b0;
    end else begin
      gmd_valid_q <= gmd_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    gmd_rsp_q <= gmd_rsp_i;
  end

  // Take an EVD answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evd_valid_q <= 1'b0;
    end else begin
      evd_valid_q <= evd_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    evd_rsp_q <= evd_rsp_i;
  end

  logic unused_evd_rsp;
  assign unused_evd_rsp = evd_rsp_q.fallback;

  // Generator states after the answers, for the answered contexts alone
  assign rsp_map = map_swap(map_q[rsp_ctx_q], gen_q[rsp_ctx_q].k, rsp_pivot_q);
  assign gmd_next = gen_gmd_answer(
      gen_q[gmd_rsp_q.ctx], gmd_rsp_q.payload, layout[gmd_rsp_q.ctx].order
  );
  assign evd_next = evd_gen_answer(
      gen_q[evd_rsp_q.ctx], evd_rsp_q.payload, layout[evd_rsp_q.ctx].order
  );

  // Context table update
  always_comb begin
    phase_d = phase_q;
    job_d = job_q;
    gen_d = gen_q;
    map_d = map_q;
    next_d = next_q;
    spare_d = spare_q;
    aborted_d = aborted_q;
    live_d = live_q;
    iter_d = iter_q;
    status_d = status_q;
    need_pack_d = need_pack_q;
    packing_d = packing_q;

    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      logic hold_now;
      logic commit_now;
      logic sel_now;
      logic packed_now;
      logic answer_now;
      logic gmd_now;
      logic evd_now;
      logic done_now;
      logic taken;
      logic shift;
      hold_now = hold_valid_q && (hold_ctx_q == CTX_W'(x));
      commit_now = commit_valid_q && (commit_ctx_q == CTX_W'(x)) && (phase_q[x] != PH_DRAIN);
      sel_now = grant[x];
      packed_now = packed_valid && (packed_ctx == CTX_W'(x));
      answer_now = rsp_valid_q && (rsp_ctx_q == CTX_W'(x)) && (phase_q[x] == PH_DECIDE);
      gmd_now = gmd_valid_q && (gmd_rsp_q.ctx == CTX_W'(x)) && (phase_q[x] == PH_DECIDE);
      evd_now = evd_valid_q && (evd_rsp_q.ctx == CTX_W'(x)) && (phase_q[x] == PH_DECIDE);
      done_now = done_valid_q && (done_ctx_q == CTX_W'(x)) && (phase_q[x] == PH_HELD);

      // Pending bits and steps in flight
      retiring[x] = clear_valid && (clear_ctx == CTX_W'(x));
      cleared[x] = retiring[x] ? clear_mask : '0;
      scleared[x] = retiring[x] ? clear_smask : '0;
      dcleared[x] = retiring[x] ? clear_dmask : '0;
      pending_d[x] = pending_q[x] & ~cleared[x];
      spending_d[x] = spending_q[x] & ~scleared[x];
      dpending_d[x] = dpending_q[x] & ~dcleared[x];
      inflight_d[x] = inflight_q[x] - INFLIGHT_W'(retiring[x]);
      if (sel_now) begin
        case (next_q[x].kind)
          STEP_LOAD: begin
            pending_d[x] = '1;
          end
          STEP_COMPUTE: begin
            pending_d[x] |= next_q[x].touch;
            spending_d[x] |= next_q[x].stouch;
            dpending_d[x] |= next_q[x].dtouch;
          end
          default: ;
        endcase
        if (next_q[x].kind != STEP_STORE) begin
          inflight_d[x] += INFLIGHT_W'(1);
        end
      end

      // Keep up to two packed compute steps
      // The selected step counts as gone from its select on. A pack is asked
      // for while a place is free and the sequence has not stopped.
      taken = (sel_now || hold_now || commit_now) && (next_q[x].kind == STEP_COMPUTE);
      if (phase_q[x] == PH_COMPUTE && !packing_q[x]
          && !(spare_q[x].valid && next_q[x].valid && !taken)
          && gen_q[x].seg != SEG_DONE && !seg_decides(
              gen_q[x].seg
          )) begin
        need_pack_d[x] = 1'b1;
      end

      // Pick for packing and packed result
      // At the commit of a compute step the spare step moves up, and a step
      // handed over in the same cycle takes the place behind it.
      shift = commit_now && (commit_kind_q == STEP_COMPUTE);
      if (pick_valid && pick_ctx == CTX_W'(x)) begin
        need_pack_d[x] = 1'b0;
        packing_d[x]   = 1'b1;
      end
      if (shift) begin
        next_d[x] = spare_q[x];
        spare_d[x].valid = 1'b0;
      end
      if (packed_now) begin
        packing_d[x] = 1'b0;
        if (phase_q[x] == PH_COMPUTE) begin
          gen_d[x] = packed_gen;
          if (shift ? spare_q[x].valid : next_q[x].valid) begin
            spare_d[x] = packed_step;
          end else begin
            next_d[x] = packed_step;
          end
        end
      end

      // Phase
      // A start finds the context idle, where no branch below applies, so it
      // is taken after them. This keeps the start input off the generator
      // state and off the other branches.
      if (commit_now) begin
        case (commit_kind_q)
          STEP_LOAD: begin
            if (!commit_last_q) begin
              next_d[x] = transfer_step(STEP_LOAD, commit_index_q + 2'd1,
                                        commit_index_q + 2'd1 == STEP_IDX_W'(LAST_STEP));
            end else begin
              phase_d[x] = PH_COMPUTE;
              next_d[x].valid = 1'b0;
              need_pack_d[x] = 1'b1;
            end
          end
          STEP_COMPUTE: begin
            if (commit_done_q) begin
              phase_d[x] = PH_RESV;
            end else if (commit_decide_q) begin
              phase_d[x] = PH_DECIDE;
            end
          end
          default: begin
            if (!commit_last_q) begin
              next_d[x] = transfer_step(STEP_STORE, commit_index_q + 2'd1,
                                        commit_index_q + 2'd1 == STEP_IDX_W'(LAST_STEP));
            end else begin
              phase_d[x] = PH_FREE;
              next_d[x].valid = 1'b0;
            end
          end
        endcase
      end else if (abort_now[x]) begin
        phase_d[x] = PH_DRAIN;
        next_d[x].valid = 1'b0;
        spare_d[x].valid = 1'b0;
        need_pack_d[x] = 1'b0;
        aborted_d[x] = 1'b1;
      end else if (answer_now) begin
        phase_d[x] = PH_COMPUTE;
        map_d[x] = rsp_map;
        gen_d[x] = gen_resume(gen_q[x]);
        need_pack_d[x] = 1'b1;
      end else if (gmd_now && gmd_rsp_q.done) begin
        phase_d[x] = PH_RESV;
        job_d[x].flags = job_q[x].flags | gmd_rsp_q.flags;
        iter_d[x] = gmd_rsp_q.iterations;
      end else if (gmd_now && gmd_rsp_q.fallback) begin
        phase_d[x] = PH_REREAD;
      end else if (gmd_now) begin
        phase_d[x] = PH_COMPUTE;
        gen_d[x] = gmd_next;
        need_pack_d[x] = 1'b1;
      end else if (evd_now) begin
        // A final answer can still leave groups to run, such as the zeroing
        // of deflated elements. The job then ends with the last of them.
        gen_d[x] = evd_next;
        if (evd_rsp_q.done) begin
          job_d[x].flags = job_q[x].flags | evd_rsp_q.flags;
          iter_d[x] = evd_rsp_q.iterations;
        end
        if (evd_rsp_q.done && (evd_next.seg == SEG_DONE || seg_decides(evd_next.seg))) begin
          phase_d[x] = PH_RESV;
        end else begin
          phase_d[x] = PH_COMPUTE;
          need_pack_d[x] = 1'b1;
        end
      end else if (phase_q[x] == PH_DRAIN && inflight_q[x] == '0 && !packing_q[x]) begin
        phase_d[x] = PH_FREE;
      end else if (reread_valid_q && reread_ready_i && reread_ctx_q == CTX_W'(x)) begin
        phase_d[x] = PH_HELD;
      end else if (done_now && done_status_q == ST_OK) begin
        // Load the new input and run it as sorted QRD
        phase_d[x] = PH_LOAD;
        job_d[x].slot = done_slot_q;
        job_d[x].scale = done_scale_q;
        job_d[x].flags = done_flags_q | um_flags_t'(1 << FLAG_RANK_FALLBACK);
        gen_d[x] = gen_start(MODE_SQRD, 1'b0);
        map_d[x] = map_identity();
        next_d[x] = transfer_step(STEP_LOAD, '0, layout[x].order <= 4'd4);
      end else if (done_now) begin
        phase_d[x]   = PH_FREE;
        aborted_d[x] = 1'b1;
        status_d[x]  = done_status_q;
      end else if (resv_pick_valid && resv_pick == CTX_W'(x)) begin
        phase_d[x] = PH_RESV_OUT;
      end else if (resv_valid_q && resv_ready_i && resv_ctx_q == CTX_W'(x)) begin
        phase_d[x] = PH_STORE;
        next_d[x]  = transfer_step(STEP_STORE, '0, !layout[x].wide);
      end else if (free_pick_valid && free_pick == CTX_W'(x)) begin
        phase_d[x] = PH_IDLE;
        live_d[x]  = 1'b0;
      end

      // Start the generator from the registered job
      // The generator is set one cycle after the start to keep the start
      // input off it. The first load step is selected in the cycle after.
      if (starting_q[x]) begin
        gen_d[x] = gen_start(job_q[x].mode, job_q[x].flags[FLAG_ZERO_LINE],
                             job_q[x].shift_sel == SHIFT_WILKINSON);
      end

      // Take a start
      if (start_valid_i && active_q && phase_q[x] == PH_IDLE && start_i.ctx == CTX_W'(x)) begin
        phase_d[x] = PH_LOAD;
        job_d[x]   = start_i;
        if (start_i.mode == MODE_GMD && start_i.flags[FLAG_ZERO_LINE]) begin
          job_d[x].flags[FLAG_RANK_FALLBACK] = 1'b1;
        end
        iter_d[x] = '0;
        status_d[x] = ST_ABORTED;
        map_d[x] = map_identity();
        aborted_d[x] = 1'b0;
        live_d[x] = 1'b1;
        next_d[x] = transfer_step(STEP_LOAD, '0, start_i.order <= 4'd4);
      end

      // Ready for the next select
      // A context in the hold or commit stage is not ready, because its
      // pre-packed step is stale. The selection of this cycle is left out of
      // the ready bit, to keep the arbiter off this path, and is masked in the
      // next cycle.
      ready_d[x] = 1'b0;
      if (next_q[x].valid && !hold_now && !commit_now) begin
        case (next_q[x].kind)
          STEP_LOAD: ready_d[x] = 1'b1;
          STEP_COMPUTE:
          ready_d[x] = (phase_q[x] == PH_COMPUTE)
                    && ((next_q[x].touch & pending_q[x] & ~cleared[x]) == '0)
                    && ((next_q[x].stouch & spending_q[x] & ~scleared[x]) == '0)
                    && ((next_q[x].dtouch & dpending_q[x] & ~dcleared[x]) == '0)
                    && !abort_now[x];
          default: ready_d[x] = (inflight_q[x] == INFLIGHT_W'(retiring[x]));
        endcase
      end
    end
  end

  // Context table registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= {NUM_CTX{PH_IDLE}};
      pending_q <= '0;
      spending_q <= '0;
      dpending_q <= '0;
      inflight_q <= '0;
      aborted_q <= '0;
      live_q <= '0;
      ready_q <= '0;
      iter_q <= '0;
      status_q <= {NUM_CTX{ST_ABORTED}};
      need_pack_q <= '0;
      packing_q <= '0;
      last_sel_q <= '0;
      rr_mask_q <= '1;
      next_q <= '0;
      spare_q <= '0;
    end else begin
      phase_q <= phase_d;
      pending_q <= pending_d;
      spending_q <= spending_d;
      dpending_q <= dpending_d;
      inflight_q <= inflight_d;
      aborted_q <= aborted_d;
      live_q <= live_d;
      ready_q <= ready_d;
      iter_q <= iter_d;
      status_q <= status_d;
      need_pack_q <= need_pack_d;
      packing_q <= packing_d;
      last_sel_q <= grant;
      if (sel_valid) begin
        rr_mask_q <= spread_up(grant << 1);
      end
      next_q  <= next_d;
      spare_q <= spare_d;
    end
  end

  always_ff @(posedge clk_i) begin
    job_q <= job_d;
    gen_q <= gen_d;
    map_q <= map_d;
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
    flight_clear_q <= {flight_clear_q[FLIGHT_DEPTH-2:0], sel_clear};
    flight_sclear_q <= {flight_sclear_q[FLIGHT_DEPTH-2:0], sel_sset};
    flight_dclear_q <= {flight_dclear_q[FLIGHT_DEPTH-2:0], sel_dset};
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

  // Ask for the pivot choice once the deciding step is committed
  // A context aborted since the select asks all the same, because its
  // deciding step still issues. The answer is then dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_req_valid_q <= 1'b0;
    end else begin
      dec_req_valid_q <= commit_valid_q && (commit_kind_q == STEP_COMPUTE) && commit_decide_q;
    end
  end

  always_comb begin
    case (gen_q[commit_ctx_q].seg)
      SEG_RANK: commit_point = DEC_RANK;
      SEG_ROUND, SEG_START: commit_point = DEC_ROUND;
      SEG_WINDOW: commit_point = DEC_WINDOW;
      default: commit_point = DEC_PIVOT;
    endcase
  end

  always_ff @(posedge clk_i) begin
    dec_req_q.ctx <= commit_ctx_q;
    dec_req_q.mode <= job_q[commit_ctx_q].mode;
    dec_req_q.point <= commit_point;
    dec_req_q.order <= job_q[commit_ctx_q].order;
    dec_req_q.k <= gen_q[commit_ctx_q].k;
    dec_req_q.pair <= gen_q[commit_ctx_q].pair;
    dec_req_q.round <= gen_q[commit_ctx_q].round;
  end

  assign dec_req_valid_o = dec_req_valid_q;
  assign dec_req_o = dec_req_q;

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

  assign step_valid_o = issue_valid;
  assign step_o.issue = issue;
  assign step_o.write = write;
  assign load_req_valid_o = load_req_valid_q;
  assign load_req_o = load_req_q;

  // Store reservation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid_q <= 1'b0;
      resv_rr_q <= '0;
    end else begin
      if (resv_valid_q && resv_ready_i) begin
        resv_valid_q <= 1'b0;
      end else if (resv_pick_valid) begin
        resv_valid_q <= 1'b1;
        resv_rr_q <= resv_pick + CTX_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (resv_found) begin
      resv_ctx_q <= resv_pick;
      resv_q.ctx <= resv_pick;
      resv_q.job <= job_q[resv_pick].job;
      resv_q.mode <= job_q[resv_pick].mode;
      resv_q.order <= job_q[resv_pick].order;
      resv_q.out_fmt <= job_q[resv_pick].out_fmt;
      resv_q.scale <= job_q[resv_pick].scale;
      resv_q.flags <= job_q[resv_pick].flags;
      resv_q.perm <= (gen_q[resv_pick].mode == MODE_SQRD) ? map_perm(
          map_q[resv_pick], job_q[resv_pick].order
      ) : '0;
      resv_q.iterations <= iter_q[resv_pick];
      resv_q.out_addr <= job_q[resv_pick].out_addr;
    end
  end

  assign resv_valid_o = resv_valid_q;
  assign resv_o = resv_q;

  // Context release
  // The in-flight count of a draining context drops ISSUE_LEAD cycles before
  // its last write. The release takes one more register than the pick needs,
  // so it leaves in the cycle of that write at the earliest, and a new start
  // of the context comes after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      fin_valid_q <= 1'b0;
      free_out_valid_q <= 1'b0;
      fin_out_valid_q <= 1'b0;
      free_rr_q <= '0;
    end else begin
      free_valid_q <= free_pick_valid;
      fin_valid_q <= free_pick_valid && aborted_q[free_pick];
      free_out_valid_q <= free_valid_q;
      fin_out_valid_q <= fin_valid_q;
      if (free_pick_valid) begin
        free_rr_q <= free_pick + CTX_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    free_ctx_q <= free_pick;
    fin_q.job <= job_q[free_pick].job;
    fin_q.status <= status_q[free_pick];
    fin_q.flags <= job_q[free_pick].flags;
    fin_q.perm <= '0;
    fin_q.iterations <= '0;
    free_out_ctx_q <= free_ctx_q;
    fin_out_q <= fin_q;
  end

  // Re-read request and answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reread_valid_q <= 1'b0;
      reread_rr_q <= '0;
      done_valid_q <= 1'b0;
    end else begin
      if (reread_valid_q && reread_ready_i) begin
        reread_valid_q <= 1'b0;
      end else if (reread_pick_valid) begin
        reread_valid_q <= 1'b1;
        reread_rr_q <= reread_pick + CTX_W'(1);
      end
      done_valid_q <= reread_done_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reread_pick_valid) begin
      reread_ctx_q <= reread_pick;
    end
    done_ctx_q <= reread_done_ctx_i;
    done_status_q <= reread_done_status_i;
    done_slot_q <= reread_done_slot_i;
    done_scale_q <= reread_done_scale_i;
    done_flags_q <= reread_done_flags_i;
  end

  assign reread_valid_o = reread_valid_q;
  assign reread_ctx_o = reread_ctx_q;
  assign reread_job_o = job_q[reread_ctx_q].job;
  assign reread_ring_o = job_q[reread_ctx_q].ring;
  assign reread_order_o = job_q[reread_ctx_q].order;
  assign reread_fmt_o = job_q[reread_ctx_q].in_fmt;
  assign reread_block_exp_o = job_q[reread_ctx_q].block_exp;
  assign reread_addr_o = job_q[reread_ctx_q].in_addr;

  assign ctx_free_valid_o = free_out_valid_q;
  assign ctx_free_o = free_out_ctx_q;
  assign fin_valid_o = fin_out_valid_q;
  assign fin_o = fin_out_q;

  // Invariants
  `UM_ASSERT(
      seq_no_pending_read,
      sel_valid && sel_next.kind == STEP_COMPUTE |-> (sel_next.touch & pending_q[sel_ctx]) == '0)
  `UM_ASSERT(seq_select_packed, sel_valid |-> sel_next.valid)
  `UM_ASSERT(seq_store_idle, sel_valid && sel_next.kind == STEP_STORE |-> inflight_q[sel_ctx] == '0)
  `UM_ASSERT(seq_not_consecutive, sel_valid && hold_valid_q |-> sel_ctx != hold_ctx_q)
  `UM_ASSERT(seq_not_committing, sel_valid && commit_valid_q |-> sel_ctx != commit_ctx_q)
  `UM_ASSERT(seq_start_idle, start_accept |-> !live_q[start_i.ctx])
  `UM_ASSERT(seq_start_mode,
             start_accept |-> start_i.mode inside {MODE_QRD, MODE_SQRD, MODE_GMD, MODE_EVD})
  `UM_ASSERT(seq_start_order,
             start_accept |-> start_i.order >= 4'(ORDER_MIN) && start_i.order <= 4'(ORDER_MAX))
  `UM_ASSERT(seq_free_live, free_pick_valid |-> live_q[free_pick])
  `UM_ASSERT(
      seq_free_drained,
      free_pick_valid |-> inflight_q[free_pick] == '0 && pending_q[free_pick] == '0 && spending_q[free_pick] == '0 && dpending_q[free_pick] == '0 && !packing_q[free_pick] && !need_pack_q[free_pick])
  `UM_ASSERT(
      seq_no_pending_entry,
      sel_valid && sel_next.kind == STEP_COMPUTE |-> (sel_next.stouch & spending_q[sel_ctx]) == '0 && (sel_next.dtouch & dpending_q[sel_ctx]) == '0)
  `UM_ASSERT(seq_decide_silent, sel_valid |-> phase_q[sel_ctx] != PH_DECIDE)
  `UM_ASSERT(seq_pack_computing, packed_valid |-> phase_q[packed_ctx] inside {PH_COMPUTE, PH_DRAIN})
  `UM_ASSERT(seq_pack_alone, pick_valid |-> !packing_q[pick_ctx])
  `UM_ASSERT(
      seq_spare_behind,
      pick_valid |-> !spare_q[pick_ctx].valid || sel_valid && sel_ctx == pick_ctx || hold_valid_q && hold_ctx_q == pick_ctx || commit_valid_q && commit_ctx_q == pick_ctx)
  `UM_ASSERT(seq_write_slot, clear_valid |-> ##(ISSUE_LEAD-1) write.valid && write.ctx == $past
                             (clear_ctx, ISSUE_LEAD - 1))
  `UM_ASSERT(seq_write_expected, write.valid |-> $past(clear_valid, ISSUE_LEAD - 1))
  `UM_ASSERT(seq_writeback_slot, clear_valid |-> ##ISSUE_LEAD wb_i.valid && wb_i.ctx == $past
                                 (clear_ctx, ISSUE_LEAD))
  `UM_ASSERT(seq_writeback_expected, wb_i.valid |-> $past(clear_valid, ISSUE_LEAD)
                                     && wb_i.kind == $past(clear_kind, ISSUE_LEAD))
  `UM_ASSERT(seq_resv_stable, resv_valid_q && !resv_ready_i |=> resv_valid_q && $stable(resv_q))
  `UM_ASSERT(
      seq_start_alone,
      start_accept |-> !(hold_valid_q && hold_ctx_q == start_i.ctx) && !(commit_valid_q && commit_ctx_q == start_i.ctx) && !starting_q[start_i.ctx])
  `UM_ASSERT(seq_load_req_issue, load_req_valid_q == (issue_valid && issue.kind == STEP_LOAD))
  `UM_ASSERT(seq_free_after_write,
             free_out_valid_q |-> !(write.valid && write.ctx == free_out_ctx_q))
  `UM_ASSERT(seq_reread_held, reread_valid_q |-> phase_q[reread_ctx_q] == PH_REREAD)
  `UM_ASSERT(seq_reread_answer, done_valid_q |-> phase_q[done_ctx_q] == PH_HELD)

  for (genvar x = 0; x < NUM_CTX; x++) begin : g_ctx_check
    `UM_ASSERT(seq_inflight_no_wrap,
               sel_valid && sel_ctx == CTX_W'(x) && sel_next.kind != STEP_STORE
               |-> inflight_q[x] != INFLIGHT_MAX)
    `UM_ASSERT(seq_inflight_no_underflow,
               clear_valid && clear_ctx == CTX_W'(x) |-> inflight_q[x] != '0)
    `UM_ASSERT(seq_idle_until_start, !live_q[x] |-> phase_q[x] == PH_IDLE)
    `UM_ASSERT(seq_starting_alone,
               starting_q[x] |-> phase_q[x] == PH_LOAD && !(hold_valid_q && hold_ctx_q == CTX_W'(x))
               && !(commit_valid_q && commit_ctx_q == CTX_W'(x)))
  end

endmodule
