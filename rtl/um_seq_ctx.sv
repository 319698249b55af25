// Sequencer context table

module um_seq_ctx
  import um_pkg::*;
  import um_step_pkg::*;
  import um_seq_gmd_pkg::*;
  import um_seq_evd_pkg::*;
  import um_seq_gen_pkg::*;
  import um_seq_flow_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NUM_RINGS-1:0] ring_aborting_i,

    // Context start
    input  logic          start_valid_i,
    output logic          start_ready_o,
    input  um_ctx_start_t start_i,

    // Select, hold and commit stages
    input logic          [NUM_CTX-1:0] grant_i,
    input logic                        hold_valid_i,
    input um_ctx_id_t                  hold_ctx_i,
    input logic                        commit_valid_i,
    input um_ctx_id_t                  commit_ctx_i,
    input um_step_kind_e               commit_kind_i,
    input um_step_idx_t                commit_index_i,
    input logic                        commit_last_i,
    input logic                        commit_done_i,
    input logic                        commit_decide_i,

    // Pending clear and retirement of the steps in flight
    input logic            clear_valid_i,
    input um_ctx_id_t      clear_ctx_i,
    input um_elem_mask_t   clear_mask_i,
    input um_scalar_mask_t clear_smask_i,
    input um_dir_mask_t    clear_dmask_i,
    input logic            retire_valid_i,
    input um_ctx_id_t      retire_ctx_i,

    // Packer
    output logic       pick_valid_o,
    output um_ctx_id_t pick_ctx_o,
    output um_gen_t    pick_gen_o,
    output um_map_t    pick_map_o,
    output um_order_t  pick_order_o,
    output logic       pick_wide_o,
    input  logic       packed_valid_i,
    input  um_ctx_id_t packed_ctx_i,
    input  um_packed_t packed_step_i,
    input  um_gen_t    packed_gen_i,

    // Decision answers
    input logic        rsp_valid_i,
    input um_ctx_id_t  rsp_ctx_i,
    input um_map_t     rsp_map_i,
    input logic        gmd_valid_i,
    input um_dec_rsp_t gmd_rsp_i,
    input um_gen_t     gmd_next_i,
    input logic        evd_valid_i,
    input um_dec_rsp_t evd_rsp_i,
    input um_gen_t     evd_next_i,

    // Reservation, release and re-read
    input logic           resv_pick_valid_i,
    input um_ctx_id_t     resv_pick_i,
    input logic           resv_valid_i,
    input logic           resv_ready_i,
    input um_ctx_id_t     resv_ctx_i,
    input logic           free_pick_valid_i,
    input um_ctx_id_t     free_pick_i,
    input logic           reread_valid_i,
    input logic           reread_ready_i,
    input um_ctx_id_t     reread_ctx_i,
    input logic           done_valid_i,
    input um_ctx_id_t     done_ctx_i,
    input um_status_e     done_status_i,
    input um_stage_slot_t done_slot_i,
    input um_scale_t      done_scale_i,
    input um_flags_t      done_flags_i,

    // Context state
    output um_phase_e       [  NUM_CTX-1:0] phase_o,
    output um_ctx_start_t   [  NUM_CTX-1:0] job_o,
    output um_gen_t         [  NUM_CTX-1:0] gen_o,
    output um_map_t         [  NUM_CTX-1:0] map_o,
    output um_packed_t      [  NUM_CTX-1:0] next_o,
    output um_packed_t      [  NUM_CTX-1:0] spare_o,
    output um_elem_mask_t   [  NUM_CTX-1:0] pending_o,
    output um_scalar_mask_t [  NUM_CTX-1:0] spending_o,
    output um_dir_mask_t    [  NUM_CTX-1:0] dpending_o,
    output logic            [  NUM_CTX-1:0] need_pack_o,
    output logic            [  NUM_CTX-1:0] packing_o,
    output inflight_vec_t                   inflight_o,
    output logic            [  NUM_CTX-1:0] aborted_o,
    output logic            [  NUM_CTX-1:0] live_o,
    output logic            [  NUM_CTX-1:0] ready_o,
    output um_iter_t        [  NUM_CTX-1:0] iter_o,
    output um_status_e      [  NUM_CTX-1:0] status_o,
    output um_layout_t      [  NUM_CTX-1:0] layout_o,
    output logic            [  NUM_CTX-1:0] abort_now_o,
    output logic            [NUM_RINGS-1:0] aborting_o
);

  `include "um_assert.svh"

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
  inflight_vec_t inflight_q, inflight_d;
  ctx_vec_t aborted_q, aborted_d;
  ctx_vec_t live_q, live_d;
  ctx_vec_t ready_q, ready_d;
  um_iter_t [NUM_CTX-1:0] iter_q, iter_d;
  um_status_e [NUM_CTX-1:0] status_q, status_d;
  um_layout_t      [  NUM_CTX-1:0] layout;
  ctx_vec_t                        abort_now;
  logic            [NUM_RINGS-1:0] aborting_q;
  ctx_vec_t                        retiring;
  ctx_vec_t                        clearing;
  um_elem_mask_t   [  NUM_CTX-1:0] cleared;
  um_scalar_mask_t [  NUM_CTX-1:0] scleared;
  um_dir_mask_t    [  NUM_CTX-1:0] dcleared;

  // Packer pick and starts
  logic                            pick_valid;
  um_ctx_id_t                      pick_ctx;
  um_gen_t                         pick_gen;
  um_map_t                         pick_map;
  um_order_t                       pick_order;
  logic                            pick_wide;
  logic                            rr_valid;
  um_ctx_id_t                      rr_ctx;
  logic                            chain_pick;
  logic                            pivot_pick;
  logic                            gmd_pick;
  logic                            evd_pick;
  logic                            answer_pick;
  logic                            forced_pick;
  um_ctx_id_t                      forced_ctx;
  um_gen_t                         forced_gen;
  um_map_t                         forced_map;
  um_ctx_id_t                      pick_rr_q;
  logic                            start_accept;
  ctx_vec_t                        starting_q;
  logic                            active_q;

  // Fields of a packed step that decide its ready bit
  typedef struct packed {
    um_step_kind_e   kind;
    um_elem_mask_t   touch;
    um_scalar_mask_t stouch;
    um_dir_mask_t    dtouch;
  } view_t;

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

  // Pick a context whose next step is to be packed
  always_comb begin
    logic [CTX_W:0] pick;
    pick = rr_pick(need_pack_q, pick_rr_q);
    rr_valid = pick[CTX_W];
    rr_ctx = pick[CTX_W-1:0];
  end

  // Pack at once after an answer that resumes the sequence
  // The answered context takes the pick ahead of the round robin, with the
  // generator state and column map after the answer, so that it does not
  // queue behind contexts that still hold a packed step. A final EVD answer
  // is left to the round robin, because whether groups remain depends on
  // the generator state after it. Answers of the three units can meet in a
  // cycle, and the ones not picked ask for a pack as usual.
  assign pivot_pick = rsp_valid_i && (phase_q[rsp_ctx_i] == PH_DECIDE) && !abort_now[rsp_ctx_i];
  assign gmd_pick = gmd_valid_i && !gmd_rsp_i.done && !gmd_rsp_i.fallback
                 && (phase_q[gmd_rsp_i.ctx] == PH_DECIDE) && !abort_now[gmd_rsp_i.ctx];
  assign evd_pick = evd_valid_i && !evd_rsp_i.done && (phase_q[evd_rsp_i.ctx] == PH_DECIDE)
                 && !abort_now[evd_rsp_i.ctx];
  assign answer_pick = pivot_pick || gmd_pick || evd_pick;

  // Chain a pack behind the one handed over
  // The context is picked again in the hand-over cycle, from the generator
  // state after the handed step, when a place stays free behind it. The
  // step in the select or hold stage counts as gone, as for the request bit.
  always_comb begin
    logic committed;
    logic to_spare;
    logic next_gone;
    committed = commit_valid_i && commit_ctx_i == packed_ctx_i;
    to_spare = (committed && commit_kind_i == STEP_COMPUTE) ? spare_q[packed_ctx_i].valid
                                                            : next_q[packed_ctx_i].valid;
    next_gone = (grant_i[packed_ctx_i] || (hold_valid_i && hold_ctx_i == packed_ctx_i))
             && next_q[packed_ctx_i].kind == STEP_COMPUTE;
    chain_pick = packed_valid_i && (phase_q[packed_ctx_i] == PH_COMPUTE)
              && !abort_now[packed_ctx_i] && !(committed && (commit_done_i || commit_decide_i))
              && packed_gen_i.seg != SEG_DONE && !seg_decides(packed_gen_i.seg)
              && (!to_spare || next_gone);
  end

  // Forced pick of a pivot or EVD answer or of the chained context
  // The context is known from registered signals, so its state is read apart
  // from that of the round-robin context, and the chain condition, which
  // settles late, steers only the multiplexers behind both reads.
  assign forced_pick = pivot_pick || evd_pick || (chain_pick && !rr_valid);

  always_comb begin
    if (evd_pick) begin
      forced_ctx = evd_rsp_i.ctx;
      forced_gen = evd_next_i;
      forced_map = map_q[evd_rsp_i.ctx];
    end else if (pivot_pick) begin
      forced_ctx = rsp_ctx_i;
      forced_gen = gen_resume(gen_q[rsp_ctx_i]);
      forced_map = rsp_map_i;
    end else begin
      forced_ctx = packed_ctx_i;
      forced_gen = packed_gen_i;
      forced_map = map_q[packed_ctx_i];
    end
  end

  // Pick the GMD answer, a forced context or the round robin
  // The GMD answer is applied last, because its generator state is the
  // deepest input of the pick.
  always_comb begin
    pick_valid = gmd_pick || forced_pick || rr_valid;
    if (gmd_pick) begin
      pick_ctx   = gmd_rsp_i.ctx;
      pick_gen   = gmd_next_i;
      pick_map   = map_q[gmd_rsp_i.ctx];
      pick_order = layout[gmd_rsp_i.ctx].order;
      pick_wide  = layout[gmd_rsp_i.ctx].wide;
    end else if (forced_pick) begin
      pick_ctx   = forced_ctx;
      pick_gen   = forced_gen;
      pick_map   = forced_map;
      pick_order = layout[forced_ctx].order;
      pick_wide  = layout[forced_ctx].wide;
    end else begin
      pick_ctx   = rr_ctx;
      pick_gen   = gen_q[rr_ctx];
      pick_map   = map_q[rr_ctx];
      pick_order = layout[rr_ctx].order;
      pick_wide  = layout[rr_ctx].wide;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_rr_q <= '0;
    end else if (rr_valid && !answer_pick) begin
      pick_rr_q <= rr_ctx + CTX_W'(1);
    end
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
      view_t fresh;
      logic fresh_valid;
      logic use_spare;
      logic use_packed;
      logic ending;
      hold_now = hold_valid_i && (hold_ctx_i == CTX_W'(x));
      commit_now = commit_valid_i && (commit_ctx_i == CTX_W'(x)) && (phase_q[x] != PH_DRAIN);
      sel_now = grant_i[x];
      packed_now = packed_valid_i && (packed_ctx_i == CTX_W'(x));
      answer_now = rsp_valid_i && (rsp_ctx_i == CTX_W'(x)) && (phase_q[x] == PH_DECIDE);
      gmd_now = gmd_valid_i && (gmd_rsp_i.ctx == CTX_W'(x)) && (phase_q[x] == PH_DECIDE);
      evd_now = evd_valid_i && (evd_rsp_i.ctx == CTX_W'(x)) && (phase_q[x] == PH_DECIDE);
      done_now = done_valid_i && (done_ctx_i == CTX_W'(x)) && (phase_q[x] == PH_HELD);

      // Pending bits and steps in flight
      // The pending bits clear STEP_FWD_DEPTH cycles before the step retires,
      // because a dependent step reads the write through forwarding, while a
      // store step and the release wait for the retirement.
      clearing[x] = clear_valid_i && (clear_ctx_i == CTX_W'(x));
      retiring[x] = retire_valid_i && (retire_ctx_i == CTX_W'(x));
      cleared[x] = clearing[x] ? clear_mask_i : '0;
      scleared[x] = clearing[x] ? clear_smask_i : '0;
      dcleared[x] = clearing[x] ? clear_dmask_i : '0;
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
      shift = commit_now && (commit_kind_i == STEP_COMPUTE);
      if (shift) begin
        next_d[x] = spare_q[x];
        spare_d[x].valid = 1'b0;
      end
      if (packed_now) begin
        packing_d[x] = 1'b0;
        if (phase_q[x] == PH_COMPUTE) begin
          gen_d[x] = packed_gen_i;
          if (shift ? spare_q[x].valid : next_q[x].valid) begin
            spare_d[x] = packed_step_i;
          end else begin
            next_d[x] = packed_step_i;
          end
        end
      end
      if (pick_valid && pick_ctx == CTX_W'(x)) begin
        need_pack_d[x] = 1'b0;
        packing_d[x]   = 1'b1;
      end

      // Phase
      // A start finds the context idle, where no branch below applies, so it
      // is taken after them. This keeps the start input off the generator
      // state and off the other branches.
      if (commit_now) begin
        case (commit_kind_i)
          STEP_LOAD: begin
            if (!commit_last_i) begin
              next_d[x] = transfer_step(STEP_LOAD, commit_index_i + 2'd1,
                                        commit_index_i + 2'd1 == STEP_IDX_W'(LAST_STEP));
            end else begin
              phase_d[x] = PH_COMPUTE;
              next_d[x].valid = 1'b0;
              need_pack_d[x] = 1'b1;
            end
          end
          STEP_COMPUTE: begin
            if (commit_done_i) begin
              phase_d[x] = PH_RESV;
            end else if (commit_decide_i) begin
              phase_d[x] = PH_DECIDE;
            end
          end
          default: begin
            if (!commit_last_i) begin
              next_d[x] = transfer_step(STEP_STORE, commit_index_i + 2'd1,
                                        commit_index_i + 2'd1 == STEP_IDX_W'(LAST_STEP));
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
        map_d[x] = rsp_map_i;
        gen_d[x] = gen_resume(gen_q[x]);
        need_pack_d[x] = !(pick_valid && pick_ctx == CTX_W'(x));
      end else if (gmd_now && gmd_rsp_i.done) begin
        phase_d[x] = PH_RESV;
        job_d[x].flags = job_q[x].flags | gmd_rsp_i.flags;
        iter_d[x] = gmd_rsp_i.iterations;
      end else if (gmd_now && gmd_rsp_i.fallback) begin
        phase_d[x] = PH_REREAD;
      end else if (gmd_now) begin
        phase_d[x] = PH_COMPUTE;
        gen_d[x] = gmd_next_i;
        need_pack_d[x] = !(pick_valid && pick_ctx == CTX_W'(x));
      end else if (evd_now) begin
        // A final answer can still leave groups to run, such as the zeroing
        // of deflated elements. The job then ends with the last of them.
        gen_d[x] = evd_next_i;
        if (evd_rsp_i.done) begin
          job_d[x].flags = job_q[x].flags | evd_rsp_i.flags;
          iter_d[x] = evd_rsp_i.iterations;
        end
        if (evd_rsp_i.done && (evd_next_i.seg == SEG_DONE || seg_decides(evd_next_i.seg))) begin
          phase_d[x] = PH_RESV;
        end else begin
          phase_d[x] = PH_COMPUTE;
          need_pack_d[x] = !(pick_valid && pick_ctx == CTX_W'(x));
        end
      end else if (phase_q[x] == PH_DRAIN && inflight_q[x] == '0 && !packing_q[x]) begin
        phase_d[x] = PH_FREE;
      end else if (reread_valid_i && reread_ready_i && reread_ctx_i == CTX_W'(x)) begin
        phase_d[x] = PH_HELD;
      end else if (done_now && done_status_i == ST_OK) begin
        // Load the new input and run it as sorted QRD
        phase_d[x] = PH_LOAD;
        job_d[x].slot = done_slot_i;
        job_d[x].scale = done_scale_i;
        job_d[x].flags = done_flags_i | um_flags_t'(1 << FLAG_RANK_FALLBACK);
        gen_d[x] = gen_start(MODE_SQRD, 1'b0);
        map_d[x] = map_identity();
        next_d[x] = transfer_step(STEP_LOAD, '0, layout[x].order <= 4'd4);
      end else if (done_now) begin
        phase_d[x]   = PH_FREE;
        aborted_d[x] = 1'b1;
        status_d[x]  = done_status_i;
      end else if (resv_pick_valid_i && resv_pick_i == CTX_W'(x)) begin
        phase_d[x] = PH_RESV_OUT;
      end else if (resv_valid_i && resv_ready_i && resv_ctx_i == CTX_W'(x)) begin
        phase_d[x] = PH_STORE;
        next_d[x]  = transfer_step(STEP_STORE, '0, !layout[x].wide);
      end else if (free_pick_valid_i && free_pick_i == CTX_W'(x)) begin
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
      // A context in the hold stage is not ready, because its pre-packed step
      // is stale. In the commit stage the step behind, which moves up, is
      // checked instead, and a step handed over to an empty place is checked
      // in its hand-over cycle. The selection of this cycle is left out of the
      // ready bit, to keep the arbiter off this path, and is masked in the
      // next cycle.
      ending = commit_now && (commit_done_i || commit_decide_i);
      use_spare = shift && spare_q[x].valid && !ending;
      use_packed = !use_spare && packed_now && packed_step_i.valid && !hold_now && !ending
                && !(shift ? spare_q[x].valid : next_q[x].valid);
      fresh_valid = use_spare || use_packed || (next_q[x].valid && !hold_now && !commit_now);
      if (use_spare) begin
        fresh = '{spare_q[x].kind, spare_q[x].touch, spare_q[x].stouch, spare_q[x].dtouch};
      end else if (use_packed) begin
        fresh = '{packed_step_i.kind, packed_step_i.touch, packed_step_i.stouch,
                  packed_step_i.dtouch};
      end else begin
        fresh = '{next_q[x].kind, next_q[x].touch, next_q[x].stouch, next_q[x].dtouch};
      end
      ready_d[x] = 1'b0;
      if (fresh_valid) begin
        case (fresh.kind)
          STEP_LOAD: ready_d[x] = 1'b1;
          STEP_COMPUTE:
          ready_d[x] = (phase_q[x] == PH_COMPUTE)
                    && ((fresh.touch & pending_q[x] & ~cleared[x]) == '0)
                    && ((fresh.stouch & spending_q[x] & ~scleared[x]) == '0)
                    && ((fresh.dtouch & dpending_q[x] & ~dcleared[x]) == '0)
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
      next_q <= next_d;
      spare_q <= spare_d;
    end
  end

  always_ff @(posedge clk_i) begin
    job_q <= job_d;
    gen_q <= gen_d;
    map_q <= map_d;
  end

  // Context state out
  assign pick_valid_o = pick_valid;
  assign pick_ctx_o = pick_ctx;
  assign pick_gen_o = pick_gen;
  assign pick_map_o = pick_map;
  assign pick_order_o = pick_order;
  assign pick_wide_o = pick_wide;
  assign phase_o = phase_q;
  assign job_o = job_q;
  assign gen_o = gen_q;
  assign map_o = map_q;
  assign next_o = next_q;
  assign spare_o = spare_q;
  assign pending_o = pending_q;
  assign spending_o = spending_q;
  assign dpending_o = dpending_q;
  assign need_pack_o = need_pack_q;
  assign packing_o = packing_q;
  assign inflight_o = inflight_q;
  assign aborted_o = aborted_q;
  assign live_o = live_q;
  assign ready_o = ready_q;
  assign iter_o = iter_q;
  assign status_o = status_q;
  assign layout_o = layout;
  assign abort_now_o = abort_now;
  assign aborting_o = aborting_q;

  logic unused_answer;
  assign unused_answer = ^{gmd_rsp_i.payload, evd_rsp_i.payload, evd_rsp_i.fallback};

  // Invariants
  `UM_ASSERT(seq_start_idle, start_accept |-> !live_q[start_i.ctx])
  `UM_ASSERT(seq_start_mode,
             start_accept |-> start_i.mode inside {MODE_QRD, MODE_SQRD, MODE_GMD, MODE_EVD})
  `UM_ASSERT(seq_start_order,
             start_accept |-> start_i.order >= 4'(ORDER_MIN) && start_i.order <= 4'(ORDER_MAX))
  `UM_ASSERT(seq_pack_alone,
             pick_valid |-> !packing_q[pick_ctx] || (packed_valid_i && packed_ctx_i == pick_ctx))
  `UM_ASSERT(
      seq_start_alone,
      start_accept |-> !(hold_valid_i && hold_ctx_i == start_i.ctx) && !(commit_valid_i && commit_ctx_i == start_i.ctx) && !starting_q[start_i.ctx])

  for (genvar x = 0; x < NUM_CTX; x++) begin : g_ctx_check
    `UM_ASSERT(seq_inflight_no_underflow,
               retire_valid_i && retire_ctx_i == CTX_W'(x) |-> inflight_q[x] != '0)
    `UM_ASSERT(seq_idle_until_start, !live_q[x] |-> phase_q[x] == PH_IDLE)
    `UM_ASSERT(seq_starting_alone,
               starting_q[x] |-> phase_q[x] == PH_LOAD && !(hold_valid_i && hold_ctx_i == CTX_W'(x))
               && !(commit_valid_i && commit_ctx_i == CTX_W'(x)))
  end

endmodule
