// Staging slot control

module um_ld_ctl
  import um_pkg::*;
#(
    parameter int unsigned SLOTS = STAGE_SLOTS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_RINGS-1:0] ring_aborting_i,

    // Job intake
    input  logic    job_valid_i,
    output logic    job_ready_o,
    input  um_job_t job_i,

    // Re-read of a kept context
    input  logic                 reread_valid_i,
    output logic                 reread_ready_o,
    input  um_ctx_id_t           reread_ctx_i,
    input  um_job_id_t           reread_job_i,
    input  um_ring_t             reread_ring_i,
    input  um_order_t            reread_order_i,
    input  um_in_fmt_e           reread_fmt_i,
    input  logic           [7:0] reread_block_exp_i,
    input  um_addr_t             reread_addr_i,
    output logic                 reread_done_valid_o,
    output um_ctx_id_t           reread_done_ctx_o,
    output um_status_e           reread_done_status_o,
    output um_stage_slot_t       reread_done_slot_o,
    output um_scale_t            reread_done_scale_o,
    output um_flags_t            reread_done_flags_o,

    // Input read and slot set-up
    output logic                 in_req_valid_o,
    input  logic                 in_req_ready_i,
    output um_stage_slot_t       in_req_slot_o,
    output um_addr_t             in_req_addr_o,
    output logic           [4:0] in_req_beats_o,
    output um_in_fmt_e           in_req_fmt_o,
    output um_order_t            in_req_order_o,
    output logic           [7:0] in_req_block_exp_o,

    // Screening result
    input logic                 done_valid_i,
    input um_stage_slot_t       done_slot_i,
    input logic                 done_error_i,
    input logic                 done_nonfinite_i,
    input logic                 done_zero_line_i,
    input logic                 done_nonzero_i,
    input logic signed    [8:0] done_max_exp_i,

    // Hermitian screen of EVD jobs
    output logic           check_valid_o,
    input  logic           check_ready_i,
    output um_stage_slot_t check_slot_o,
    output um_order_t      check_order_o,
    output um_scale_t      check_scale_o,
    input  logic           check_read_valid_i,
    output logic           check_read_grant_o,
    input  um_stage_slot_t check_read_slot_i,
    input  um_step_idx_t   check_read_step_i,
    input  logic           check_done_valid_i,
    input  um_stage_slot_t check_done_slot_i,
    input  logic           check_done_fail_i,
    input  logic           check_done_zero_line_i,

    // Context claim
    output logic        claim_valid_o,
    input  logic        claim_ready_i,
    output logic        claim_large_o,
    input  um_ctx_id_t  claim_ctx_i,
    input  um_quarter_t claim_quarter_i,

    // Sequencer start and job outcome
    output logic          start_valid_o,
    input  logic          start_ready_i,
    output um_ctx_start_t start_o,
    output logic          fin_valid_o,
    output um_job_fin_t   fin_o,

    // Load steps
    input  logic           load_req_valid_i,
    input  um_load_req_t   load_req_i,
    output logic           read_valid_o,
    output um_stage_slot_t read_slot_o,
    output um_step_idx_t   read_step_o,
    output um_order_t      read_order_o,
    output um_scale_t      read_scale_o,
    output logic           read_herm_o
);

  `include "um_assert.svh"

  // The staging address, read and output registers take the last three cycles
  localparam int unsigned LOAD_DELAY = LOAD_DATA_OFFSET - 3;

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_READ,
    SLOT_FAIL,
    SLOT_READY,
    SLOT_RUN,
    SLOT_CHECK,
    SLOT_CHECKING
  } slot_state_e;

  typedef struct packed {
    um_job_id_t  job;
    um_ring_t    ring;
    um_mode_e    mode;
    um_order_t   order;
    um_out_fmt_e out_fmt;
    um_shift_e   shift_sel;
    logic [6:0]  iter_cap;
    um_addr_t    out_addr;
    um_addr_t    in_addr;
    um_in_fmt_e  in_fmt;
    logic [7:0]  block_exp;
  } slot_job_t;

  slot_state_e                    state_q          [     SLOTS];
  slot_job_t                      job_q            [     SLOTS];
  um_status_e                     status_q         [     SLOTS];
  um_scale_t                      scale_q          [     SLOTS];
  um_flags_t                      flags_q          [     SLOTS];
  logic           [    SLOTS-1:0] older_q          [     SLOTS];

  logic           [    SLOTS-1:0] slot_free;
  logic           [    SLOTS-1:0] slot_waiting;
  logic           [    SLOTS-1:0] slot_moving;
  logic                           intake_room;
  logic           [    SLOTS-1:0] reread_q;
  logic                           reread_reading_q;
  logic           [    SLOTS-1:0] slot_fail;
  logic           [    SLOTS-1:0] slot_ready;
  logic           [    SLOTS-1:0] slot_check;
  logic           [    SLOTS-1:0] slot_aborting;
  logic           [    SLOTS-1:0] eligible;
  logic           [    SLOTS-1:0] oldest;

  logic                           active_q;
  logic           [NUM_RINGS-1:0] aborting_q;
  logic           [    SLOTS-1:0] slot_large;
  logic                           intake;
  logic                           reread;
  logic           [          4:0] intake_beats;
  logic           [          4:0] reread_beats;
  um_ctx_id_t                     reread_ctx_q;
  logic                           reread_done;
  um_stage_slot_t                 intake_slot;
  logic                           fin_found;
  um_stage_slot_t                 fin_slot;
  logic                           head_found;
  um_stage_slot_t                 head_slot;
  logic                           start_free;
  logic                           claim;
  um_status_e                     done_status;
  logic                           done_pass;
  um_scale_t                      done_scale;

  logic                           check_start;
  logic                           check_pass;
  um_status_e                     check_status;
  logic                           done_ready;
  logic                           load_read;

  logic                           delay_valid_q    [LOAD_DELAY];
  um_load_req_t                   delay_req_q      [LOAD_DELAY];
  um_order_t                      load_order_q;
  logic                           load_herm_q;
  logic                           release_valid;
  um_stage_slot_t                 release_slot;

  // Input beats of a job
  function automatic logic [4:0] input_beats(input um_order_t order, input um_in_fmt_e fmt);
    logic [4:0] beats;
    beats = 5'd1;
    if (fmt == IN_B32) begin
      case (order)
        4'd3:    beats = 5'd3;
        4'd4:    beats = 5'd4;
        4'd5:    beats = 5'd7;
        4'd6:    beats = 5'd9;
        4'd7:    beats = 5'd13;
        4'd8:    beats = 5'd16;
        default: beats = 5'd1;
      endcase
    end else begin
      case (order)
        4'd3:    beats = 5'd2;
        4'd4:    beats = 5'd2;
        4'd5:    beats = 5'd4;
        4'd6:    beats = 5'd5;
        4'd7:    beats = 5'd7;
        4'd8:    beats = 5'd8;
        default: beats = 5'd1;
      endcase
    end
    return beats;
  endfunction

  // Decode slot states
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_free[s] = (state_q[s] == SLOT_FREE);
      slot_fail[s] = (state_q[s] == SLOT_FAIL);
      slot_ready[s] = (state_q[s] == SLOT_READY);
      slot_check[s] = (state_q[s] == SLOT_CHECK);
      slot_aborting[s] = aborting_q[job_q[s].ring];
      slot_large[s] = (job_q[s].order > um_order_t'(4));
    end
  end

  // Keep one slot out of reach of jobs that wait for a context. That slot is
  // free or frees itself (failed, loading or re-reading), so a re-read, which
  // a held context waits for, always gets a slot. An intake needs two such
  // slots, as it takes one of them.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_waiting[s] = (state_q[s] inside {SLOT_READ, SLOT_CHECK, SLOT_CHECKING, SLOT_READY})
                      && !reread_q[s];
    end
    slot_moving = ~slot_waiting;
    intake_room = ((slot_moving & (slot_moving - SLOTS'(1))) != '0);
  end

  // Pick the slot for intake and the slot to report
  always_comb begin
    intake_slot = '0;
    fin_slot = '0;
    fin_found = 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        intake_slot = um_stage_slot_t'(s);
      end
      if (slot_fail[s]) begin
        fin_found = 1'b1;
        fin_slot  = um_stage_slot_t'(s);
      end
    end
  end

  // Take no job while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Register the abort levels, which act one cycle late, to keep them off
  // the claim path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_q <= '0;
    end else begin
      aborting_q <= ring_aborting_i;
    end
  end

  // Take a re-read ahead of a new job, as both start an input read
  assign reread_ready_o = active_q && (slot_free != '0) && !reread_reading_q;
  assign reread = reread_valid_i && reread_ready_o;
  assign job_ready_o = active_q && (slot_free != '0) && intake_room && !reread;
  assign intake = job_valid_i && job_ready_o;

  // Request the input read
  assign in_req_valid_o = intake || reread;
  assign in_req_slot_o = intake_slot;
  assign in_req_addr_o = reread ? reread_addr_i : job_i.in_addr;
  assign intake_beats = input_beats(job_i.order, job_i.in_fmt);
  assign reread_beats = input_beats(reread_order_i, reread_fmt_i);
  assign in_req_beats_o = reread ? reread_beats : intake_beats;
  assign in_req_fmt_o = reread ? reread_fmt_i : job_i.in_fmt;
  assign in_req_order_o = reread ? reread_order_i : job_i.order;
  assign in_req_block_exp_o = reread ? reread_block_exp_i : job_i.block_exp;

  // Decide the job once its whole matrix is in. Its status is decided only
  // now, so a job of an aborting ring is aborted even if a beat failed.
  always_comb begin
    done_pass = 1'b0;
    if (slot_aborting[done_slot_i]) begin
      done_status = ST_ABORTED;
    end else if (done_error_i) begin
      done_status = ST_READ_ERROR;
    end else if (done_nonfinite_i) begin
      done_status = ST_NONFINITE;
    end else begin
      done_status = ST_OK;
      done_pass   = 1'b1;
    end
    done_scale = done_nonzero_i ? (SCALE_W'(done_max_exp_i) - SCALE_W'(FLT_BIAS)) : '0;
    done_ready = done_valid_i && done_pass && (job_q[done_slot_i].mode != MODE_EVD)
               && !reread_q[done_slot_i];
  end

  assign reread_done = done_valid_i && reread_q[done_slot_i];

  // Check EVD inputs one at a time
  always_comb begin
    check_slot_o = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_check[s] && !slot_aborting[s]) begin
        check_slot_o = um_stage_slot_t'(s);
      end
    end
  end

  assign check_valid_o = ((slot_check & ~slot_aborting) != '0);
  assign check_start = check_valid_o && check_ready_i;
  assign check_order_o = job_q[check_slot_o].order;
  assign check_scale_o = scale_q[check_slot_o];
  assign check_pass = check_done_valid_i && !check_done_fail_i && !slot_aborting[check_done_slot_i];
  assign check_status = slot_aborting[check_done_slot_i] ? ST_ABORTED : ST_NOT_HERMITIAN;

  // Claim in the order in which jobs passed screening
  always_comb begin
    eligible   = slot_ready & ~slot_aborting;
    head_found = 1'b0;
    head_slot  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      oldest[s] = eligible[s] && ((eligible & older_q[s]) == '0);
      if (oldest[s]) begin
        head_found = 1'b1;
        head_slot  = um_stage_slot_t'(s);
      end
    end
  end

  assign start_free = !start_valid_o || start_ready_i;
  assign claim_valid_o = head_found && start_free;
  assign claim_large_o = ((oldest & slot_large) != '0);
  assign claim = claim_valid_o && claim_ready_i;

  // Advance slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        state_q[s] <= SLOT_FREE;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        case (state_q[s])
          SLOT_FREE: begin
            if ((intake || reread) && intake_slot == um_stage_slot_t'(s)) begin
              state_q[s] <= SLOT_READ;
            end
          end
          SLOT_READ: begin
            if (done_valid_i && done_slot_i == um_stage_slot_t'(s)) begin
              if (reread_q[s]) begin
                state_q[s] <= done_pass ? SLOT_RUN : SLOT_FREE;
              end else if (!done_pass) begin
                state_q[s] <= SLOT_FAIL;
              end else if (job_q[s].mode == MODE_EVD) begin
                state_q[s] <= SLOT_CHECK;
              end else begin
                state_q[s] <= SLOT_READY;
              end
            end
          end
          SLOT_CHECK: begin
            if (slot_aborting[s]) begin
              state_q[s] <= SLOT_FAIL;
            end else if (check_start && check_slot_o == um_stage_slot_t'(s)) begin
              state_q[s] <= SLOT_CHECKING;
            end
          end
          SLOT_CHECKING: begin
            if (check_done_valid_i && check_done_slot_i == um_stage_slot_t'(s)) begin
              state_q[s] <= check_pass ? SLOT_READY : SLOT_FAIL;
            end
          end
          SLOT_FAIL: begin
            if (fin_slot == um_stage_slot_t'(s)) begin
              state_q[s] <= SLOT_FREE;
            end
          end
          SLOT_READY: begin
            if (slot_aborting[s]) begin
              state_q[s] <= SLOT_FAIL;
            end else if (claim && head_slot == um_stage_slot_t'(s)) begin
              state_q[s] <= SLOT_RUN;
            end
          end
          SLOT_RUN: begin
            if (release_valid && release_slot == um_stage_slot_t'(s)) begin
              state_q[s] <= SLOT_FREE;
            end
          end
          default: begin
            state_q[s] <= SLOT_FREE;
          end
        endcase
      end
    end
  end

  // Keep job fields and screening results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        job_q[s] <= '0;
        status_q[s] <= ST_OK;
        scale_q[s] <= '0;
        flags_q[s] <= '0;
      end
    end else begin
      if (intake) begin
        job_q[intake_slot].job <= job_i.job;
        job_q[intake_slot].ring <= job_i.ring;
        job_q[intake_slot].mode <= job_i.mode;
        job_q[intake_slot].order <= job_i.order;
        job_q[intake_slot].out_fmt <= job_i.out_fmt;
        job_q[intake_slot].shift_sel <= job_i.shift_sel;
        job_q[intake_slot].iter_cap <= job_i.iter_cap;
        job_q[intake_slot].out_addr <= job_i.out_addr;
        job_q[intake_slot].in_addr <= job_i.in_addr;
        job_q[intake_slot].in_fmt <= job_i.in_fmt;
        job_q[intake_slot].block_exp <= job_i.block_exp;
      end
      if (reread) begin
        job_q[intake_slot] <= '0;
        job_q[intake_slot].job <= reread_job_i;
        job_q[intake_slot].ring <= reread_ring_i;
        job_q[intake_slot].mode <= MODE_SQRD;
        job_q[intake_slot].order <= reread_order_i;
        job_q[intake_slot].in_addr <= reread_addr_i;
        job_q[intake_slot].in_fmt <= reread_fmt_i;
        job_q[intake_slot].block_exp <= reread_block_exp_i;
      end
      if (done_valid_i) begin
        status_q[done_slot_i] <= done_status;
        scale_q[done_slot_i]  <= done_scale;
        flags_q[done_slot_i]  <= um_flags_t'(done_zero_line_i) << FLAG_ZERO_LINE;
      end
      if (check_done_valid_i && !check_pass) begin
        status_q[check_done_slot_i] <= check_status;
      end
      if (check_pass) begin
        flags_q[check_done_slot_i] <= um_flags_t'(check_done_zero_line_i) << FLAG_ZERO_LINE;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if ((slot_ready[s] || slot_check[s]) && slot_aborting[s]) begin
          status_q[s] <= ST_ABORTED;
        end
      end
    end
  end

  // Order slots as they pass screening. A screened slot and a checked slot
  // can become ready in the same cycle, and the checked one counts as older.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        older_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (done_ready) begin
          older_q[s][done_slot_i] <= 1'b0;
        end
        if (check_pass) begin
          older_q[s][check_done_slot_i] <= 1'b0;
        end
      end
      if (check_pass) begin
        older_q[check_done_slot_i] <= ~(SLOTS'(1) << check_done_slot_i)
                                    & ~(done_ready ? (SLOTS'(1) << done_slot_i) : '0);
      end
      if (done_ready) begin
        older_q[done_slot_i] <= ~(SLOTS'(1) << done_slot_i);
      end
    end
  end

  // Report failures
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_o <= 1'b0;
      fin_o <= '0;
    end else begin
      fin_valid_o <= fin_found;
      if (fin_found) begin
        fin_o.job <= job_q[fin_slot].job;
        fin_o.status <= status_q[fin_slot];
        fin_o.flags <= '0;
        fin_o.perm <= '0;
        fin_o.iterations <= '0;
      end
    end
  end

  // Answer the re-read once its input is screened. The sequencer either runs
  // the load steps from the kept slot or ends the job and frees the context.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reread_q <= '0;
      reread_reading_q <= 1'b0;
      reread_ctx_q <= '0;
      reread_done_valid_o <= 1'b0;
      reread_done_ctx_o <= '0;
      reread_done_status_o <= ST_OK;
      reread_done_slot_o <= '0;
      reread_done_scale_o <= '0;
      reread_done_flags_o <= '0;
    end else begin
      if (intake) begin
        reread_q[intake_slot] <= 1'b0;
      end
      if (reread) begin
        reread_q[intake_slot] <= 1'b1;
        reread_reading_q <= 1'b1;
        reread_ctx_q <= reread_ctx_i;
      end else if (reread_done) begin
        reread_reading_q <= 1'b0;
      end
      reread_done_valid_o <= reread_done;
      if (reread_done) begin
        reread_done_ctx_o <= reread_ctx_q;
        reread_done_slot_o <= done_slot_i;
        reread_done_status_o <= done_status;
        reread_done_scale_o <= done_pass ? done_scale : '0;
        reread_done_flags_o <= done_pass ? (um_flags_t'(done_zero_line_i) << FLAG_ZERO_LINE) : '0;
      end
    end
  end

  // Hand the claimed context to the sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_o <= 1'b0;
      start_o <= '0;
    end else if (start_free) begin
      start_valid_o <= claim;
      if (claim) begin
        start_o.ctx <= claim_ctx_i;
        start_o.quarter <= claim_quarter_i;
        start_o.slot <= head_slot;
        start_o.job <= job_q[head_slot].job;
        start_o.ring <= job_q[head_slot].ring;
        start_o.mode <= job_q[head_slot].mode;
        start_o.order <= job_q[head_slot].order;
        start_o.out_fmt <= job_q[head_slot].out_fmt;
        start_o.shift_sel <= job_q[head_slot].shift_sel;
        start_o.iter_cap <= job_q[head_slot].iter_cap;
        start_o.scale <= scale_q[head_slot];
        start_o.flags <= flags_q[head_slot];
        start_o.out_addr <= job_q[head_slot].out_addr;
        start_o.in_addr <= job_q[head_slot].in_addr;
        start_o.in_fmt <= job_q[head_slot].in_fmt;
        start_o.block_exp <= job_q[head_slot].block_exp;
      end
    end
  end

  // Delay load steps to the staging read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < LOAD_DELAY; i++) begin
        delay_valid_q[i] <= 1'b0;
        delay_req_q[i]   <= '0;
      end
    end else begin
      delay_valid_q[0] <= load_req_valid_i;
      delay_req_q[0]   <= load_req_i;
      for (int i = 1; i < LOAD_DELAY; i++) begin
        delay_valid_q[i] <= delay_valid_q[i-1];
        delay_req_q[i]   <= delay_req_q[i-1];
      end
    end
  end

  // Look up the job of a load step one cycle before its read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_order_q <= '0;
      load_herm_q  <= 1'b0;
    end else begin
      load_order_q <= job_q[delay_req_q[LOAD_DELAY-2].slot].order;
      load_herm_q  <= (job_q[delay_req_q[LOAD_DELAY-2].slot].mode == MODE_EVD);
    end
  end

  // Give the Hermitian screen the cycles that load steps leave free. Only
  // load steps of EVD jobs read the Hermitian part, the screen reads the
  // words as stored.
  assign load_read = delay_valid_q[LOAD_DELAY-1];
  assign check_read_grant_o = !load_read;
  assign read_valid_o = load_read || check_read_valid_i;
  assign read_slot_o = load_read ? delay_req_q[LOAD_DELAY-1].slot : check_read_slot_i;
  assign read_step_o = load_read ? delay_req_q[LOAD_DELAY-1].step : check_read_step_i;
  assign read_order_o = load_read ? load_order_q : job_q[check_read_slot_i].order;
  assign read_scale_o = scale_q[read_slot_o];
  assign read_herm_o = load_read && load_herm_q;

  // Free the slot once its last step is read
  assign release_valid = load_read && delay_req_q[LOAD_DELAY-1].last;
  assign release_slot = read_slot_o;

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(1)

  // Handshakes
  `UM_ASSERT(ctl_job_stable,
             job_valid_i && !job_ready_o |=> !since_reset_q[1] || job_valid_i && $stable(job_i))
  `UM_ASSERT(
      ctl_job_order,
      job_valid_i |-> job_i.order >= um_order_t'(ORDER_MIN) && job_i.order <= um_order_t'(ORDER_MAX))
  `UM_ASSERT(ctl_job_fmt, job_valid_i |-> job_i.in_fmt != um_in_fmt_e'(2'd3))
  `UM_ASSERT(ctl_in_req_taken, in_req_valid_o |-> in_req_ready_i)
  `UM_ASSERT(ctl_start_stable,
             start_valid_o && !start_ready_i |=> !since_reset_q[1] || start_valid_o && $stable
             (start_o))
  `UM_ASSERT_KNOWN(ctl_start_valid_known, start_valid_o)
  `UM_ASSERT_KNOWN(ctl_fin_valid_known, fin_valid_o)

  // Slot life cycle
  `UM_ASSERT(ctl_done_reading, done_valid_i |-> state_q[done_slot_i] == SLOT_READ)
  `UM_ASSERT(ctl_load_running, load_req_valid_i |-> state_q[load_req_i.slot] == SLOT_RUN)
  `UM_ASSERT(ctl_read_running, load_read |-> state_q[read_slot_o] == SLOT_RUN)
  `UM_ASSERT(ctl_check_reading,
             check_read_valid_i && !load_read |-> state_q[check_read_slot_i] == SLOT_CHECKING)
  `UM_ASSERT(ctl_check_done, check_done_valid_i |-> state_q[check_done_slot_i] == SLOT_CHECKING)
  `UM_ASSERT(ctl_check_ready_differ, check_pass && done_ready |-> check_done_slot_i != done_slot_i)
  `UM_ASSERT(
      ctl_load_step,
      load_req_valid_i |-> (job_q[load_req_i.slot].order > 4'd4) || (load_req_i.step == '0 && load_req_i.last))
  `UM_ASSERT(ctl_claim_oldest, claim |-> $onehot(oldest))
  `UM_ASSERT(ctl_fin_failed, fin_valid_o |-> fin_o.status != ST_OK)

  // Re-reads
  `UM_ASSERT(ctl_waiting_bound, $countones(slot_waiting) < SLOTS)
  `UM_ASSERT(ctl_reread_free, reread |-> slot_free[intake_slot])
  `UM_ASSERT(ctl_reread_single, reread_done |-> reread_reading_q)
  `UM_ASSERT(
      ctl_reread_order,
      reread |-> reread_order_i >= um_order_t'(ORDER_MIN) && reread_order_i <= um_order_t'(ORDER_MAX))
  `UM_ASSERT(ctl_reread_fmt, reread |-> reread_fmt_i != um_in_fmt_e'(2'd3))
  `UM_ASSERT(ctl_reread_no_claim, (reread_q & (slot_ready | slot_fail | slot_check)) == '0)
  `UM_ASSERT(
      ctl_reread_done_status,
      reread_done_valid_o |-> (reread_done_status_o == ST_OK) == (state_q[reread_done_slot_o] == SLOT_RUN))

`ifndef SYNTHESIS
  // Any two waiting slots are ordered one way
  logic order_broken;

  always_comb begin
    order_broken = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int t = 0; t < SLOTS; t++) begin
        if (s != t && slot_ready[s] && slot_ready[t] && (older_q[s][t] == older_q[t][s])) begin
          order_broken = 1'b1;
        end
      end
    end
  end

  `UM_ASSERT(ctl_ready_order, !order_broken)
`endif

endmodule
