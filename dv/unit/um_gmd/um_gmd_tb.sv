// GMD decision testbench

module um_gmd_tb;

  import um_pkg::*;
  import um_step_pkg::*;
  import um_step_desc_pkg::*;
  import um_seq_gmd_pkg::*;
  import um_gmd_pkg::*;
  import um_dec_tb_pkg::*;

  localparam string TB_NAME = "um_gmd_tb";
  localparam string CASE_FILE = "dv/tests/cases/gmd_decisions.hex";
  localparam string FIX_FILE = "dv/tests/cases/gmd_fix.hex";
  localparam int FIX_MAX = 8192;
  localparam int MAX_WORDS = 131072;
  localparam int ITEM_WORDS = 5;
  localparam int LANES = 12;
  localparam int EARLY_MAX = 3;
  localparam int RESTART_ROUNDS = 8;
  localparam int MEAN_GAP = 3;
  localparam int PREFIX_GAP = 4;
  localparam int DIAGONAL_GAP = STEP_DEP_ISSUE - 1;
  localparam int ANSWER_LIMIT = 64;
  localparam longint WATCHDOG = 200000;

  localparam string LABEL_NAMES[12] = '{
      "gaussian",
      "flat",
      "graded",
      "deficient",
      "lone",
      "spread",
      "rising",
      "boundary",
      "singular",
      "near",
      "hidden",
      "zero"
  };
  localparam um_group_kind_e NODE_GROUPS[10] = '{
      GROUP_EQA,
      GROUP_EQB,
      GROUP_EQC,
      GROUP_EQT,
      GROUP_EQE,
      GROUP_EQF,
      GROUP_EQR,
      GROUP_EQL,
      GROUP_EQU0,
      GROUP_EQU1
  };
  localparam int ITEM_WRITE = 1;
  localparam int ITEM_REQUEST = 2;
  localparam int ITEM_VALUE = 3;
  localparam int VALUE_HEAD_W = 13;

  // One job on a lane
  typedef struct {
    bit busy;
    int job;
    int ctx;
    int item;
    int gap;
    bit asked;
    bit answered;
    int early;
    int plan;
    int waited;
    longint asked_at;
    longint wrote_at;
  } lane_t;

  `include "um_dec_tb.svh"

  um_wb_data_t wb_data;
  um_gmd_src_e sources[SCALAR_BANKS];

  um_gmd u_gmd (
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

  // Fixed conversion on its own
  um_flt_t              fix_in;
  logic    [WIDE_W-1:0] fix_magnitude;
  logic    [WIDE_W-1:0] fix_operand;
  logic                 fix_sign;
  logic    [      63:0] fix_cases       [FIX_MAX];
  int                   fix_checked = 0;

  um_gmd_fix u_fix_check (
      .clk_i      (clk),
      .x_i        (fix_in),
      .magnitude_o(fix_magnitude),
      .operand_o  (fix_operand),
      .sign_o     (fix_sign)
  );

  int job_shift[$];

  int     writes_sent = 0;
  int     values_sent = 0;
  int     rank_points = 0;
  int     rank_pass = 0;
  int     rank_fallback = 0;
  int     starts = 0;
  int     rounds_planned = 0;
  int     ends = 0;
  int     capped = 0;
  int     targets              [      3] = '{0, 0, 0};
  int     restart_ctx = -1;
  bit     ctx_abandoned        [NUM_CTX];
  int     stale_answers = 0;
  longint latency_min = 1000;
  longint latency_max = 0;
  longint write_latency = 1000;

  function automatic int item_word(int job, int item, int offset);
    return job_base[job] + item * ITEM_WORDS + offset;
  endfunction

  function automatic int item_kind(int job, int item);
    return int'(cases[item_word(job, item, 0)][63:60]);
  endfunction

  // Settings of a job from its header word
  function automatic void read_settings(logic [63:0] header);
    job_shift.push_back(int'(header[13:8]));
  endfunction

  function automatic string describe(logic [15:0] payload, logic done, logic fallback,
                                     logic [7:0] flags, logic [7:0] iterations);
    return $sformatf(
        "payload %h done %0d fallback %0d flags %h iterations %0d",
        payload,
        done,
        fallback,
        flags,
        iterations
    );
  endfunction

  // Check an answer against the model
  task automatic check_answer();
    bit           start;
    int           lane;
    int           job;
    string        got;
    string        wanted;
    logic  [63:0] expect_word;
    lane = asking_lane(int'(rsp.ctx));
    if (lane < 0 && ctx_abandoned[rsp.ctx]) begin
      stale_answers++;
      return;
    end
    if (lane < 0) begin
      fail($sformatf("answer for context %0d, which has not asked", rsp.ctx));
      return;
    end
    answers++;
    expect_word = cases[item_word(lanes[lane].job, lanes[lane].item+lanes[lane].early, 1)];
    got = describe(rsp.payload, rsp.done, rsp.fallback, rsp.flags, rsp.iterations);
    wanted = describe(expect_word[15:0], expect_word[16], expect_word[17], expect_word[31:24],
                      expect_word[39:32]);
    job = lanes[lane].job;
    if (got != wanted) begin
      fail($sformatf(
           "job %0d (%s, N=%0d) context %0d item %0d: %s, expected %s",
           job,
           LABEL_NAMES[job_label[job]],
           job_order[job],
           rsp.ctx,
           lanes[lane].item + lanes[lane].early,
           got,
           wanted
           ));
    end
    lanes[lane].answered = 1'b1;
    latency_min = (cycle - lanes[lane].asked_at < latency_min) ? cycle - lanes[lane].asked_at
        : latency_min;
    latency_max = (cycle - lanes[lane].asked_at > latency_max) ? cycle - lanes[lane].asked_at
        : latency_max;
    count_answer(lanes[lane].job, lanes[lane].item + lanes[lane].early, expect_word, start);
    if (!start && lanes[lane].wrote_at > lanes[lane].asked_at &&
        cycle - lanes[lane].wrote_at < write_latency) begin
      write_latency = cycle - lanes[lane].wrote_at;
    end
  endtask

  // Count what was checked
  // A job asks at the rank point, then for the plan of round 1, which may
  // fall back, then for starts and round plans in turn. Rank points and starts
  // are answered without waiting for writes.
  task automatic count_answer(int job, int item, logic [63:0] expect_word, output bit start);
    int asked_before;
    asked_before = 0;
    for (int i = 0; i < item; i++) begin
      if (item_kind(job, i) == ITEM_REQUEST) asked_before++;
    end
    start = asked_before % 2 == 0;
    if (asked_before == 0) begin
      rank_points++;
    end else if (expect_word[17]) begin
      rank_fallback++;
    end else if (asked_before % 2 == 0) begin
      starts++;
    end else begin
      if (asked_before == 1) rank_pass++;
      if (expect_word[16]) begin
        ends++;
        if (expect_word[24+FLAG_ROUND_CAP]) capped++;
      end else begin
        rounds_planned++;
        for (int k = 1; k < ORDER_MAX; k++) begin
          if (expect_word[k]) targets[expect_word[8+2*((k-1)/2)+:2]]++;
        end
      end
    end
  endtask

  // Drive one write
  // A bank without a source is mostly left unwritten with a random tag, and
  // otherwise written with the tag GMD_SRC_NONE. Either way the unit must not take it.
  task automatic send_write(int job, int item, int ctx);
    logic [31:0] bank_word;
    wb_data.valid  = 1'b1;
    wb_data.ctx    = CTX_W'(ctx);
    wb_data.kind   = um_step_kind_e'($urandom_range(0, 1));
    wb_data.decide = 1'($urandom_range(0, 1));
    wb_data.value  = '0;
    for (int b = 0; b < SCALAR_BANKS; b++) begin
      bank_word = cases[item_word(job, item, 1+b/2)][32*(b%2)+:32];
      sources[b] = um_gmd_src_e'(bank_word[31:29]);
      if (sources[b] != GMD_SRC_NONE) begin
        wb_data.scalar[b].en  = 1'b1;
        wb_data.scalar[b].tag = sources[b];
      end else if ($urandom_range(0, 3) == 0) begin
        wb_data.scalar[b].en  = 1'b1;
        wb_data.scalar[b].tag = GMD_SRC_NONE;
      end else begin
        wb_data.scalar[b].en  = 1'b0;
        wb_data.scalar[b].tag = um_gmd_src_e'($urandom_range(0, 6));
      end
      wb_data.scalar[b].hi   = bank_word[28:27];
      wb_data.scalar[b].data = bank_word[26:0];
    end
    writes_sent++;
  endtask

  // Add the value writes of one item to the write of this cycle
  task automatic send_value(int job, int item);
    logic [63:0] head;
    logic [63:0] data;
    um_bank_t    bank;
    head = cases[item_word(job, item, 0)];
    for (int i = 0; i < 4; i++) begin
      if (!head[VALUE_HEAD_W*i+12]) continue;
      data = cases[item_word(job, item, 1+i)];
      bank = head[VALUE_HEAD_W*i+6+:4];
      wb_data.value[bank].re = head[VALUE_HEAD_W*i+11];
      wb_data.value[bank].im = head[VALUE_HEAD_W*i+10];
      wb_data.value[bank].word = head[VALUE_HEAD_W*i+:6];
      wb_data.value[bank].data.re = data[26:0];
      wb_data.value[bank].data.im = data[58:32];
      values_sent++;
    end
  endtask

  function automatic bit writes_prefix();
    for (int b = 0; b < SCALAR_BANKS; b++) begin
      if (sources[b] == GMD_SRC_GMP) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit writes_diagonal();
    for (int b = 0; b < SCALAR_BANKS; b++) begin
      if (sources[b] == GMD_SRC_G) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Drive one request
  task automatic send_request(int job, int item, int ctx);
    req_valid = 1'b1;
    req = '0;
    req.ctx = CTX_W'(ctx);
    req.mode = MODE_GMD;
    req.order = um_order_t'(job_order[job]);
    req.point = um_dec_point_e'(cases[item_word(job, item, 0)][2:0]);
  endtask

  // Next request within a few writes, or -1
  function automatic int request_ahead(int job, int item);
    for (int i = item; i < job_items[job] && i <= item + EARLY_MAX; i++) begin
      if (item_kind(job, i) == ITEM_REQUEST) return i - item;
    end
    return -1;
  endfunction

  // Start a job on a free lane
  task automatic try_start();
    int lane;
    int ctx;
    if (next_job >= phase_end) begin
      if (restart_ctx >= 0) ctx_busy[restart_ctx] = 1'b0;
      restart_ctx = -1;
      return;
    end
    lane = free_lane();
    if (lane < 0 || (restart_ctx < 0 && $urandom_range(0, 3) == 0)) return;
    if (restart_ctx >= 0) begin
      ctx = restart_ctx;
      restart_ctx = -1;
    end else begin
      ctx = draw_ctx(ctx_busy);
      if (ctx_busy[ctx]) return;
    end
    ctx_abandoned[ctx] = 1'b0;
    lanes[lane] = '{
        busy: 1'b1,
        job: next_job,
        ctx: ctx,
        item: 0,
        gap: $urandom_range(1, 6),
        asked: 1'b0,
        answered: 1'b0,
        early: 0,
        plan: -1,
        waited: 0,
        asked_at: 0,
        wrote_at: 0
    };
    start_context(ctx);
    start.mode = MODE_GMD;
    start.order = um_order_t'(job_order[next_job]);
    next_job++;
  endtask

  // Drop the job of a lane and start its context again next
  task automatic drop_job(int l);
    lanes[l].busy = 1'b0;
    ctx_abandoned[lanes[l].ctx] = 1'b1;
    restart_ctx = lanes[l].ctx;
    abandoned++;
  endtask

  // Restart a context while its writes or its decision are inside the unit
  task automatic restart_inside();
    localparam int STAGES = 2 * ORDER_MAX - 1;
    bit         valid[7+STAGES];
    um_ctx_id_t ctx  [7+STAGES];
    valid[0:6] = '{
        u_gmd.u_track.snoop_valid_q,
        u_gmd.u_track.tol_valid_q[1],
        u_gmd.u_track.tol_valid_q[2],
        u_gmd.u_track.tol_valid_q[3],
        u_gmd.pick,
        u_gmd.view_valid_q,
        u_gmd.plan_valid_q
    };
    ctx[0:6] = '{
        u_gmd.u_track.snoop_q.ctx,
        u_gmd.u_track.tol_q1.ctx,
        u_gmd.u_track.tol_q2.ctx,
        u_gmd.u_track.tol_q3.ctx,
        u_gmd.pick_ctx,
        u_gmd.view_q.ctx,
        u_gmd.plan_q.view.ctx
    };
    for (int stage = 1; stage <= STAGES; stage++) begin
      valid[6+stage] = u_gmd.rank_valid_q[stage];
      ctx[6+stage]   = u_gmd.rank_q[stage].ctx;
    end
    restart_picked(pick_inside(valid, ctx, 11));
  endtask

  // Move a lane on by one item
  task automatic step_lane(int l);
    int job;
    int ahead;
    int drop_odds;
    job = lanes[l].job;

    // Drop a job now and then, most often while it waits, and start its context again
    drop_odds = (lanes[l].asked && !lanes[l].answered) ? 600 : 20000;
    if (restarts_on && restart_ctx < 0 && $urandom_range(0, drop_odds) == 0) begin
      drop_job(l);
      return;
    end

    // Pass an answered request
    if (lanes[l].asked && lanes[l].early == 0) begin
      if (!lanes[l].answered) begin
        lanes[l].waited++;
        if (lanes[l].waited == ANSWER_LIMIT) begin
          fail($sformatf(
               "job %0d context %0d: no answer after %0d cycles", job, lanes[l].ctx, ANSWER_LIMIT));
        end
        return;
      end
      lanes[l].asked = 1'b0;
      lanes[l].answered = 1'b0;
      lanes[l].item++;
      lanes[l].plan = -1;
      lanes[l].gap  = (lanes[l].gap > 4) ? lanes[l].gap : $urandom_range(0, 4);
    end
    if (lane_rests(l)) return;

    // Ask before up to three of the last writes, as after the commit of a marked step
    ahead = request_ahead(job, lanes[l].item);
    if (ahead >= 0 && lanes[l].plan < 0) lanes[l].plan = $urandom_range(0, EARLY_MAX);
    if (!lanes[l].asked && ahead >= 0 && !req_valid && ahead <= lanes[l].plan) begin
      send_request(job, lanes[l].item + ahead, lanes[l].ctx);
      lanes[l].asked = 1'b1;
      lanes[l].answered = 1'b0;
      lanes[l].early = ahead;
      lanes[l].waited = 0;
      lanes[l].asked_at = cycle;
      if (ahead > 0) early_requests++;
      return;
    end
    if (item_kind(job, lanes[l].item) == ITEM_WRITE && !wb_data.valid) begin
      send_write(job, lanes[l].item, lanes[l].ctx);
      lanes[l].wrote_at = cycle;

      // Drop the job right after some diagonal writes, which are still on their way
      if (restarts_on && restart_ctx < 0 && writes_diagonal() && $urandom_range(0, 15) == 0) begin
        drop_job(l);
        return;
      end
      lanes[l].item++;
      if (lanes[l].asked) lanes[l].early--;
      while (lanes[l].item < job_items[job] && item_kind(job, lanes[l].item) == ITEM_VALUE) begin
        send_value(job, lanes[l].item);
        lanes[l].item++;
        if (lanes[l].asked) lanes[l].early--;
      end
      lanes[l].gap = ($urandom_range(0, 9) == 0) ? $urandom_range(10, 40) : $urandom_range(0, 3);

      // Keep the groups that read a G_k a whole step behind it, as they are in the design
      if (writes_diagonal() && lanes[l].gap < DIAGONAL_GAP) lanes[l].gap = DIAGONAL_GAP;

      // Keep the mean ahead of GMW, which depends on it in the design
      if (sources[0] == GMD_SRC_MEAN && lanes[l].gap < MEAN_GAP) lanes[l].gap = MEAN_GAP;

      // Keep the prefix sums ahead of the next write, which in the design comes a step later
      if (writes_prefix() && lanes[l].gap < PREFIX_GAP) lanes[l].gap = PREFIX_GAP;
    end
  endtask

  // Check that a GMD group uses each bank of each memory once for reads and once for writes
  int groups_checked = 0;

  function automatic string opd_name(um_opd_t opd);
    if (opd.kind == OPD_S) return $sformatf("entry %0d", opd.entry);
    return $sformatf("%s(%0d,%0d)", opd.kind.name(), opd.row, opd.col);
  endfunction

  task automatic check_group(um_group_t group, logic [3:0] order);
    um_group_desc_t desc;
    um_opd_t        reads [$];
    um_opd_t        writes[$];
    string          where;
    int             vpes;
    int             bpes;
    desc = gmd_desc(group, order);
    where = $sformatf("N=%0d %s(%0d,%0d,%0d)", order, group.kind.name(), group.k, group.s, group.t);
    vpes = 0;
    bpes = 0;
    for (int p = 0; p < NUM_VPE; p++) begin
      if (!desc.v[p].valid) continue;
      vpes++;
      reads.push_back(desc.v[p].x);
      reads.push_back(desc.v[p].y);
      reads.push_back(desc.v[p].z);
      writes.push_back(desc.v[p].xd);
      writes.push_back(desc.v[p].yd);
      writes.push_back(desc.v[p].zd);
      writes.push_back(desc.v[p].xs);
    end
    for (int p = 0; p < NUM_BPE; p++) begin
      if (!desc.b[p].valid) continue;
      bpes++;
      reads.push_back(desc.b[p].x);
      reads.push_back(desc.b[p].y);
      writes.push_back(desc.b[p].x);
      writes.push_back(desc.b[p].y);
    end
    writes.push_back(desc.clear);
    if (vpes == 0 || vpes > NUM_VPE || bpes > NUM_BPE) begin
      fail($sformatf("%s: %0d value and %0d basis PEs", where, vpes, bpes));
    end
    check_ports(where, reads, order > 4'd4, 1'b0);
    check_ports(where, writes, order > 4'd4, 1'b1);
    groups_checked++;
  endtask

  task automatic check_ports(string where, um_opd_t opds[$], logic wide, logic writing);
    um_opd_t seen  [string];
    string   key;
    bit      clash;
    for (int i = 0; i < opds.size(); i++) begin
      if (opds[i].kind == OPD_ZERO) continue;
      if (opds[i].kind == OPD_S) begin
        key = $sformatf("S%0d", opds[i].entry % SCALAR_BANKS);
      end else begin
        key = $sformatf("%0d:%0d", opds[i].kind, elem_bank(opds[i].row, opds[i].col, wide));
      end
      clash = 1'b0;
      if (seen.exists(key)) begin
        clash = seen[key].kind != opds[i].kind || seen[key].entry != opds[i].entry ||
            seen[key].row != opds[i].row || seen[key].col != opds[i].col;
      end
      if (clash) begin
        fail($sformatf(
             "%s: %s and %s %s one bank",
             where,
             opd_name(
                 seen[key]
             ),
             opd_name(
                 opds[i]
             ),
             writing ? "write" : "read"
             ));
      end
      seen[key] = opds[i];
    end
  endtask

  task automatic check_groups();
    for (int n = 2; n <= ORDER_MAX; n++) begin
      for (int k = 0; k < n - 1; k++) begin
        for (int c = k + 1; c < n; c++) begin
          check_group('{kind: GROUP_RC2R, k: 3'(k), s: 3'(c), t: 3'(c)}, 4'(n));
          for (int t = k + 1; t < n; t++) begin
            if ((t + c) % 2 == 1) begin
              check_group('{kind: GROUP_RR2Z, k: 3'(k), s: 3'(c), t: 3'(t)}, 4'(n));
            end
          end
        end
      end
      for (int i = 0; i < n; i++) begin
        check_group('{kind: GROUP_HLOG, k: 3'(i), s: '0, t: '0}, 4'(n));
      end
      for (int l = 1; l <= $clog2(n); l++) begin
        check_group('{kind: GROUP_GMT, k: 3'(l), s: '0, t: '0}, 4'(n));
      end
      check_group('{kind: GROUP_GMW, k: '0, s: '0, t: '0}, 4'(n));
      for (int d = 1; d < n; d *= 2) begin
        check_group('{kind: GROUP_GMP, k: 3'(d), s: '0, t: '0}, 4'(n));
      end
      for (int k = 1; k < n; k++) begin
        foreach (NODE_GROUPS[g]) begin
          check_group('{kind: NODE_GROUPS[g], k: 3'(k), s: '0, t: '0}, 4'(n));
        end
        for (int target = 0; target < 3; target++) begin
          check_group('{kind: GROUP_EQD, k: 3'(k), s: 3'(target), t: '0}, 4'(n));
        end
      end
      for (int set = 1; set < (1 << (n - 2)); set++) begin
        check_group('{kind: GROUP_EQY, k: '0, s: 3'(set), t: 3'(set >> 3)}, 4'(n));
      end
    end
    $display("um_gmd_tb: %0d GMD group descriptions use each bank once per port", groups_checked);
  endtask

  // Check the conversion against the model, two cycles per word
  task automatic check_conversion();
    int                 count;
    logic signed [32:0] value;
    logic signed [32:0] expected;
    $readmemh(FIX_FILE, fix_cases);
    count = int'(fix_cases[0]);
    if (count == 0 || count >= FIX_MAX || $isunknown(fix_cases[count])) begin
      $fatal(1, "um_gmd_tb: unreadable case file %s", FIX_FILE);
    end
    for (int i = 1; i <= count; i++) begin
      @(negedge clk);
      fix_in = fix_cases[i][26:0];
      repeat (2) @(posedge clk);
      #0.5;
      value = fix_sign ? -$signed({1'b0, fix_magnitude}) : $signed({1'b0, fix_magnitude});
      expected = 33'($signed(fix_cases[i][63:32]));
      if (value !== expected) begin
        fail($sformatf(
             "conversion of %h gives %0d, expected %0d", fix_cases[i][26:0], value, expected));
      end
      if (fix_operand !== (fix_sign ? fix_magnitude : ~fix_magnitude)) begin
        fail($sformatf("operand of %h is %h for magnitude %h and sign %0d", fix_cases[i][26:0],
                       fix_operand, fix_magnitude, fix_sign));
      end
      fix_checked++;
    end
    $display("um_gmd_tb: %0d conversions matched the model", fix_checked);
  endtask

  // Drive on the falling edge

  always @(negedge clk) begin
    if (rst_n) begin
      if (rsp_valid) check_answer();
      start_valid = 1'b0;
      start_ready = 1'b0;
      wb_data.valid = 1'b0;
      req_valid = 1'b0;
      if (restarts_on && restart_ctx < 0 && next_job < phase_end) restart_inside();
      try_start();
      move_lanes();
      offer_refused_start();
    end
  end

  task automatic move_lane(int l);
    if (lanes[l].busy) step_lane(l);
  endtask

  // Lane that runs a job of this mode
  function automatic bit own_lane(int l);
    return lanes[l].busy;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG) begin
        $error("um_gmd_tb: watchdog after %0d cycles", cycle);
        $finish;
      end
    end
  end

  // Run the jobs of one rank shift, the register being global
  task automatic run_phase(int first, bit restarts);
    int shift;
    bit busy;
    shift = job_shift[first];
    open_phase(first, job_shift, restarts);
    glob_cfg.rank_shift = 6'(shift);
    $display("um_gmd_tb: rank shift %0d, jobs %0d to %0d%s", shift, first, phase_end - 1,
             restarts ? ", some dropped and their contexts started again" : "");
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int l = 0; l < LANES; l++) busy |= lanes[l].busy;
    end while (next_job < phase_end || busy);
    repeat (20) @(posedge clk);
    restarts_on = 1'b0;
    $display("um_gmd_tb: rank shift %0d done at cycle %0d, %0d jobs finished, %0d dropped", shift,
             cycle, jobs_done, abandoned);
  endtask

  initial begin
    glob_cfg = '0;
    glob_cfg.rank_shift = 6'd16;
    start_valid = 1'b0;
    start_ready = 1'b0;
    start = '0;
    wb_data = '0;
    for (int b = 0; b < SCALAR_BANKS; b++) sources[b] = GMD_SRC_NONE;
    req_valid = 1'b0;
    req = '0;
    for (int l = 0; l < LANES; l++) lanes[l].busy = 1'b0;
    for (int x = 0; x < NUM_CTX; x++) begin
      ctx_busy[x] = 1'b0;
      ctx_abandoned[x] = 1'b0;
    end
    fix_in = '0;
    read_cases();
    check_groups();
    check_conversion();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (next_job < job_count) run_phase(next_job, 1'b0);
    repeat (RESTART_ROUNDS) run_phase(0, 1'b1);

    $display("um_gmd_tb: %0d jobs, %0d writes, %0d value writes, %0d answers checked,",
             jobs_done, writes_sent, values_sent, answers, " %0d requests sent early",
             early_requests);
    $display("um_gmd_tb: %0d rank points, rank %0d passed and %0d fell back, %0d starts,",
             rank_points, rank_pass, rank_fallback, starts,
             " %0d round plans, %0d ends (%0d at the cap)", rounds_planned, ends, capped);
    $display("um_gmd_tb: targets T0 %0d, T1 %0d, T4 %0d, up to %0d contexts at once", targets[0],
             targets[1], targets[2], busy_peak);
    $display("um_gmd_tb: %0d jobs dropped, %0d of them inside the unit, %0d late answers ignored",
             abandoned, inside_restarts, stale_answers);
    $display("um_gmd_tb: answers %0d to %0d cycles after their requests, %0d after the last write",
             latency_min, latency_max, write_latency);
    report_refused();
    if (answers == 0 || abandoned == 0 || ends + rank_fallback != jobs_done) begin
      fail($sformatf(
           "%0d jobs ended or fell back, %0d finished, %0d dropped",
           ends + rank_fallback,
           jobs_done,
           abandoned
           ));
    end
    report_result();
    $finish;
  end

endmodule
