// Sequencer and context memory testbench

module um_seq_tb;

  import um_pkg::*;
  import um_step_pkg::*;

  localparam int CASE_WORDS = 16384;
  localparam int MAX_JOBS = 1024;
  localparam int SCHEDULE = 64;
  localparam longint WATCHDOG = 400000;
  localparam int BATCH_REPEAT = 4;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT connections
  um_glob_cfg_t                glob_cfg = '0;
  logic [NUM_RINGS-1:0]        ring_aborting;
  logic                        start_valid;
  logic                        start_ready;
  um_ctx_start_t               start;
  logic                        load_req_valid;
  um_load_req_t                load_req;
  um_cpx_t [NUM_BANKS-1:0]     load_data;
  logic                        ctx_free_valid;
  um_ctx_id_t                  ctx_free;
  logic                        step_valid;
  um_step_t                    step;
  um_wb_t                      wb;
  um_vpe_in_t  [NUM_VPE-1:0]   vpe_in;
  um_vpe_out_t [NUM_VPE-1:0]   vpe_out;
  um_dir_t     [NUM_VPE-1:0]   vpe_dir;
  um_bpe_in_t  [NUM_BPE-1:0]   bpe_in;
  um_bpe_out_t [NUM_BPE-1:0]   bpe_out;
  logic                        resv_valid;
  logic                        resv_ready;
  um_store_resv_t              resv;
  logic                        store_valid;
  um_store_tag_t               store_tag;
  um_cpx_t [NUM_BANKS-1:0]     store_v;
  um_cpx_t [NUM_BANKS-1:0]     store_l;
  um_cpx_t [NUM_BANKS-1:0]     store_p;
  logic                        fin_valid;
  um_job_fin_t                 fin;

  um_seq u_seq (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .glob_cfg_i       (glob_cfg),
    .ring_aborting_i  (ring_aborting),
    .start_valid_i    (start_valid),
    .start_ready_o    (start_ready),
    .start_i          (start),
    .load_req_valid_o (load_req_valid),
    .load_req_o       (load_req),
    .ctx_free_valid_o (ctx_free_valid),
    .ctx_free_o       (ctx_free),
    .step_valid_o     (step_valid),
    .step_o           (step),
    .wb_i             (wb),
    .resv_valid_o     (resv_valid),
    .resv_ready_i     (resv_ready),
    .resv_o           (resv),
    .fin_valid_o      (fin_valid),
    .fin_o            (fin)
  );

  um_ctx u_ctx (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .step_valid_i  (step_valid),
    .step_i        (step),
    .wb_o          (wb),
    .load_data_i   (load_data),
    .vpe_in_o      (vpe_in),
    .vpe_out_i     (vpe_out),
    .bpe_in_o      (bpe_in),
    .bpe_out_i     (bpe_out),
    .store_valid_o (store_valid),
    .store_tag_o   (store_tag),
    .store_v_o     (store_v),
    .store_l_o     (store_l),
    .store_p_o     (store_p)
  );

  // Directed checks of the context-memory paths that QRD does not use
  logic direct_start = 1'b0;
  logic direct_done;
  int   direct_errors;

  um_ctx_direct u_direct (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .start_i  (direct_start),
    .done_o   (direct_done),
    .errors_o (direct_errors)
  );

  um_pev u_pev (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .in_i   (vpe_in),
    .out_o  (vpe_out),
    .dir_o  (vpe_dir)
  );

  um_peb u_peb (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .in_i   (bpe_in),
    .vdir_i (vpe_dir),
    .out_o  (bpe_out)
  );

  // Cases from the reference model
  logic [63:0] cases [CASE_WORDS];
  int          seq_length [ORDER_MAX + 1];
  logic [15:0] seq_group [ORDER_MAX + 1][SEQ_LEN_MAX];
  int          case_order [MAX_JOBS];
  logic [53:0] case_in [MAX_JOBS][64];
  logic [53:0] case_r [MAX_JOBS][64];
  logic [53:0] case_q [MAX_JOBS][64];
  int          main_jobs;
  int          batch_jobs;

  // Job stream
  int          stream_case [$];
  int          stream_ring [$];
  int          stream_phase [$];

  // Contexts and staging
  typedef struct {
    bit          busy;
    int          job;
    int          case_index;
    int          order;
    int          quarter;
    int          ring;
    int          phase;
    int          next_group;
    int          next_load;
    int          next_store;
    bit          resv_done;
    bit          stored;
    bit          aborted;
    bit          free_seen;
    int          steps;
    logic [53:0] r_seen [64];
    logic [53:0] q_seen [64];
    longint      last_write [2][64];
  } context_t;

  context_t    ctx_table [NUM_CTX];
  bit          quarter_busy [NUM_QUARTERS];
  int          slot_ctx [STAGE_SLOTS];
  bit          slot_busy [STAGE_SLOTS];

  um_cpx_t [NUM_BANKS-1:0] load_schedule [SCHEDULE];
  bit                      load_scheduled [SCHEDULE];

  // Results
  longint cycle = 0;
  int     errors = 0;
  int     jobs_started = 0;
  int     jobs_stored = 0;
  int     jobs_matched = 0;
  int     jobs_aborted = 0;
  int     jobs_freed = 0;
  int     jobs_reset = 0;
  int     steps_checked = 0;
  int     groups_checked = 0;
  longint min_dependence = 1000;
  longint batch_start = -1;
  longint batch_first = -1;
  longint batch_last = -1;
  int     batch_done = 0;
  longint batch_times [$];
  int     batch_steps = 0;
  int     busy_now = 0;
  int     busy_peak = 0;
  longint busy_sum = 0;
  longint busy_cycles = 0;
  int     last_step_ctx = -1;
  int     job_counter = 0;
  bit     abort_window = 1'b0;
  int     resv_percent = 70;
  bit     present_in_reset = 1'b0;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) begin
      $error("um_seq_tb: cycle %0d: %s", cycle, text);
    end
  endtask

  // Read the cases
  task automatic read_cases(string path);
    int position;
    int count;
    $readmemh(path, cases);
    position = 0;
    for (int n = ORDER_MIN; n <= ORDER_MAX; n++) begin
      seq_length[n] = int'(cases[position]);
      position++;
      for (int g = 0; g < seq_length[n]; g++) begin
        seq_group[n][g] = cases[position][15:0];
        position++;
      end
    end
    main_jobs = int'(cases[position]);
    batch_jobs = int'(cases[position + 1]);
    position += 2;
    count = main_jobs + batch_jobs;
    for (int j = 0; j < count; j++) begin
      int n;
      n = int'(cases[position]);
      position++;
      case_order[j] = n;
      for (int e = 0; e < n * n; e++) case_in[j][e] = cases[position + e][53:0];
      position += n * n;
      for (int e = 0; e < n * n; e++) case_r[j][e] = cases[position + e][53:0];
      position += n * n;
      for (int e = 0; e < n * n; e++) case_q[j][e] = cases[position + e][53:0];
      position += n * n;
    end
    $display("um_seq_tb: read %0d cases and %0d batch matrices from %s", main_jobs,
             batch_jobs, path);
  endtask

  // Element of a bank word in a context, or -1 outside it
  function automatic int element_of(int ctx, int bank, int word, int row_pair);
    int order;
    int quarter;
    int row;
    int col;
    order = ctx_table[ctx].order;
    quarter = ctx_table[ctx].quarter;
    if (order <= 4) begin
      if (word != quarter) return -1;
      row = bank >> 2;
      col = bank & 3;
    end else begin
      if ((word >> 2) != (quarter >> 2)) return -1;
      if (row_pair >= 0 && (word & 3) != row_pair) return -1;
      row = 2 * (word & 3) + (bank >> 3);
      col = ((bank & 7) - row) & 7;
    end
    if (row >= order || col >= order) return -1;
    return row * 8 + col;
  endfunction

  // Allocate a context and its quarters
  function automatic int find_quarter(int order);
    if (order <= 4) begin
      for (int q = 0; q < NUM_QUARTERS; q++) begin
        if (!quarter_busy[q]) return q;
      end
    end else begin
      for (int q = 0; q < NUM_QUARTERS; q += 4) begin
        if (!quarter_busy[q] && !quarter_busy[q + 1] && !quarter_busy[q + 2]
            && !quarter_busy[q + 3]) return q;
      end
    end
    return -1;
  endfunction

  function automatic int find_ctx();
    int free [$];
    for (int x = 0; x < NUM_CTX; x++) begin
      if (!ctx_table[x].busy) free.push_back(x);
    end
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size() - 1)];
  endfunction

  function automatic int find_slot();
    for (int s = 0; s < STAGE_SLOTS; s++) begin
      if (!slot_busy[s]) return s;
    end
    return -1;
  endfunction

  // Check a compute step group by group
  task automatic check_compute(int ctx);
    um_step_issue_t issue;
    bit             owned_v [NUM_VPE];
    bit             owned_b [NUM_BPE];
    int             order;
    issue = step.issue;
    order = ctx_table[ctx].order;
    for (int p = 0; p < NUM_VPE; p++) owned_v[p] = 1'b0;
    for (int p = 0; p < NUM_BPE; p++) owned_b[p] = 1'b0;

    for (int p = 0; p < NUM_VPE; p++) begin
      int          kind;
      int          s;
      int          t;
      int          k;
      int          ex;
      int          ey;
      int          rotations;
      int          basis;
      int          want_rotations;
      int          want_basis;
      logic [15:0] expected;
      bit          seen_v [128];
      bit          seen_l [128];
      int          touched_v [$];
      int          touched_l [$];
      if (!(issue.vpe[p].ctrl.valid && issue.vpe[p].ctrl.op == PE_CVEC)) continue;
      owned_v[p] = 1'b1;

      // Identify the group from its vectoring operands
      if (issue.vpe[p].x.kind != SRC_V || issue.vpe[p].y.kind != SRC_V) begin
        fail($sformatf("ctx %0d: vectoring PE %0d does not read V", ctx, p));
        continue;
      end
      ex = element_of(ctx, issue.vpe[p].x.bank, issue.bank[MEM_V][issue.vpe[p].x.bank].word, -1);
      ey = element_of(ctx, issue.vpe[p].y.bank, issue.bank[MEM_V][issue.vpe[p].y.bank].word, -1);
      if (ex < 0 || ey < 0) begin
        fail($sformatf("ctx %0d: vectoring PE %0d reads outside its context", ctx, p));
        continue;
      end
      if (ex == ey && !issue.vpe[p].x.im && issue.vpe[p].y.im) begin
        kind = 0;
        s = ex / 8;
        t = s;
      end else begin
        kind = 1;
        s = ex / 8;
        t = ey / 8;
        if (ex % 8 != ey % 8 || issue.vpe[p].x.im || issue.vpe[p].y.im) begin
          fail($sformatf("ctx %0d: vectoring PE %0d has mismatched operands", ctx, p));
        end
      end
      k = ex % 8;

      // Groups of a context run in sequence order
      if (ctx_table[ctx].next_group >= seq_length[order]) begin
        fail($sformatf("ctx %0d: group beyond the sequence", ctx));
        continue;
      end
      expected = seq_group[order][ctx_table[ctx].next_group];
      if (expected != 16'((kind << 12) | (s << 8) | (t << 4) | k)) begin
        fail($sformatf("ctx %0d N=%0d: group %0d is %0d(%0d,%0d,%0d), expected %h", ctx, order,
                       ctx_table[ctx].next_group, kind, s, t, k, expected));
      end
      ctx_table[ctx].next_group++;
      groups_checked++;

      // Operands of the group's rotations
      for (int e = 0; e < 128; e++) begin
        seen_v[e] = 1'b0;
        seen_l[e] = 1'b0;
      end
      touched_v.push_back(ex);
      if (kind == 1) touched_v.push_back(ey);
      rotations = 0;
      for (int q = 0; q < NUM_VPE; q++) begin
        int a;
        int b;
        if (!(issue.vpe[q].ctrl.valid && issue.vpe[q].ctrl.op == PE_CROT
              && issue.vpe[q].ctrl.dsrc == DSRC_LOCK && issue.vpe[q].ctrl.dir_pe == p)) continue;
        owned_v[q] = 1'b1;
        rotations++;
        a = element_of(ctx, issue.vpe[q].x.bank, issue.bank[MEM_V][issue.vpe[q].x.bank].word, -1);
        b = element_of(ctx, issue.vpe[q].y.bank, issue.bank[MEM_V][issue.vpe[q].y.bank].word, -1);
        if (a < 0 || b < 0 || a / 8 != s || b / 8 != t || a % 8 <= k || b % 8 != a % 8
            || (kind == 1 && issue.vpe[q].x.im != issue.vpe[q].y.im)
            || (kind == 0 && (issue.vpe[q].x.im || !issue.vpe[q].y.im))
            || issue.vpe[q].ctrl.mirror) begin
          fail($sformatf("ctx %0d: rotation PE %0d of group at PE %0d reads the wrong elements (%0d %0d, group %0d %0d %0d %0d)",
                         ctx, q, p, a, b, kind, s, t, k));
        end else if (seen_v[a * 2 + int'(issue.vpe[q].x.im)]) begin
          fail($sformatf("ctx %0d: element %0d rotated twice in one group", ctx, a));
        end else begin
          seen_v[a * 2 + int'(issue.vpe[q].x.im)] = 1'b1;
          touched_v.push_back(a);
          if (kind == 1) touched_v.push_back(b);
        end
      end
      want_rotations = (kind == 0) ? (order - 1 - k) : 2 * (order - 1 - k);
      if (rotations != want_rotations) begin
        fail($sformatf("ctx %0d: group at PE %0d has %0d rotations, expected %0d", ctx, p,
                       rotations, want_rotations));
      end

      // Basis rotations of columns s and t
      basis = 0;
      for (int q = 0; q < NUM_BPE; q++) begin
        int a;
        int b;
        if (!(issue.bpe[q].ctrl.valid && issue.bpe[q].ctrl.dsrc == DSRC_LOCK
              && issue.bpe[q].ctrl.dir_pe == p)) continue;
        owned_b[q] = 1'b1;
        basis++;
        if (issue.bpe[q].x.kind != SRC_L || issue.bpe[q].y.kind != SRC_L) begin
          fail($sformatf("ctx %0d: basis PE %0d does not read L", ctx, q));
          continue;
        end
        a = element_of(ctx, issue.bpe[q].x.bank, issue.bank[MEM_L][issue.bpe[q].x.bank].word, -1);
        b = element_of(ctx, issue.bpe[q].y.bank, issue.bank[MEM_L][issue.bpe[q].y.bank].word, -1);
        if (a < 0 || b < 0 || a % 8 != s || b % 8 != t || a / 8 != b / 8
            || issue.bpe[q].ctrl.mirror != (kind == 0)
            || (kind == 0 && (issue.bpe[q].x.im || !issue.bpe[q].y.im))
            || (kind == 1 && issue.bpe[q].x.im != issue.bpe[q].y.im)) begin
          fail($sformatf("ctx %0d: basis PE %0d of group at PE %0d reads the wrong elements",
                         ctx, q, p));
        end else if (seen_l[a * 2 + int'(issue.bpe[q].x.im)]) begin
          fail($sformatf("ctx %0d: basis element %0d rotated twice in one group", ctx, a));
        end else begin
          seen_l[a * 2 + int'(issue.bpe[q].x.im)] = 1'b1;
          touched_l.push_back(a);
          if (kind == 1) touched_l.push_back(b);
        end
      end
      want_basis = (kind == 0) ? order : 2 * order;
      if (basis != want_basis) begin
        fail($sformatf("ctx %0d: group at PE %0d has %0d basis PEs, expected %0d", ctx, p,
                       basis, want_basis));
      end

      // Nothing read may still be waiting for a write
      foreach (touched_v[i]) begin
        longint written;
        written = ctx_table[ctx].last_write[0][touched_v[i]];
        if (cycle <= written) begin
          fail($sformatf("ctx %0d: V element %0d read at %0d before its write at %0d", ctx,
                         touched_v[i], cycle, written));
        end else if (cycle - written + STEP_WB_OFFSET < min_dependence) begin
          min_dependence = cycle - written + STEP_WB_OFFSET;
        end
      end
      foreach (touched_l[i]) begin
        if (cycle <= ctx_table[ctx].last_write[1][touched_l[i]]) begin
          fail($sformatf("ctx %0d: L element %0d read before its write", ctx, touched_l[i]));
        end
      end
      foreach (touched_v[i]) ctx_table[ctx].last_write[0][touched_v[i]] = cycle + STEP_WB_OFFSET;
      foreach (touched_l[i]) ctx_table[ctx].last_write[1][touched_l[i]] = cycle + STEP_WB_OFFSET;
    end

    // Every active PE belongs to a group
    for (int p = 0; p < NUM_VPE; p++) begin
      if (issue.vpe[p].ctrl.valid && !owned_v[p]) fail($sformatf("stray value PE %0d", p));
    end
    for (int p = 0; p < NUM_BPE; p++) begin
      if (issue.bpe[p].ctrl.valid && !owned_b[p]) fail($sformatf("stray basis PE %0d", p));
    end
  endtask

  // Check every issued step
  always @(posedge clk) begin
    if (rst_n && step_valid) begin
      int ctx;
      ctx = int'(step.issue.ctx);
      steps_checked++;
      if (!ctx_table[ctx].busy) begin
        fail($sformatf("step for idle context %0d", ctx));
      end else begin
        ctx_table[ctx].steps++;
        if (ctx_table[ctx].phase == 2) batch_steps++;
        if (ctx == last_step_ctx) fail($sformatf("context %0d issued in consecutive cycles", ctx));
        case (step.issue.kind)
          STEP_LOAD: begin
            int rows;
            if (int'(step.issue.index) != ctx_table[ctx].next_load) begin
              fail($sformatf("ctx %0d: load step %0d out of order", ctx, step.issue.index));
            end
            ctx_table[ctx].next_load++;
            rows = (ctx_table[ctx].order <= 4) ? 8 : 2;
            for (int e = 0; e < 64; e++) begin
              if (ctx_table[ctx].order <= 4 || e / 16 == int'(step.issue.index)) begin
                ctx_table[ctx].last_write[0][e] = cycle + STEP_WB_OFFSET;
                ctx_table[ctx].last_write[1][e] = cycle + STEP_WB_OFFSET;
              end
            end
          end
          STEP_STORE: begin
            if (!ctx_table[ctx].resv_done) fail($sformatf("ctx %0d: store before reservation", ctx));
            if (int'(step.issue.index) != ctx_table[ctx].next_store) begin
              fail($sformatf("ctx %0d: store step %0d out of order", ctx, step.issue.index));
            end
            ctx_table[ctx].next_store++;
            for (int e = 0; e < 64; e++) begin
              if (cycle <= ctx_table[ctx].last_write[0][e] || cycle <= ctx_table[ctx].last_write[1][e]) begin
                fail($sformatf("ctx %0d: store step reads element %0d before its write", ctx, e));
              end
            end
          end
          default: begin
            if (ctx_table[ctx].next_load != ((ctx_table[ctx].order <= 4) ? 1 : 4)) begin
              fail($sformatf("ctx %0d: compute step before the loads", ctx));
            end
            check_compute(ctx);
          end
        endcase
      end
      last_step_ctx = ctx;
    end else begin
      last_step_ctx = -1;
    end
  end

  task automatic release_context(int x);
    ctx_table[x].busy = 1'b0;
    for (int q = 0; q < ((ctx_table[x].order <= 4) ? 1 : 4); q++) begin
      quarter_busy[ctx_table[x].quarter + q] = 1'b0;
    end
    jobs_freed++;
    busy_now--;
  endtask

  // Present the next job of the stream
  task automatic present_start();
    begin
      int order;
      int x;
      int quarter;
      int slot;
      order = case_order[stream_case[0]];
      x = find_ctx();
      quarter = find_quarter(order);
      slot = find_slot();
      if (x >= 0 && quarter >= 0 && slot >= 0 && $urandom_range(99) < 90) begin
        ctx_table[x].job = job_counter;
        ctx_table[x].case_index = stream_case[0];
        ctx_table[x].order = order;
        ctx_table[x].quarter = quarter;
        ctx_table[x].ring = stream_ring[0];
        ctx_table[x].phase = stream_phase[0];
        start_valid <= 1'b1;
        start <= '0;
        start.ctx <= CTX_W'(x);
        start.quarter <= QUARTER_W'(quarter);
        start.slot <= STAGE_SLOT_W'(slot);
        start.job <= JOB_ID_W'(job_counter);
        start.ring <= RING_W'(stream_ring[0]);
        start.mode <= MODE_QRD;
        start.order <= ORDER_W'(order);
        start.out_fmt <= OUT_B32;
        start.out_addr <= AXI_ADDR_W'(job_counter * 4096);
        job_counter++;
        void'(stream_case.pop_front());
        void'(stream_ring.pop_front());
        void'(stream_phase.pop_front());
      end
    end
  endtask

  // Load unit: starts, load data and releases
  task automatic load_unit();
    begin
      // Serve load requests
      if (load_req_valid) begin
        int slot;
        int ctx;
        int j;
        um_cpx_t [NUM_BANKS-1:0] data;
        slot = int'(load_req.slot);
        j = int'(load_req.step);
        ctx = slot_ctx[slot];
        if (!slot_busy[slot]) fail($sformatf("load request for idle slot %0d", slot));
        for (int b = 0; b < NUM_BANKS; b++) begin
          int row;
          int col;
          int order;
          order = ctx_table[ctx].order;
          if (order <= 4) begin
            row = b >> 2;
            col = b & 3;
          end else begin
            row = 2 * j + (b >> 3);
            col = ((b & 7) - row) & 7;
          end
          data[b] = (row < order && col < order)
              ? case_in[ctx_table[ctx].case_index][row * order + col] : '0;
        end
        load_schedule[(cycle + LOAD_DATA_OFFSET) % SCHEDULE] = data;
        load_scheduled[(cycle + LOAD_DATA_OFFSET) % SCHEDULE] = 1'b1;
        if (load_req.last) slot_busy[slot] = 1'b0;
      end
      load_data <= load_scheduled[(cycle + 1) % SCHEDULE] ? load_schedule[(cycle + 1) % SCHEDULE]
                                                          : 'x;
      load_scheduled[(cycle + 1) % SCHEDULE] = 1'b0;

      // Release contexts
      // A context may be released once its last store step has read the
      // memories, before its data reaches the store unit.
      if (ctx_free_valid) begin
        int x;
        x = int'(ctx_free);
        if (!ctx_table[x].busy || ctx_table[x].free_seen) fail($sformatf("free of idle context %0d", x));
        if (!ctx_table[x].aborted
            && ctx_table[x].next_store != ((ctx_table[x].order <= 4) ? 1 : 4)) begin
          fail($sformatf("context %0d freed before its store steps or abort", x));
        end
        ctx_table[x].free_seen = 1'b1;
        if (ctx_table[x].stored || ctx_table[x].aborted) release_context(x);
      end

      // Start the next job of the stream
      if (start_valid && start_ready) begin
        int x;
        x = int'(start.ctx);
        ctx_table[x].busy = 1'b1;
        ctx_table[x].stored = 1'b0;
        ctx_table[x].aborted = 1'b0;
        ctx_table[x].free_seen = 1'b0;
        ctx_table[x].resv_done = 1'b0;
        ctx_table[x].next_group = 0;
        ctx_table[x].next_load = 0;
        ctx_table[x].next_store = 0;
        ctx_table[x].steps = 0;
        for (int e = 0; e < 64; e++) begin
          ctx_table[x].last_write[0][e] = -1;
          ctx_table[x].last_write[1][e] = -1;
          ctx_table[x].r_seen[e] = 'x;
          ctx_table[x].q_seen[e] = 'x;
        end
        for (int q = 0; q < ((ctx_table[x].order <= 4) ? 1 : 4); q++) begin
          quarter_busy[ctx_table[x].quarter + q] = 1'b1;
        end
        slot_busy[int'(start.slot)] = 1'b1;
        slot_ctx[int'(start.slot)] = x;
        jobs_started++;
        busy_now++;
        if (ctx_table[x].phase == 2 && batch_start < 0) batch_start = cycle;
        start_valid <= 1'b0;
      end else if (!start_valid && stream_case.size() > 0
                   && !(abort_window && ring_aborting[stream_ring[0]])) begin
        present_start();
      end else if (!start_valid && stream_case.size() > 0) begin
        // Jobs of an aborting ring never reach a context
        void'(stream_case.pop_front());
        void'(stream_ring.pop_front());
        void'(stream_phase.pop_front());
      end

      if (busy_now > busy_peak) busy_peak = busy_now;
    end
  endtask

  // Store unit: reservation, store steps and aborted jobs
  task automatic store_unit();
    begin
      if (resv_valid && resv_ready) begin
        int x;
        x = int'(resv.ctx);
        if (!ctx_table[x].busy || ctx_table[x].resv_done) fail($sformatf("bad reservation for %0d", x));
        if (int'(resv.order) != ctx_table[x].order || int'(resv.job) != (ctx_table[x].job % 128)) begin
          fail($sformatf("reservation fields of context %0d", x));
        end
        ctx_table[x].resv_done = 1'b1;
      end
      resv_ready <= ($urandom_range(99) < resv_percent);

      if (store_valid) begin
        int x;
        int j;
      int order;
        x = int'(store_tag.ctx);
        j = int'(store_tag.step);
        order = ctx_table[x].order;
        for (int b = 0; b < NUM_BANKS; b++) begin
          int row;
          int col;
          if (order <= 4) begin
            row = b >> 2;
            col = b & 3;
          end else begin
            row = 2 * j + (b >> 3);
            col = ((b & 7) - row) & 7;
          end
          if (row < order && col < order) begin
            ctx_table[x].r_seen[row * order + col] = store_v[b];
            ctx_table[x].q_seen[row * order + col] = store_l[b];
          end else if (store_v[b] !== '0 || store_l[b] !== '0) begin
            fail($sformatf("ctx %0d: word outside the matrix is not zero", x));
          end
        end
        if (store_tag.last) begin
          int c;
          int mismatches;
          c = ctx_table[x].case_index;
          mismatches = 0;
          for (int e = 0; e < order * order; e++) begin
            if (ctx_table[x].r_seen[e] !== case_r[c][e] || ctx_table[x].q_seen[e] !== case_q[c][e]) begin
              if (mismatches < 3) begin
                $display("um_seq_tb: case %0d N=%0d element %0d: R %h expected %h, Q %h expected %h",
                         c, order, e, ctx_table[x].r_seen[e], case_r[c][e],
                         ctx_table[x].q_seen[e], case_q[c][e]);
              end
              mismatches++;
            end
          end
          if (mismatches != 0) begin
            fail($sformatf("case %0d (N=%0d): %0d elements differ from the model", c, order,
                           mismatches));
          end else begin
            jobs_matched++;
          end
          ctx_table[x].stored = 1'b1;
          jobs_stored++;
          if (ctx_table[x].free_seen) release_context(x);
          if (ctx_table[x].phase == 2) begin
            if (batch_first < 0) batch_first = cycle;
            batch_last = cycle;
            batch_done++;
            batch_times.push_back(cycle);
          end
        end
      end

      if (fin_valid) begin
        int x;
        x = -1;
        for (int c = 0; c < NUM_CTX; c++) begin
          if (ctx_table[c].busy && (ctx_table[c].job % 128) == int'(fin.job)) x = c;
        end
        if (x < 0) begin
          fail("fin for an unknown job");
        end else begin
          if (fin.status != ST_ABORTED) fail("fin with a status other than aborted");
          if (ctx_table[x].resv_done) fail($sformatf("context %0d aborted after its reservation", x));
          if (ctx_table[x].ring != 2) fail($sformatf("context %0d of ring %0d aborted", x,
                                                      ctx_table[x].ring));
          ctx_table[x].aborted = 1'b1;
          jobs_aborted++;
        end
      end
    end
  endtask

  // Store before load, so that a context released in the same cycle as its
  // last store step is compared before it is reused
  always @(posedge clk) begin
    if (!rst_n) begin
      // Present a start during reset, so that it meets the first cycle after
      if (!present_in_reset) begin
        start_valid <= 1'b0;
      end else if (!start_valid && stream_case.size() > 0) begin
        present_start();
      end
      resv_ready <= 1'b0;
    end else begin
      store_unit();
      load_unit();
    end
  end

  // Cycle count and occupancy
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (batch_first >= 0 && batch_done < batch_jobs * BATCH_REPEAT) begin
        busy_sum += busy_now;
        busy_cycles++;
      end
      if (cycle > WATCHDOG) begin
        $error("um_seq_tb: watchdog after %0d cycles", cycle);
        $finish;
      end
    end
  end

  task automatic wait_idle(string what);
    while (stream_case.size() > 0 || start_valid || busy_now > 0) @(posedge clk);
    repeat (50) @(posedge clk);
    $display("um_seq_tb: %s done at cycle %0d, %0d started, %0d stored, %0d aborted", what,
             cycle, jobs_started, jobs_stored, jobs_aborted);
  endtask

  // Test sequence
  initial begin
    string path;
    int    seed;
    int    order_index [$];
    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/seq_qrd.hex";
    read_cases(path);
    ring_aborting = '0;
    load_data = '0;
    for (int x = 0; x < NUM_CTX; x++) ctx_table[x].busy = 1'b0;
    for (int q = 0; q < NUM_QUARTERS; q++) quarter_busy[q] = 1'b0;
    for (int s = 0; s < STAGE_SLOTS; s++) slot_busy[s] = 1'b0;
    for (int s = 0; s < SCHEDULE; s++) load_scheduled[s] = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Every order, interleaved, twice in shuffled order
    for (int pass = 0; pass < 2; pass++) begin
      order_index.delete();
      for (int j = 0; j < main_jobs; j++) order_index.push_back(j);
      if (pass == 1) order_index.shuffle();
      foreach (order_index[i]) begin
        stream_case.push_back(order_index[i]);
        stream_ring.push_back(i % 4);
        stream_phase.push_back(1);
      end
    end
    $display("um_seq_tb: mixed orders, %0d jobs", stream_case.size());
    wait_idle("mixed orders");

    // 4x4 batch at full rate
    for (int r = 0; r < BATCH_REPEAT; r++) begin
      for (int j = 0; j < batch_jobs; j++) begin
        stream_case.push_back(main_jobs + j);
        stream_ring.push_back(j % 4);
        stream_phase.push_back(2);
      end
    end
    $display("um_seq_tb: 4x4 batch, %0d jobs", stream_case.size());
    wait_idle("4x4 batch");

    // Abort of ring 2 under mixed traffic
    for (int j = 0; j < main_jobs; j++) begin
      stream_case.push_back(j);
      stream_ring.push_back(j % 4);
      stream_phase.push_back(3);
    end
    resv_percent = 20;
    fork
      begin
        repeat (400) @(posedge clk);
        abort_window = 1'b1;
        ring_aborting[2] <= 1'b1;
        repeat (600) @(posedge clk);
        ring_aborting[2] <= 1'b0;
        abort_window = 1'b0;
      end
    join_none
    $display("um_seq_tb: abort of ring 2, %0d jobs", stream_case.size());
    wait_idle("abort");

    // Reset in mid-traffic, then a start in the first cycle after it
    resv_percent = 70;
    for (int j = 0; j < main_jobs; j++) begin
      stream_case.push_back(j);
      stream_ring.push_back(j % 4);
      stream_phase.push_back(4);
    end
    $display("um_seq_tb: reset under traffic, %0d jobs", stream_case.size());
    repeat (300) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    jobs_reset += busy_now;
    $display("um_seq_tb: reset with %0d contexts busy", busy_now);
    stream_case.delete();
    stream_ring.delete();
    stream_phase.delete();
    for (int x = 0; x < NUM_CTX; x++) ctx_table[x].busy = 1'b0;
    for (int q = 0; q < NUM_QUARTERS; q++) quarter_busy[q] = 1'b0;
    for (int s = 0; s < STAGE_SLOTS; s++) slot_busy[s] = 1'b0;
    for (int s = 0; s < SCHEDULE; s++) load_scheduled[s] = 1'b0;
    busy_now = 0;
    last_step_ctx = -1;
    for (int j = 0; j < main_jobs; j++) begin
      stream_case.push_back(j);
      stream_ring.push_back(j % 4);
      stream_phase.push_back(4);
    end
    present_in_reset = 1'b1;
    repeat (4) begin
      @(negedge clk);
      if (start_ready) fail("start accepted in reset");
    end
    if (!start_valid) fail("no start presented in reset");
    @(posedge clk);
    rst_n <= 1'b1;
    present_in_reset = 1'b0;
    wait_idle("reset under traffic");

    // Context-memory paths
    direct_start = 1'b1;
    wait (direct_done);
    errors += direct_errors;

    // Results
    if (jobs_freed + jobs_reset != jobs_started) begin
      fail($sformatf("%0d started, %0d freed, %0d cut by reset", jobs_started, jobs_freed, jobs_reset));
    end
    if (jobs_stored + jobs_aborted + jobs_reset != jobs_started) begin
      fail("a started job neither stored, aborted nor cut by reset");
    end
    if (jobs_aborted == 0) fail("the abort test aborted no context");
    if (min_dependence != STEP_WB_OFFSET + 1) begin
      fail($sformatf("shortest dependent issue %0d, expected %0d", min_dependence, STEP_WB_OFFSET + 1));
    end
    $display("um_seq_tb: %0d steps and %0d groups checked, shortest dependent issue %0d cycles",
             steps_checked, groups_checked, min_dependence);
    $display("um_seq_tb: %0d jobs matched the model bit for bit, %0d aborted, %0d cut by reset",
             jobs_matched, jobs_aborted, jobs_reset);
    $display("um_seq_tb: 4x4 batch of %0d: %0.2f steps per matrix, %0.1f contexts busy on average, peak %0d",
             batch_done, real'(batch_steps) / batch_done, real'(busy_sum) / busy_cycles, busy_peak);
    $display("um_seq_tb: 4x4 batch: %0.2f cycles per matrix from first to last store, %0.2f from first start to last store",
             real'(batch_last - batch_first) / (batch_done - 1),
             real'(batch_last - batch_start) / batch_done);
    $display("um_seq_tb: 4x4 batch: %0.2f cycles per matrix over its middle half",
             real'(batch_times[3 * batch_done / 4] - batch_times[batch_done / 4])
             / (3 * batch_done / 4 - batch_done / 4));
    if (errors == 0) begin
      $display("um_seq_tb: PASS");
    end else begin
      $display("um_seq_tb: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
