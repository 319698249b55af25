// Sequencer reservation, release and re-read

module um_seq_release
  import um_pkg::*;
  import um_step_pkg::*;
  import um_seq_flow_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Context state
    input um_phase_e     [  NUM_CTX-1:0] phase_i,
    input um_ctx_start_t [  NUM_CTX-1:0] job_i,
    input um_gen_t       [  NUM_CTX-1:0] gen_i,
    input um_map_t       [  NUM_CTX-1:0] map_i,
    input um_iter_t      [  NUM_CTX-1:0] iter_i,
    input um_status_e    [  NUM_CTX-1:0] status_i,
    input logic          [  NUM_CTX-1:0] aborted_i,
    input logic          [  NUM_CTX-1:0] packing_i,
    input inflight_vec_t                 inflight_i,
    input logic          [NUM_RINGS-1:0] aborting_i,

    // Store reservation
    output logic           resv_valid_o,
    input  logic           resv_ready_i,
    output um_store_resv_t resv_o,
    output um_ctx_id_t     resv_ctx_o,
    output logic           resv_pick_valid_o,
    output um_ctx_id_t     resv_pick_o,

    // Context release
    output logic        free_pick_valid_o,
    output um_ctx_id_t  free_pick_o,
    output logic        free_valid_o,
    output um_ctx_id_t  free_ctx_o,
    output logic        ctx_free_valid_o,
    output um_ctx_id_t  ctx_free_o,
    output logic        fin_valid_o,
    output um_job_fin_t fin_o,

    // Re-read request
    output logic             reread_valid_o,
    input  logic             reread_ready_i,
    output um_ctx_id_t       reread_ctx_o,
    output um_job_id_t       reread_job_o,
    output um_ring_t         reread_ring_o,
    output um_order_t        reread_order_o,
    output um_in_fmt_e       reread_fmt_o,
    output logic       [7:0] reread_block_exp_o,
    output um_addr_t         reread_addr_o,

    // Re-read answer
    input  logic           reread_done_valid_i,
    input  um_ctx_id_t     reread_done_ctx_i,
    input  um_status_e     reread_done_status_i,
    input  um_stage_slot_t reread_done_slot_i,
    input  um_scale_t      reread_done_scale_i,
    input  um_flags_t      reread_done_flags_i,
    output logic           done_valid_o,
    output um_ctx_id_t     done_ctx_o,
    output um_status_e     done_status_o,
    output um_stage_slot_t done_slot_o,
    output um_scale_t      done_scale_o,
    output um_flags_t      done_flags_o
);

  `include "um_assert.svh"

  // Reservation and release
  logic           resv_valid_q;
  um_ctx_id_t     resv_ctx_q;
  um_store_resv_t resv_q;
  logic           resv_found;
  logic           resv_pick_valid;
  um_ctx_id_t     resv_pick;
  um_ctx_id_t     resv_rr_q;
  logic           free_pick_valid;
  um_ctx_id_t     free_pick;
  um_ctx_id_t     free_rr_q;
  logic           free_valid_q;
  um_ctx_id_t     free_ctx_q;
  logic           fin_valid_q;
  um_job_fin_t    fin_q;
  logic           free_out_valid_q;
  um_ctx_id_t     free_out_ctx_q;
  logic           fin_out_valid_q;
  um_job_fin_t    fin_out_q;

  // Re-read
  logic           reread_valid_q;
  um_ctx_id_t     reread_ctx_q;
  logic           reread_pick_valid;
  um_ctx_id_t     reread_pick;
  um_ctx_id_t     reread_rr_q;
  logic           done_valid_q;
  um_ctx_id_t     done_ctx_q;
  um_status_e     done_status_q;
  um_stage_slot_t done_slot_q;
  um_scale_t      done_scale_q;
  um_flags_t      done_flags_q;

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
      waiting[x] = (phase_i[x] == PH_RESV);
      freeing[x] = (phase_i[x] == PH_FREE);
    end
    pick = rr_pick(waiting, resv_rr_q);
    resv_found = pick[CTX_W] && !resv_valid_q;
    resv_pick = pick[CTX_W-1:0];
    resv_pick_valid = resv_found && !aborting_i[job_i[resv_pick].ring];
    pick = rr_pick(freeing, free_rr_q);
    free_pick_valid = pick[CTX_W];
    free_pick = pick[CTX_W-1:0];

    // A context asks for its re-read once nothing of it is in flight
    // Only one re-read is outstanding until its answer, because the load
    // unit keeps one pending re-read.
    held = 1'b0;
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      waiting[x] = (phase_i[x] == PH_REREAD) && (inflight_i[x] == '0) && !packing_i[x];
      held |= (phase_i[x] == PH_HELD);
    end
    pick = rr_pick(waiting, reread_rr_q);
    reread_pick_valid = pick[CTX_W] && !reread_valid_q && !held;
    reread_pick = pick[CTX_W-1:0];
  end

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
      resv_q.job <= job_i[resv_pick].job;
      resv_q.mode <= job_i[resv_pick].mode;
      resv_q.order <= job_i[resv_pick].order;
      resv_q.out_fmt <= job_i[resv_pick].out_fmt;
      resv_q.scale <= job_i[resv_pick].scale;
      resv_q.flags <= job_i[resv_pick].flags;
      resv_q.perm <= (gen_i[resv_pick].mode == MODE_SQRD) ? map_perm(
          map_i[resv_pick], job_i[resv_pick].order
      ) : '0;
      resv_q.iterations <= iter_i[resv_pick];
      resv_q.out_addr <= job_i[resv_pick].out_addr;
    end
  end

  assign resv_valid_o = resv_valid_q;
  assign resv_o = resv_q;

  // Context release
  // The in-flight count of a draining context drops when its last step
  // retires, ISSUE_LEAD cycles before that step's write and STEP_FWD_DEPTH
  // cycles after its pending clear. The release takes one more register than
  // the pick needs, so it leaves in the cycle of that write at the earliest,
  // and a new start of the context comes after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      fin_valid_q <= 1'b0;
      free_out_valid_q <= 1'b0;
      fin_out_valid_q <= 1'b0;
      free_rr_q <= '0;
    end else begin
      free_valid_q <= free_pick_valid;
      fin_valid_q <= free_pick_valid && aborted_i[free_pick];
      free_out_valid_q <= free_valid_q;
      fin_out_valid_q <= fin_valid_q;
      if (free_pick_valid) begin
        free_rr_q <= free_pick + CTX_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    free_ctx_q <= free_pick;
    fin_q.job <= job_i[free_pick].job;
    fin_q.status <= status_i[free_pick];
    fin_q.flags <= job_i[free_pick].flags;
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
  assign reread_job_o = job_i[reread_ctx_q].job;
  assign reread_ring_o = job_i[reread_ctx_q].ring;
  assign reread_order_o = job_i[reread_ctx_q].order;
  assign reread_fmt_o = job_i[reread_ctx_q].in_fmt;
  assign reread_block_exp_o = job_i[reread_ctx_q].block_exp;
  assign reread_addr_o = job_i[reread_ctx_q].in_addr;

  assign ctx_free_valid_o = free_out_valid_q;
  assign ctx_free_o = free_out_ctx_q;
  assign fin_valid_o = fin_out_valid_q;
  assign fin_o = fin_out_q;

  // Picks and answer out
  assign resv_ctx_o = resv_ctx_q;
  assign resv_pick_valid_o = resv_pick_valid;
  assign resv_pick_o = resv_pick;
  assign free_pick_valid_o = free_pick_valid;
  assign free_pick_o = free_pick;
  assign free_valid_o = free_valid_q;
  assign free_ctx_o = free_ctx_q;
  assign done_valid_o = done_valid_q;
  assign done_ctx_o = done_ctx_q;
  assign done_status_o = done_status_q;
  assign done_slot_o = done_slot_q;
  assign done_scale_o = done_scale_q;
  assign done_flags_o = done_flags_q;

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(1)

  // Invariants
  `UM_ASSERT(seq_resv_stable,
             resv_valid_q && !resv_ready_i |=> !since_reset_q[1] || resv_valid_q && $stable(resv_q))
  `UM_ASSERT(seq_reread_held, reread_valid_q |-> phase_i[reread_ctx_q] == PH_REREAD)
  `UM_ASSERT(seq_reread_answer, done_valid_q |-> phase_i[done_ctx_q] == PH_HELD)

endmodule
