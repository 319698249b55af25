// EVD decision testbench

module um_evd_tb;

  import um_pkg::*;
  import um_step_pkg::*;
  import um_dec_tb_pkg::*;

  localparam string TB_NAME = "um_evd_tb";
  localparam string CASE_FILE = "dv/tests/cases/evd_decisions.hex";
  localparam int MAX_WORDS = 131072;
  localparam int ITEM_WORDS = 1;
  localparam int LANES = 12;
  localparam int GROUPS_PER_STEP = 4;
  localparam int EARLY_ITEMS = 24;
  localparam int LATE_MAX = 6;
  localparam int ANSWER_LIMIT = 40;
  localparam int REQ_LATENCY = 8;
  localparam int MARK_LATENCY = 9;
  localparam int FOREIGN_WAIT = 40;
  localparam int RESTART_ROUNDS = 2;
  localparam int DROP_WAITING = 150;
  localparam int DROP_OTHER = 4000;
  localparam longint WATCHDOG = 2000000;

  localparam string LABEL_NAMES[10] = '{
      "hermitian",
      "covariance",
      "diagonal",
      "zero",
      "hollow",
      "toeplitz",
      "repeated",
      "lowrank",
      "boundary",
      "random"
  };
  localparam int ITEM_WRITE = 1;
  localparam int ITEM_REQUEST = 2;

  // One job on a lane. A foreign lane runs a context of another mode.
  typedef struct {
    bit busy;
    bit foreign;
    int job;
    int ctx;
    int quarter;
    int item;
    int gap;
    int early;
    int late;
    bit split;
    bit asked;
    bit marked;
    bit answered;
    longint asked_at;
    longint marked_at;
  } lane_t;

  `include "um_dec_tb.svh"

  um_wb_data_t wb_data;

  um_evd u_evd (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .glob_cfg_i   (glob_cfg),
      .start_valid_i(start_valid),
      .start_ready_i(start_ready),
      .start_i      (start),
      .wb_data_i    (wb_data),
      .req_valid_i  (req_valid),
      .req_i        (req),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp)
  );

  int job_defl[$];
  int job_cap[$];

  // Mode of every context as started
  um_mode_e start_mode_q[NUM_CTX];

  always @(posedge clk) begin
    if (start_valid && start_ready) start_mode_q[start.ctx] <= start.mode;
  end

  int     steps_sent = 0;
  int     element_writes = 0;
  int     windows = 0;
  int     ended_empty = 0;
  int     ended_capped = 0;
  int     split_marks = 0;
  int     late_requests = 0;
  int     foreign_jobs = 0;
  int     wide_jobs = 0;
  int     narrow_jobs = 0;
  int     resets = 0;
  int     first_after_reset = 0;
  longint delay_max = 0;
  bit     bus_taken;

  function automatic logic [63:0] item_at(int job, int item);
    return cases[job_base[job]+item];
  endfunction

  function automatic int item_kind(int job, int item);
    return int'(item_at(job, item) [63:60]);
  endfunction

  // Settings of a job from its header word
  function automatic void read_settings(logic [63:0] header);
    job_defl.push_back(int'(header[13:8]));
    job_cap.push_back(int'(header[30:24]));
  endfunction

  // Element layout of the context memory
  function automatic int bank_of(int row, int col, int order);
    if (order <= 4) return 4 * row + col;
    return ((row + col) % 8) + 8 * (row % 2);
  endfunction

  function automatic int word_of(int row, int quarter, int order);
    if (order <= 4) return quarter;
    return 4 * (quarter / 4) + row / 2;
  endfunction

  // Fields of a write item
  function automatic bit is_load(int job, int item);
    logic [63:0] word;
    word = item_at(job, item);
    return word[59];
  endfunction

  function automatic bit ends_group(int job, int item);
    logic [63:0] word;
    word = item_at(job, item);
    return word[58];
  endfunction

  function automatic int bank_at(int job, int item);
    logic [63:0] word;
    word = item_at(job, item);
    return bank_of(word[38:36], word[35:33], job_order[job]);
  endfunction

  function automatic string describe(logic [15:0] payload, logic done, logic fallback,
                                     logic [7:0] flags, logic [7:0] iterations);
    return $sformatf(
        "lo %0d hi %0d mask %b upper %0d (%h) done %0d fallback %0d flags %h iterations %0d",
        payload[2:0],
        payload[5:3],
        payload[12:6],
        payload[13],
        payload,
        done,
        fallback,
        flags,
        iterations
    );
  endfunction

  // Check an answer against the model
  task automatic check_answer();
    int           lane;
    int           job;
    string        got;
    string        wanted;
    logic  [63:0] expect_word;
    lane = asking_lane(int'(rsp.ctx));
    if (lane < 0) begin
      fail($sformatf("answer for context %0d, which has not asked", rsp.ctx));
      return;
    end
    if (!lanes[lane].marked) begin
      fail($sformatf("answer for context %0d before its marked step", rsp.ctx));
    end
    answers++;
    job = lanes[lane].job;
    expect_word = item_at(job, lanes[lane].item);
    got = describe(rsp.payload, rsp.done, rsp.fallback, rsp.flags, rsp.iterations);
    wanted =
        describe(expect_word[15:0], expect_word[16], 1'b0, expect_word[31:24], expect_word[39:32]);
    if (got != wanted) begin
      fail($sformatf(
           "job %0d (%s, N=%0d, d=%0d, cap %0d) context %0d item %0d: %s, expected %s",
           job,
           LABEL_NAMES[job_label[job]],
           job_order[job],
           job_defl[job],
           job_cap[job],
           rsp.ctx,
           lanes[lane].item,
           got,
           wanted
           ));
    end
    if (expect_word[16] && expect_word[24+FLAG_ITER_CAP]) ended_capped++;
    else if (expect_word[16]) ended_empty++;
    else windows++;
    lanes[lane].answered = 1'b1;

    // Expect the answer eight cycles after the request, nine after the marked step
    begin
      longint due;
      longint delay;
      due = (lanes[lane].asked_at + REQ_LATENCY > lanes[lane].marked_at + MARK_LATENCY) ?
          lanes[lane].asked_at + REQ_LATENCY : lanes[lane].marked_at + MARK_LATENCY;
      delay = cycle - due;
      if (delay < 0) fail($sformatf("answer for context %0d %0d cycles early", rsp.ctx, -delay));
      if (delay > delay_max) delay_max = delay;
    end
  endtask

  // Index of the next request at or after an item, or the item count
  function automatic int next_request(int job, int item);
    for (int i = item; i < job_items[job]; i++) begin
      if (item_kind(job, i) == ITEM_REQUEST) return i;
    end
    return job_items[job];
  endfunction

  // Fill the bus with noise that the unit must not take
  task automatic noise_bus(int ctx);
    wb_data = '0;
    wb_data.ctx = CTX_W'(ctx);
    for (int b = 0; b < NUM_BANKS; b++) begin
      wb_data.value[b].im   = 1'($urandom_range(0, 1));
      wb_data.value[b].word = WORD_W'($urandom);
      wb_data.value[b].data = {FLT_W'($urandom), FLT_W'($urandom)};
    end
    for (int s = 0; s < SCALAR_BANKS; s++) begin
      wb_data.scalar[s].en   = 1'($urandom_range(0, 1));
      wb_data.scalar[s].hi   = SCALAR_HI_W'($urandom);
      wb_data.scalar[s].data = FLT_W'($urandom);
    end
  endtask

  // Send the next step of a lane: whole groups while their banks are free
  task automatic send_step(int l);
    int          job;
    int          order;
    int          item;
    int          stop;
    int          groups;
    bit          load;
    bit          used     [NUM_BANKS];
    bit          group_use[NUM_BANKS];
    bit          fits;
    int          last;
    logic [63:0] word;
    job = lanes[l].job;
    order = job_order[job];
    item = lanes[l].item;
    stop = next_request(job, item);
    load = is_load(job, item);
    groups = 0;
    for (int b = 0; b < NUM_BANKS; b++) used[b] = 1'b0;
    noise_bus(lanes[l].ctx);
    wb_data.valid = 1'b1;
    wb_data.kind  = load ? STEP_LOAD : STEP_COMPUTE;
    while (item < stop) begin
      if (is_load(job, item) != load) break;

      // Find the group and its banks
      for (int b = 0; b < NUM_BANKS; b++) group_use[b] = 1'b0;
      fits = 1'b1;
      last = item;
      while (last < stop && !ends_group(job, last)) last++;
      for (int i = item; i <= last && i < stop; i++) begin
        if (used[bank_at(job, i)] || group_use[bank_at(job, i)]) fits = 1'b0;
        group_use[bank_at(job, i)] = 1'b1;
      end
      if (!fits && groups > 0) break;
      if (!fits) fail($sformatf("job %0d item %0d: a group uses a bank twice", job, item));

      // Put the group on the bus
      for (int i = item; i <= last && i < stop; i++) begin
        int bank;
        word = item_at(job, i);
        bank = bank_at(job, i);
        used[bank] = 1'b1;
        wb_data.value[bank].re = 1'b1;
        wb_data.value[bank].im = load ? 1'b1 : 1'($urandom_range(0, 1));
        wb_data.value[bank].word = WORD_W'(word_of(word[38:36], lanes[l].quarter, order));
        wb_data.value[bank].data.re = word[26:0];
        element_writes++;
      end
      item = last + 1;
      groups++;
      if (load || groups == GROUPS_PER_STEP || $urandom_range(0, 9) < 3) break;
    end

    // Mark the last step before a request, or leave the mark to an empty step
    if (item == stop && stop < job_items[job] && !load && !lanes[l].split) begin
      wb_data.decide = 1'b1;
      lanes[l].marked = 1'b1;
      lanes[l].marked_at = cycle;
    end
    lanes[l].item = item;
    steps_sent++;
  endtask

  // Send an empty step that only carries the mark
  task automatic send_mark(int l);
    noise_bus(lanes[l].ctx);
    wb_data.valid = 1'b1;
    wb_data.kind = STEP_COMPUTE;
    wb_data.decide = 1'b1;
    lanes[l].marked = 1'b1;
    lanes[l].marked_at = cycle;
    split_marks++;
    steps_sent++;
  endtask

  task automatic send_request(int l);
    logic [63:0] word;
    word = item_at(lanes[l].job, next_request(lanes[l].job, lanes[l].item));
    req_valid = 1'b1;
    req = '0;
    req.ctx = CTX_W'(lanes[l].ctx);
    req.mode = MODE_EVD;
    req.point = DEC_WINDOW;
    req.order = um_order_t'(job_order[lanes[l].job]);
    req.round = word[37:32];
    req.k = 3'($urandom);
    req.pair = 3'($urandom);
    lanes[l].asked = 1'b1;
    lanes[l].answered = 1'b0;
    lanes[l].asked_at = cycle;
  endtask

  // Start a job on a free lane, now and then one of another mode
  task automatic try_start(bit now);
    int lane;
    int ctx;
    bit foreign;
    lane = free_lane();
    foreign = $urandom_range(0, 6) == 0;
    if (lane < 0 || (!foreign && next_job >= phase_end) || (!now && $urandom_range(0, 3) == 0))
      return;
    if (now) first_after_reset++;
    ctx = draw_ctx(ctx_busy);
    if (ctx_busy[ctx]) return;
    start_ctx(lane, ctx, foreign);
  endtask

  task automatic start_ctx(int lane, int ctx, bit foreign);
    int order;
    order = foreign ? $urandom_range(ORDER_MIN, ORDER_MAX) : job_order[next_job];
    lanes[lane] = '{
        busy: 1'b1,
        foreign: foreign,
        job: foreign ? -1 : next_job,
        ctx: ctx,
        quarter: (order > 4) ? 4 * $urandom_range(0, 15) : $urandom_range(0, NUM_QUARTERS - 1),
        item: 0,
        gap: $urandom_range(1, 4),
        early: 0,
        late: -1,
        split: 1'b0,
        asked: 1'b0,
        marked: 1'b0,
        answered: 1'b0,
        asked_at: 0,
        marked_at: 0
    };
    start_context(ctx);
    start.quarter = QUARTER_W'(lanes[lane].quarter);
    start.order = um_order_t'(order);
    if (foreign) begin
      start.mode = um_mode_e
          '($urandom_range(0, 2) == 0 ? MODE_QRD : ($urandom_range(0, 1) ? MODE_SQRD : MODE_GMD));
      start.iter_cap = 7'($urandom);
      foreign_jobs++;
    end else begin
      start.mode = MODE_EVD;
      start.iter_cap = 7'(job_cap[next_job]);
      start.shift_sel = um_shift_e'(cases[job_base[next_job]-1][4]);
      if (order > 4) wide_jobs++;
      else narrow_jobs++;
      next_job++;
    end
  endtask

  // Drop the job of a lane and start its context again
  task automatic drop_job(int l);
    int ctx;
    bit foreign;
    ctx = lanes[l].ctx;
    lanes[l].busy = 1'b0;
    abandoned++;
    foreign = $urandom_range(0, 3) == 0;
    if (!foreign && next_job >= phase_end) foreign = 1'b1;
    start_ctx(l, ctx, foreign);
  endtask

  // Restart a context while its decision is inside the unit
  task automatic restart_inside();
    bit         valid[7];
    um_ctx_id_t ctx  [7];
    valid = '{
        u_evd.u_copy.decide_valid_o,
        u_evd.pick_valid_q,
        u_evd.view_valid_q,
        u_evd.valid_line_q[0],
        u_evd.valid_line_q[1],
        u_evd.valid_line_q[2],
        u_evd.valid_line_q[3]
    };
    ctx = '{
        u_evd.u_copy.decide_ctx_o,
        u_evd.pick_ctx_q,
        u_evd.view_q.ctx,
        u_evd.view_line_q[0].ctx,
        u_evd.view_line_q[1].ctx,
        u_evd.view_line_q[2].ctx,
        u_evd.view_line_q[3].ctx
    };
    restart_picked(pick_inside(valid, ctx, 7));
  endtask

  // Move an EVD lane on
  task automatic step_lane(int l);
    int     job;
    int     stop;
    int     odds;
    longint since;
    job  = lanes[l].job;

    // Drop a job now and then, most often while it waits
    odds = (lanes[l].asked && !lanes[l].answered) ? DROP_WAITING : DROP_OTHER;
    if (restarts_on && !start_valid && $urandom_range(0, odds) == 0) begin
      drop_job(l);
      return;
    end

    // Wait for the answer, then pass the request
    if (lanes[l].asked && lanes[l].marked) begin
      if (!lanes[l].answered) begin
        since = (lanes[l].asked_at > lanes[l].marked_at) ? lanes[l].asked_at : lanes[l].marked_at;
        if (cycle - since == ANSWER_LIMIT) begin
          fail($sformatf(
               "job %0d context %0d: no answer after %0d cycles", job, lanes[l].ctx, ANSWER_LIMIT));
        end
        return;
      end
      lanes[l].item++;
      lanes[l].asked = 1'b0;
      lanes[l].marked = 1'b0;
      lanes[l].answered = 1'b0;
      lanes[l].late = -1;
      lanes[l].gap = $urandom_range(0, 3);
    end
    if (lane_rests(l)) return;
    stop = next_request(job, lanes[l].item);

    // Plan the request: before the marked step, as the sequencer does, or after it
    if (stop < job_items[job] && lanes[l].late < 0) begin
      lanes[l].late  = ($urandom_range(0, 4) == 0) ? $urandom_range(0, LATE_MAX) : 0;
      lanes[l].early = ($urandom_range(0, 4) == 0) ? 0 : $urandom_range(1, EARLY_ITEMS);
      lanes[l].split = $urandom_range(0, 6) == 0;
    end
    if (stop < job_items[job] && !lanes[l].asked && !req_valid) begin
      if ((!lanes[l].marked && lanes[l].early > 0 && stop - lanes[l].item <= lanes[l].early) ||
          (lanes[l].marked && cycle - lanes[l].marked_at >= lanes[l].late)) begin
        if (!lanes[l].marked) early_requests++;
        else late_requests++;
        send_request(l);
        return;
      end
    end
    if (bus_taken || lanes[l].marked) return;
    if (lanes[l].item < stop) begin
      send_step(l);
      bus_taken = 1'b1;
      lanes[l].gap = ($urandom_range(0, 15) == 0) ? $urandom_range(5, 30) : $urandom_range(0, 2);
    end else if (stop < job_items[job]) begin
      send_mark(l);
      bus_taken = 1'b1;
    end
  endtask

  // Move a foreign lane on: a few writes, a marked step, a request that stays unanswered
  task automatic step_foreign(int l);
    if (lanes[l].asked) begin
      if (cycle - lanes[l].asked_at > FOREIGN_WAIT) begin
        lanes[l].busy = 1'b0;
        ctx_busy[lanes[l].ctx] = 1'b0;
      end
      return;
    end
    if (lanes[l].gap > 0) begin
      lanes[l].gap--;
      return;
    end
    if (!lanes[l].marked && !bus_taken) begin
      noise_bus(lanes[l].ctx);
      wb_data.valid = 1'b1;
      wb_data.kind  = STEP_COMPUTE;
      for (int b = 0; b < NUM_BANKS; b++) wb_data.value[b].re = 1'($urandom_range(0, 1));
      bus_taken = 1'b1;
      lanes[l].item++;
      if (lanes[l].item > 3) begin
        wb_data.decide  = 1'b1;
        lanes[l].marked = 1'b1;
      end
      lanes[l].gap = $urandom_range(0, 3);
    end else if (lanes[l].marked && !req_valid) begin
      req_valid = 1'b1;
      req = '0;
      req.ctx = CTX_W'(lanes[l].ctx);
      req.mode = start_mode_q[lanes[l].ctx];
      case (req.mode)
        MODE_SQRD: req.point = DEC_PIVOT;
        MODE_GMD:  req.point = $urandom_range(0, 1) ? DEC_RANK : DEC_ROUND;
        default:   req.point = DEC_WINDOW;
      endcase
      lanes[l].asked = 1'b1;
      lanes[l].asked_at = cycle;
    end
  endtask

  // Drive on the falling edge
  int     reset_hold = 0;
  bit     reset_done = 1'b0;
  longint reset_end = -10;

  always @(negedge clk) begin
    if (!rst_n && rsp_valid) fail("answer during reset");

    // Hold a reset in mid-traffic, dropping every job
    if (reset_hold > 0) begin
      if (rst_n) begin
        for (int l = 0; l < LANES; l++) begin
          if (lanes[l].busy) abandoned++;
          lanes[l].busy = 1'b0;
        end
        for (int x = 0; x < NUM_CTX; x++) ctx_busy[x] = 1'b0;
      end
      rst_n = 1'b0;
      reset_hold--;
      reset_done = reset_hold == 0;
    end else if (reset_done) begin
      rst_n = 1'b1;
      reset_done = 1'b0;
      reset_end = cycle;
      resets++;
    end
    start_valid = 1'b0;
    start_ready = 1'b0;
    wb_data = '0;
    req_valid = 1'b0;
    bus_taken = 1'b0;

    // Start a context in the first cycle after a reset
    if (rst_n) begin
      if (rsp_valid) check_answer();
      if (restarts_on) restart_inside();
      if (!start_valid) try_start(cycle == reset_end);
      move_lanes();
      offer_refused_start();
    end
  end

  task automatic move_lane(int l);
    if (lanes[l].busy && lanes[l].foreign) step_foreign(l);
    else if (lanes[l].busy) step_lane(l);
  endtask

  // Lane that runs a job of this mode
  function automatic bit own_lane(int l);
    return lanes[l].busy && !lanes[l].foreign;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("um_evd_tb: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Run the jobs of one deflation shift, the register being global
  task automatic run_phase(int first, bit restarts);
    int shift;
    bit busy;
    int reset_at;
    shift = job_defl[first];
    open_phase(first, job_defl, restarts);
    glob_cfg.defl_shift = 6'(shift);
    reset_at = restarts ? first + (phase_end - first) / 2 : -1;
    $display("um_evd_tb: deflation shift %0d, jobs %0d to %0d%s", shift, first, phase_end - 1,
             restarts ? ", some dropped and their contexts started again, one reset" : "");
    do begin
      @(posedge clk);
      if (next_job == reset_at) begin
        reset_at   = -1;
        reset_hold = $urandom_range(1, 4);
      end
      busy = 1'b0;
      for (int l = 0; l < LANES; l++) busy |= lanes[l].busy;
    end while (next_job < phase_end || busy);
    repeat (ANSWER_LIMIT) @(posedge clk);
    restarts_on = 1'b0;
    $display("um_evd_tb: deflation shift %0d done at cycle %0d, %0d jobs finished, %0d dropped",
             shift, cycle, jobs_done, abandoned);
  endtask

  initial begin
    glob_cfg = '0;
    start_valid = 1'b0;
    start_ready = 1'b0;
    start = '0;
    wb_data = '0;
    req_valid = 1'b0;
    req = '0;
    for (int l = 0; l < LANES; l++) lanes[l].busy = 1'b0;
    for (int x = 0; x < NUM_CTX; x++) ctx_busy[x] = 1'b0;
    read_cases();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (next_job < job_count) run_phase(next_job, 1'b0);
    for (int r = 0; r < RESTART_ROUNDS; r++) begin
      next_job = 0;
      while (next_job < job_count) run_phase(next_job, 1'b1);
    end

    $display("um_evd_tb: %0d jobs (%0d narrow, %0d wide starts), %0d steps, %0d element writes",
             jobs_done, narrow_jobs, wide_jobs, steps_sent, element_writes);
    $display("um_evd_tb: %0d answers checked: %0d windows, %0d ended empty, %0d at the cap",
             answers, windows, ended_empty, ended_capped);
    $display("um_evd_tb: %0d requests before the marked step, %0d after, %0d empty marked steps",
             early_requests, late_requests, split_marks);
    $display("um_evd_tb: %0d jobs of other modes left unanswered, up to %0d contexts at once",
             foreign_jobs, busy_peak);
    $display("um_evd_tb: %0d jobs dropped, %0d of them inside the unit, %0d resets,", abandoned,
             inside_restarts, resets, " %0d starts in the first cycle after one",
             first_after_reset);
    $display("um_evd_tb: answers up to %0d cycles late behind other contexts", delay_max);
    report_refused();
    if (answers == 0 || ended_capped == 0 || abandoned == 0 || inside_restarts == 0 ||
        early_requests == 0 || late_requests == 0 || foreign_jobs == 0 ||
        first_after_reset == 0) begin
      fail("a part of the test did not run");
    end
    report_result();
    $finish;
  end

endmodule
