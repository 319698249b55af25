// Sequencer and context memory testbench

module um_seq_tb;

  import um_pkg::*;
  import um_step_pkg::*;
  import um_seq_tb_pkg::*;
  import um_gmd_pkg::*;

  localparam string TB_NAME = "um_seq_tb";
  localparam int ERROR_LIMIT = 20;
  localparam int CASE_WORDS = 16384;
  localparam int MAX_JOBS = 1024;
  localparam int SCHEDULE = 64;
  localparam longint WATCHDOG = 400000;
  localparam int BATCH_REPEAT = 4;

  `include "um_seq_dut.svh"

  // Decisions of the modes under test
  assign evd_rsp_valid = 1'b0;
  assign evd_rsp = '0;

  um_seq_pivot u_pivot (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .req_valid_i (dec_req_valid),
    .req_i       (dec_req),
    .wb_data_i   (wb_data),
    .rsp_valid_o (dec_rsp_valid),
    .rsp_o       (dec_rsp)
  );

  // GMD decisions from the scalar writes and their tags
  um_gmd u_gmd (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .glob_cfg_i    (glob_cfg),
    .start_valid_i (start_valid),
    .start_ready_i (start_ready),
    .start_i       (start),
    .wb_data_i     (wb_data),
    .req_valid_i   (dec_req_valid),
    .req_i         (dec_req),
    .rsp_valid_o   (gmd_rsp_valid),
    .rsp_o         (gmd_rsp)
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

  // Directed checks of the step expansion against the group descriptions
  logic expand_start = 1'b0;
  logic expand_done;
  int   expand_errors;

  um_seq_expand_direct u_expand (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .start_i  (expand_start),
    .done_o   (expand_done),
    .errors_o (expand_errors)
  );

  // Cases from the reference model
  logic [63:0] cases [CASE_WORDS];
  int          seq_length [ORDER_MAX + 1];
  logic [15:0] seq_group [ORDER_MAX + 1][SEQ_LEN_MAX];
  int          sqrd_length [ORDER_MAX + 1];
  logic [15:0] sqrd_group [ORDER_MAX + 1][SEQ_LEN_MAX];
  int          case_order [MAX_JOBS];
  logic [53:0] case_in [MAX_JOBS][64];
  logic [53:0] case_r [MAX_JOBS][64];
  logic [53:0] case_q [MAX_JOBS][64];
  logic [53:0] sorted_r [MAX_JOBS][64];
  logic [53:0] sorted_q [MAX_JOBS][64];
  um_perm_t    sorted_perm [MAX_JOBS];
  logic [53:0] gmd_r [MAX_JOBS][64];
  logic [53:0] gmd_q [MAX_JOBS][64];
  logic [53:0] gmd_p [MAX_JOBS][64];
  bit          gmd_zero [MAX_JOBS];
  bit          gmd_rank [MAX_JOBS];
  int          gmd_rounds [MAX_JOBS];
  um_flags_t   gmd_flags [MAX_JOBS];
  um_perm_t    gmd_perm [MAX_JOBS];
  int          gmd_base;
  int          gmd_jobs;
  int          sorted_jobs;
  int          main_jobs;
  int          batch_jobs;

  // Job stream
  int          stream_case [$];
  int          stream_ring [$];
  int          stream_phase [$];
  int          stream_mode [$];

  // Contexts and staging
  typedef struct {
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
    logic [53:0] p_seen [64];
    bit          gmd;
    longint      started;
    longint      last_write [3][64];
    longint      scalar_write [8];
    int          mode;
    int          model_map [8];
    int          decisions;
  } context_t;

  context_t    ctx_table [NUM_CTX];

  // Results
  int     jobs_aborted = 0;
  int     jobs_freed = 0;
  int     jobs_reset = 0;
  int     steps_checked = 0;
  int     groups_checked = 0;
  int     sorted_groups = 0;
  int     sorted_checked = 0;
  int     sorted_matched = 0;
  int     sorted_choices = 0;
  int     factor_checked = 0;
  int     decide_aborts = 0;
  int     gmd_checked = 0;
  int     gmd_matched = 0;
  int     gmd_fallbacks = 0;
  int     gmd_rereads = 0;
  int     gmd_decide_aborts = 0;
  int     reread_wait = -1;
  bit     choice_aborts = 1'b0;
  longint last_pulse = -1000;
  real    factor_worst = 0.0;
  bit     has_followers [NUM_VPE];
  longint min_dependence = 1000;
  longint batch_start = -1;
  longint batch_first = -1;
  longint batch_last = -1;
  int     batch_done = 0;
  longint batch_times [$];
  int     batch_steps = 0;
  longint busy_sum = 0;
  longint busy_cycles = 0;
  int     last_step_ctx = -1;
  bit     abort_window = 1'b0;
  int     resv_percent = 70;
  bit     present_in_reset = 1'b0;

  function automatic um_seq_tb_matrix_t input_matrix(int x);
    return case_in[ctx_table[x].case_index];
  endfunction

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

  // Read the sorted-QRD results of the mixed set
  task automatic read_sorted(string path);
    int position;
    $readmemh(path, cases);
    sorted_jobs = int'(cases[0]);
    position = 1;
    for (int j = 0; j < sorted_jobs; j++) begin
      int n;
      n = int'(cases[position]);
      position++;
      if (n != case_order[j]) fail($sformatf("sorted case %0d has order %0d", j, n));
      for (int e = 0; e < n * n; e++) begin
        if (cases[position + e][53:0] !== case_in[j][e]) begin
          fail($sformatf("sorted case %0d has another input", j));
          break;
        end
      end
      position += n * n;
      for (int e = 0; e < n * n; e++) sorted_r[j][e] = cases[position + e][53:0];
      position += n * n;
      for (int e = 0; e < n * n; e++) sorted_q[j][e] = cases[position + e][53:0];
      position += n * n;
      sorted_perm[j] = um_perm_t'(cases[position]);
      position++;
    end
    if (sorted_jobs != main_jobs) fail($sformatf("%0d sorted cases for %0d jobs", sorted_jobs,
                                                 main_jobs));
    $display("um_seq_tb: read %0d sorted QRD cases from %s", sorted_jobs, path);
  endtask

  // Free slot for a re-read, other than the one of a start being presented
  function automatic int reread_slot();
    return space.find_slot(start_valid ? int'(start.slot) : -1);
  endfunction

  // Sorted QRD sequence in positions, from the QRD sequence of the cases
  function automatic logic [15:0] group_code(int kind, int s, int t, int k);
    return 16'((kind << 12) | (s << 8) | (t << 4) | k);
  endfunction

  task automatic build_sorted();
    for (int n = ORDER_MIN; n <= ORDER_MAX; n++) begin
      int length;
      int pairs;
      length = 0;
      pairs = 0;
      for (int r = 0; r < n; r++) begin
        sqrd_group[n][length] = group_code(2, r, r, 0);
        length++;
      end
      for (int g = 0; g < seq_length[n]; g++) begin
        if (seq_group[n][g][15:12] == 1 && seq_group[n][g][3:0] == 0) begin
          pairs++;
          sqrd_group[n][length] = group_code((pairs == n - 1) ? 4 : 3, seq_group[n][g][11:8],
                                             seq_group[n][g][7:4], 0);
          length++;
        end
      end
      for (int k = 0; k < n; k++) begin
        for (int g = 0; g < seq_length[n]; g++) begin
          if (seq_group[n][g][3:0] == k) begin
            sqrd_group[n][length] = seq_group[n][g];
            length++;
          end
        end
        if (k + 3 <= n) begin
          for (int kind = 5; kind <= 7; kind++) begin
            sqrd_group[n][length] = group_code(kind, k, k, k);
            length++;
          end
        end
      end
      sqrd_length[n] = length;
    end
  endtask

  function automatic logic [15:0] expected_group(int ctx, int index);
    int order;
    order = ctx_table[ctx].order;
    if (ctx_table[ctx].mode == 1) return sqrd_group[order][index];
    return seq_group[order][index];
  endfunction

  function automatic int expected_length(int ctx);
    int order;
    order = ctx_table[ctx].order;
    if (ctx_table[ctx].mode == 1) return sqrd_length[order];
    return seq_length[order];
  endfunction

  // Read the GMD cases, placed after the QRD cases and the batch
  task automatic read_gmd(string path);
    int position;
    $readmemh(path, cases);
    gmd_jobs = int'(cases[0]);
    gmd_base = main_jobs + batch_jobs;
    position = 1;
    for (int j = gmd_base; j < gmd_base + gmd_jobs; j++) begin
      int n;
      n = int'(cases[position]);
      case_order[j] = n;
      gmd_zero[j] = cases[position + 1][0];
      gmd_rank[j] = cases[position + 1][1];
      position += 2;
      for (int e = 0; e < n * n; e++) case_in[j][e] = cases[position + e][53:0];
      position += n * n;
      for (int e = 0; e < n * n; e++) gmd_r[j][e] = cases[position + e][53:0];
      position += n * n;
      for (int e = 0; e < n * n; e++) gmd_q[j][e] = cases[position + e][53:0];
      position += n * n;
      for (int e = 0; e < n * n; e++) gmd_p[j][e] = cases[position + e][53:0];
      position += n * n;
      gmd_rounds[j] = int'(cases[position]);
      gmd_flags[j] = um_flags_t'(cases[position + 1]);
      gmd_perm[j] = um_perm_t'(cases[position + 2]);
      position += 3;
    end
    $display("um_seq_tb: read %0d GMD cases from %s", gmd_jobs, path);
  endtask

  // Position of a memory column in the model's map
  function automatic int position_of(int ctx, int col);
    for (int j = 0; j < 8; j++) begin
      if (ctx_table[ctx].model_map[j] == col) return j;
    end
    return -1;
  endfunction

  // Read of an element or scalar entry that its write is too far off to forward
  task automatic check_read(int ctx, int memory, int element);
    longint written;
    written = (memory == 3) ? ctx_table[ctx].scalar_write[element]
                            : ctx_table[ctx].last_write[memory][element];
    if (cycle + STEP_FWD_DEPTH <= written) begin
      fail($sformatf("ctx %0d: memory %0d entry %0d read at %0d before its write at %0d", ctx,
                     memory, element, cycle, written));
    end
  endtask

  task automatic mark_write(int ctx, int memory, int element);
    if (memory == 3) ctx_table[ctx].scalar_write[element] = cycle + STEP_WB_OFFSET;
    else ctx_table[ctx].last_write[memory][element] = cycle + STEP_WB_OFFSET;
  endtask

  // Element whose real and imaginary parts a value PE reads as x and y, or -1
  function automatic int split_element(int ctx, int p, um_src_kind_e kind, um_mem_e memory);
    um_step_issue_t issue;
    issue = step.issue;
    if (issue.vpe[p].x.kind == kind && issue.vpe[p].y.kind == kind
        && issue.vpe[p].x.bank == issue.vpe[p].y.bank
        && !issue.vpe[p].x.im && issue.vpe[p].y.im) begin
      return space.element_of(ctx, issue.vpe[p].x.bank, issue.bank[memory][issue.vpe[p].x.bank].word);
    end
    return -1;
  endfunction

  // Row and column of a PE that takes one element of its row alone
  function automatic void own_column(int element, output int s, output int t, output int c);
    s = element / 8;
    t = s;
    c = element % 8;
  endfunction

  // Class of a PE with one column of a sorted-QRD group
  // 0 magnitude of a value element, 1 pair of P elements, 2 pre-add,
  // 3 geometric mean. Returns -1 for anything else.
  function automatic int member_class(int ctx, int p, output int s, output int t, output int c);
    um_step_issue_t issue;
    int             e1;
    int             e2;
    issue = step.issue;
    s = -1;
    t = -1;
    c = -1;
    case (issue.vpe[p].ctrl.op)
      PE_CVEC: begin
        e1 = split_element(ctx, p, SRC_V, MEM_V);
        if (e1 >= 0) begin
          own_column(e1, s, t, c);
          return 0;
        end
        if (issue.vpe[p].x.kind == SRC_P && issue.vpe[p].y.kind == SRC_P
            && !issue.vpe[p].x.im && !issue.vpe[p].y.im) begin
          e1 = space.element_of(ctx, issue.vpe[p].x.bank, issue.bank[MEM_P][issue.vpe[p].x.bank].word);
          e2 = space.element_of(ctx, issue.vpe[p].y.bank, issue.bank[MEM_P][issue.vpe[p].y.bank].word);
          if (e1 < 0 || e2 < 0 || e1 % 8 != e2 % 8) return -1;
          s = e1 / 8;
          t = e2 / 8;
          c = e1 % 8;
          return 1;
        end
      end
      PE_PRE: begin
        if (issue.vpe[p].x.kind == SRC_SCALAR && issue.vpe[p].y.kind == SRC_P
            && !issue.vpe[p].y.im && !issue.vpe[p].ctrl.half) begin
          e1 = space.element_of(ctx, issue.vpe[p].y.bank, issue.bank[MEM_P][issue.vpe[p].y.bank].word);
          if (e1 < 0 || int'(issue.vpe[p].x.bank) != e1 % 8) return -1;
          if (!issue.scalar[e1 % 8].en || issue.scalar[e1 % 8].hi != 0) return -1;
          own_column(e1, s, t, c);
          return 2;
        end
      end
      PE_HGM: begin
        e1 = split_element(ctx, p, SRC_P, MEM_P);
        if (e1 >= 0) begin
          own_column(e1, s, t, c);
          return 3;
        end
      end
      default: ;
    endcase
    return -1;
  endfunction

  // Check a sorted-QRD group made of the PEs from p on, and give its size
  task automatic check_members(int ctx, int p, output int size);
    um_step_issue_t issue;
    int             cls;
    int             s;
    int             t;
    int             c;
    int             first_cls;
    int             first_s;
    int             first_t;
    int             cols [$];
    int             n;
    int             order;
    int             kind;
    int             es;
    int             et;
    int             ek;
    int             first;
    logic [15:0]    expected;
    issue = step.issue;
    order = ctx_table[ctx].order;
    n = 0;
    for (int q = p; q < NUM_VPE; q++) begin
      if (!issue.vpe[q].ctrl.valid || has_followers[q]) break;
      if (issue.vpe[q].ctrl.op == PE_CROT) break;
      cls = member_class(ctx, q, s, t, c);
      if (cls < 0) begin
        if (n == 0) fail($sformatf("ctx %0d: value PE %0d has operands of no group", ctx, q));
        break;
      end
      if (n == 0) begin
        first_cls = cls;
        first_s = s;
        first_t = t;
      end else if (cls != first_cls || s != first_s || t != first_t) begin
        break;
      end
      cols.push_back(c);
      n++;
    end
    size = (n == 0) ? 1 : n;
    if (n == 0) return;

    // Compare with the next group of the sequence
    if (ctx_table[ctx].next_group >= expected_length(ctx)) begin
      fail($sformatf("ctx %0d: group beyond the sequence", ctx));
      return;
    end
    expected = expected_group(ctx, ctx_table[ctx].next_group);
    kind = int'(expected[15:12]);
    es = int'(expected[11:8]);
    et = int'(expected[7:4]);
    ek = int'(expected[3:0]);
    first = (kind <= 4) ? 0 : ek + 1;
    if (!((first_cls == 0 && (kind == 2 || kind == 5)) || (first_cls == 1 && (kind == 3 || kind == 4))
          || (first_cls == 2 && kind == 6) || (first_cls == 3 && kind == 7))
        || first_s != es || (first_cls == 1 && first_t != et)) begin
      fail($sformatf("ctx %0d N=%0d: group %0d is class %0d rows (%0d,%0d), expected %h", ctx,
                     order, ctx_table[ctx].next_group, first_cls, first_s, first_t, expected));
    end else if (cols.size() != order - first) begin
      fail($sformatf("ctx %0d: group %h has %0d columns, expected %0d", ctx, expected,
                     cols.size(), order - first));
    end else begin
      foreach (cols[i]) begin
        if (cols[i] != ctx_table[ctx].model_map[first + i]) begin
          fail($sformatf("ctx %0d: group %h column %0d is %0d, the map holds %0d", ctx, expected,
                         i, cols[i], ctx_table[ctx].model_map[first + i]));
        end
      end
    end
    ctx_table[ctx].next_group++;
    groups_checked++;
    sorted_groups++;

    // Reads after writes, then the writes of the group
    foreach (cols[i]) begin
      case (kind)
        2, 5: begin
          check_read(ctx, 0, es * 8 + cols[i]);
          mark_write(ctx, 2, es * 8 + cols[i]);
        end
        3: begin
          check_read(ctx, 2, es * 8 + cols[i]);
          check_read(ctx, 2, et * 8 + cols[i]);
          mark_write(ctx, 2, es * 8 + cols[i]);
        end
        4: begin
          check_read(ctx, 2, es * 8 + cols[i]);
          check_read(ctx, 2, et * 8 + cols[i]);
          mark_write(ctx, 3, cols[i]);
        end
        6: begin
          check_read(ctx, 3, cols[i]);
          check_read(ctx, 2, es * 8 + cols[i]);
          mark_write(ctx, 2, es * 8 + cols[i]);
        end
        default: begin
          check_read(ctx, 2, es * 8 + cols[i]);
          mark_write(ctx, 3, cols[i]);
        end
      endcase
    end
  endtask

  // Check a compute step group by group
  task automatic check_compute(int ctx);
    um_step_issue_t issue;
    bit             owned_v [NUM_VPE];
    bit             owned_b [NUM_BPE];
    int             order;
    issue = step.issue;
    order = ctx_table[ctx].order;
    // GMD groups are checked through the results only
    if (ctx_table[ctx].mode == 2) return;
    for (int p = 0; p < NUM_VPE; p++) owned_v[p] = 1'b0;
    for (int p = 0; p < NUM_BPE; p++) owned_b[p] = 1'b0;
    for (int p = 0; p < NUM_VPE; p++) begin
      has_followers[p] = 1'b0;
      for (int q = 0; q < NUM_VPE; q++) begin
        if (issue.vpe[q].ctrl.valid && issue.vpe[q].ctrl.op == PE_CROT
            && issue.vpe[q].ctrl.dsrc == DSRC_LOCK && issue.vpe[q].ctrl.dir_pe == p) begin
          has_followers[p] = 1'b1;
        end
      end
      for (int q = 0; q < NUM_BPE; q++) begin
        if (issue.bpe[q].ctrl.valid && issue.bpe[q].ctrl.dsrc == DSRC_LOCK
            && issue.bpe[q].ctrl.dir_pe == p) begin
          has_followers[p] = 1'b1;
        end
      end
    end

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
      if (issue.vpe[p].ctrl.valid && !owned_v[p]
          && !(issue.vpe[p].ctrl.op == PE_CVEC && has_followers[p])) begin
        int size;
        check_members(ctx, p, size);
        for (int q = p; q < p + size && q < NUM_VPE; q++) owned_v[q] = 1'b1;
        continue;
      end
      if (!(issue.vpe[p].ctrl.valid && issue.vpe[p].ctrl.op == PE_CVEC) || owned_v[p]) continue;
      owned_v[p] = 1'b1;

      // Identify the group from its vectoring operands
      if (issue.vpe[p].x.kind != SRC_V || issue.vpe[p].y.kind != SRC_V) begin
        fail($sformatf("ctx %0d: vectoring PE %0d does not read V", ctx, p));
        continue;
      end
      ex = space.element_of(ctx, issue.vpe[p].x.bank, issue.bank[MEM_V][issue.vpe[p].x.bank].word);
      ey = space.element_of(ctx, issue.vpe[p].y.bank, issue.bank[MEM_V][issue.vpe[p].y.bank].word);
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
      k = position_of(ctx, ex % 8);

      // Groups of a context run in sequence order
      if (ctx_table[ctx].next_group >= expected_length(ctx)) begin
        fail($sformatf("ctx %0d: group beyond the sequence", ctx));
        continue;
      end
      expected = expected_group(ctx, ctx_table[ctx].next_group);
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
        a = space.element_of(ctx, issue.vpe[q].x.bank, issue.bank[MEM_V][issue.vpe[q].x.bank].word);
        b = space.element_of(ctx, issue.vpe[q].y.bank, issue.bank[MEM_V][issue.vpe[q].y.bank].word);
        if (a < 0 || b < 0 || a / 8 != s || b / 8 != t || position_of(ctx, a % 8) <= k
            || b % 8 != a % 8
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
        a = space.element_of(ctx, issue.bpe[q].x.bank, issue.bank[MEM_L][issue.bpe[q].x.bank].word);
        b = space.element_of(ctx, issue.bpe[q].y.bank, issue.bank[MEM_L][issue.bpe[q].y.bank].word);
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

      // Nothing read may wait for a write further off than forwarding reaches
      foreach (touched_v[i]) begin
        longint written;
        written = ctx_table[ctx].last_write[0][touched_v[i]];
        if (cycle + STEP_FWD_DEPTH <= written) begin
          fail($sformatf("ctx %0d: V element %0d read at %0d before its write at %0d", ctx,
                         touched_v[i], cycle, written));
        end else if (cycle - written + STEP_WB_OFFSET < min_dependence) begin
          min_dependence = cycle - written + STEP_WB_OFFSET;
        end
      end
      foreach (touched_l[i]) begin
        if (cycle + STEP_FWD_DEPTH <= ctx_table[ctx].last_write[1][touched_l[i]]) begin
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
      if (!space.busy[ctx]) begin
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
    space.release_ctx(x);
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
      um_ctx_start_t job_start;
      order = case_order[stream_case[0]];
      x = space.find_ctx();
      quarter = space.find_quarter(order);
      slot = space.find_slot();
      if (x >= 0 && quarter >= 0 && slot >= 0 && $urandom_range(99) < 90) begin
        ctx_table[x].job = job_counter;
        ctx_table[x].case_index = stream_case[0];
        ctx_table[x].order = order;
        ctx_table[x].quarter = quarter;
        ctx_table[x].ring = stream_ring[0];
        ctx_table[x].phase = stream_phase[0];
        ctx_table[x].gmd = (stream_mode[0] == 2);
        ctx_table[x].mode = (stream_mode[0] == 2 && gmd_zero[stream_case[0]]) ? 1 : stream_mode[0];
        job_start = bench_start(x, quarter, slot, job_counter, order);
        job_start.ring = RING_W'(stream_ring[0]);
        job_start.mode = (stream_mode[0] == 2) ? MODE_GMD : (stream_mode[0] == 1) ? MODE_SQRD : MODE_QRD;
        if (stream_mode[0] == 2 && gmd_zero[stream_case[0]]) begin
          job_start.flags = um_flags_t'(1 << FLAG_ZERO_LINE);
        end
        start_valid <= 1'b1;
        start <= job_start;
        job_counter++;
        pop_job();
      end
    end
  endtask

  // Load unit: starts, load data and releases
  task automatic load_unit();
    begin
      serve_load();

      // Re-read the input of a rank fallback into a new slot
      // The context then loads again and runs as sorted QRD.
      reread_done_valid <= 1'b0;
      if (reread_valid && reread_ready) begin
        int x;
        x = int'(reread_ctx);
        if (!ctx_table[x].gmd || int'(reread_order) != ctx_table[x].order
            || int'(reread_job) != ctx_table[x].job % 128 || int'(reread_ring) != ctx_table[x].ring) begin
          fail($sformatf("re-read request of context %0d", x));
        end
        if (!gmd_rank[ctx_table[x].case_index]) fail($sformatf("context %0d re-read without a rank fallback", x));
        reread_wait = 60;
        reread_done_ctx <= reread_ctx;
        gmd_rereads++;
      end else if (reread_wait > 0) begin
        reread_wait--;
      end else if (reread_wait == 0 && reread_slot() >= 0) begin
        int x;
        int slot;
        x = int'(reread_done_ctx);
        slot = reread_slot();
        space.slot_busy[slot] = 1'b1;
        space.slot_ctx[slot] = x;
        reread_done_valid <= 1'b1;
        reread_done_slot <= STAGE_SLOT_W'(slot);
        reread_wait = -1;
        ctx_table[x].mode = 1;
        ctx_table[x].next_group = 0;
        ctx_table[x].next_load = 0;
        ctx_table[x].decisions = 0;
        for (int j = 0; j < 8; j++) ctx_table[x].model_map[j] = j;
      end
      reread_ready <= (reread_wait < 0) && ($urandom_range(99) < 50);

      // Release contexts
      // A context may be released once its last store step has read the
      // memories, before its data reaches the store unit.
      if (ctx_free_valid) begin
        int x;
        x = int'(ctx_free);
        if (!space.busy[x] || ctx_table[x].free_seen) fail($sformatf("free of idle context %0d", x));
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
        space.start(x, ctx_table[x].order, ctx_table[x].quarter, int'(start.slot));
        ctx_table[x].stored = 1'b0;
        ctx_table[x].aborted = 1'b0;
        ctx_table[x].free_seen = 1'b0;
        ctx_table[x].resv_done = 1'b0;
        ctx_table[x].next_group = 0;
        ctx_table[x].next_load = 0;
        ctx_table[x].next_store = 0;
        ctx_table[x].steps = 0;
        ctx_table[x].started = cycle;
        ctx_table[x].decisions = 0;
        for (int j = 0; j < 8; j++) begin
          ctx_table[x].model_map[j] = j;
          ctx_table[x].scalar_write[j] = -1;
        end
        for (int e = 0; e < 64; e++) begin
          ctx_table[x].last_write[0][e] = -1;
          ctx_table[x].last_write[1][e] = -1;
          ctx_table[x].last_write[2][e] = -1;
          ctx_table[x].r_seen[e] = 'x;
          ctx_table[x].q_seen[e] = 'x;
        end
        jobs_started++;
        busy_now++;
        if (ctx_table[x].phase == 2 && batch_start < 0) batch_start = cycle;
        start_valid <= 1'b0;
      end else if (!start_valid && stream_case.size() > 0
                   && !(abort_window && ring_aborting[stream_ring[0]])) begin
        present_start();
      end else if (!start_valid && stream_case.size() > 0) begin
        // Jobs of an aborting ring never reach a context
        pop_job();
      end

      if (busy_now > busy_peak) busy_peak = busy_now;
    end
  endtask

  // Value of an internal float
  function automatic real part_value(logic [26:0] part);
    real value;
    if (part[25:18] == 0) return 0.0;
    value = (1.0 + real'(part[17:0]) / 262144.0) * (2.0 ** (int'(part[25:18]) - 127));
    return part[26] ? -value : value;
  endfunction

  // Largest error of Q times the value memory against the input, over the
  // largest input part. For sorted QRD the value memory holds R with its
  // columns in original order, so the same product gives A.
  function automatic real factor_error(int x);
    int  c;
    int  n;
    real worst;
    real scale;
    c = ctx_table[x].case_index;
    n = ctx_table[x].order;
    worst = 0.0;
    scale = 0.0;
    for (int e = 0; e < n * n; e++) begin
      real re;
      real im;
      re = part_value(case_in[c][e][26:0]);
      im = part_value(case_in[c][e][53:27]);
      if (re < 0) re = -re;
      if (im < 0) im = -im;
      if (re > scale) scale = re;
      if (im > scale) scale = im;
    end
    for (int r = 0; r < n; r++) begin
      for (int col = 0; col < n; col++) begin
        real sum_re;
        real sum_im;
        real error;
        sum_re = 0.0;
        sum_im = 0.0;
        for (int i = 0; i < n; i++) begin
          real q_re;
          real q_im;
          real v_re;
          real v_im;
          q_re = part_value(ctx_table[x].q_seen[r * n + i][26:0]);
          q_im = part_value(ctx_table[x].q_seen[r * n + i][53:27]);
          v_re = part_value(ctx_table[x].r_seen[i * n + col][26:0]);
          v_im = part_value(ctx_table[x].r_seen[i * n + col][53:27]);
          sum_re += q_re * v_re - q_im * v_im;
          sum_im += q_re * v_im + q_im * v_re;
        end
        error = sum_re - part_value(case_in[c][r * n + col][26:0]);
        if (error < 0) error = -error;
        if (error > worst) worst = error;
        error = sum_im - part_value(case_in[c][r * n + col][53:27]);
        if (error < 0) error = -error;
        if (error > worst) worst = error;
      end
    end
    return (scale > 0.0) ? worst / scale : worst;
  endfunction

  // Sorted R: zero below the diagonal in pivot order, real non-negative diagonal
  function automatic int sorted_shape_errors(int x);
    int n;
    int errors_seen;
    n = ctx_table[x].order;
    errors_seen = 0;
    for (int j = 0; j < n; j++) begin
      int col;
      logic [53:0] diagonal;
      col = ctx_table[x].model_map[j];
      diagonal = ctx_table[x].r_seen[j * n + col];
      if (diagonal[53:27] !== '0 || diagonal[26]) errors_seen++;
      for (int r = j + 1; r < n; r++) begin
        if (ctx_table[x].r_seen[r * n + col] !== '0) errors_seen++;
      end
    end
    return errors_seen;
  endfunction

  // Follow the pivot choices on the write data
  // The choice is made here again from the written norms, so that the map of
  // the model does not depend on the pivot unit.
  always @(posedge clk) begin
    if (rst_n && wb_data.valid && wb_data.decide) begin
      int x;
      int j;
      int n;
      int best;
      x = int'(wb_data.ctx);
      j = ctx_table[x].decisions;
      n = ctx_table[x].order;
      best = -1;
      if (ctx_table[x].mode != 1) fail($sformatf("ctx %0d: decision in a QRD job", x));
      for (int c = 0; c < SCALAR_BANKS; c++) begin
        bit expected;
        expected = 1'b0;
        for (int i = j; i < n; i++) begin
          if (ctx_table[x].model_map[i] == c) expected = 1'b1;
        end
        if ((wb_data.scalar[c].en && wb_data.scalar[c].hi == 0) != expected) begin
          fail($sformatf("ctx %0d: choice %0d has norm %0d written %0b, expected %0b", x, j, c,
                         wb_data.scalar[c].en, expected));
        end
        if (expected && (best < 0 || wb_data.scalar[c].data[25:0] < wb_data.scalar[best].data[25:0])) begin
          best = c;
        end
      end
      if (best >= 0) begin
        int from;
        from = position_of(x, best);
        ctx_table[x].model_map[from] = ctx_table[x].model_map[j];
        ctx_table[x].model_map[j] = best;
      end
      ctx_table[x].decisions++;
      sorted_choices++;
    end
  end

  // Stored elements that differ from the model's R and Q, the first three shown
  function automatic int stored_mismatches(int x, string what, string r_name,
                                           logic [53:0] want_r[64], logic [53:0] want_q[64]);
    int order;
    int mismatches;
    order = ctx_table[x].order;
    mismatches = 0;
    for (int e = 0; e < order * order; e++) begin
      if (ctx_table[x].r_seen[e] !== want_r[e] || ctx_table[x].q_seen[e] !== want_q[e]) begin
        if (mismatches < 3) begin
          $display("um_seq_tb: %s %0d N=%0d element %0d: %s %h expected %h, Q %h expected %h",
                   what, ctx_table[x].case_index, order, e, r_name, ctx_table[x].r_seen[e],
                   want_r[e], ctx_table[x].q_seen[e], want_q[e]);
        end
        mismatches++;
      end
    end
    return mismatches;
  endfunction

  // Store unit: reservation, store steps and aborted jobs
  task automatic store_unit();
    begin
      if (resv_valid && resv_ready) begin
        int x;
        x = int'(resv.ctx);
        if (!space.busy[x] || ctx_table[x].resv_done) fail($sformatf("bad reservation for %0d", x));
        if (int'(resv.order) != ctx_table[x].order || int'(resv.job) != (ctx_table[x].job % 128)) begin
          fail($sformatf("reservation fields of context %0d", x));
        end
        if (ctx_table[x].gmd) begin
          int c;
          c = ctx_table[x].case_index;
          if (resv.mode != MODE_GMD || resv.flags !== gmd_flags[c] || resv.perm !== gmd_perm[c]
              || int'(resv.iterations) != gmd_rounds[c]) begin
            fail($sformatf("ctx %0d GMD case %0d: reservation flags %h perm %h rounds %0d, the model gives %h %h %0d",
                           x, c, resv.flags, resv.perm, resv.iterations, gmd_flags[c],
                           gmd_perm[c], gmd_rounds[c]));
          end
        end else if (ctx_table[x].mode == 1) begin
          um_perm_t perm;
          perm = '0;
          for (int j = 0; j < ctx_table[x].order; j++) perm[3 * j +: 3] = 3'(ctx_table[x].model_map[j]);
          if (resv.perm !== sorted_perm[ctx_table[x].case_index]) begin
            fail($sformatf("ctx %0d case %0d: perm %h, the model gives %h", x,
                           ctx_table[x].case_index, resv.perm,
                           sorted_perm[ctx_table[x].case_index]));
          end
          if (resv.mode != MODE_SQRD || resv.perm !== perm) begin
            fail($sformatf("ctx %0d: reservation mode %0d perm %h, expected %h", x, resv.mode,
                           resv.perm, perm));
          end
          if (ctx_table[x].decisions != ctx_table[x].order - 1) begin
            fail($sformatf("ctx %0d: %0d pivot choices for order %0d", x, ctx_table[x].decisions,
                           ctx_table[x].order));
          end
        end else if (resv.mode != MODE_QRD || resv.perm !== '0) begin
          fail($sformatf("ctx %0d: QRD reservation with mode %0d perm %h", x, resv.mode, resv.perm));
        end
        ctx_table[x].resv_done = 1'b1;
      end
      resv_ready <= ($urandom_range(99) < resv_percent);

      if (store_valid) begin
        int x;
        int j;
        int order;
        logic [NUM_BANKS-1:0] outside;
        x = int'(store_tag.ctx);
        j = int'(store_tag.step);
        order = ctx_table[x].order;
        outside = store_words(order, j, store_v, ctx_table[x].r_seen);
        outside |= store_words(order, j, store_l, ctx_table[x].q_seen);
        void'(store_words(order, j, store_p, ctx_table[x].p_seen));
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (outside[b]) fail($sformatf("ctx %0d: word outside the matrix is not zero", x));
        end
        if (store_tag.last) begin
          int c;
          int mismatches;
          real error;
          c = ctx_table[x].case_index;
          mismatches = 0;
          error = ctx_table[x].gmd ? 0.0 : factor_error(x);
          if (!ctx_table[x].gmd) factor_checked++;
          if (error > factor_worst) factor_worst = error;
          if (error > 1.0 / 512.0) begin
            fail($sformatf("case %0d (N=%0d, mode %0d): Q R misses the input by %g", c, order,
                           ctx_table[x].mode, error));
          end
          if (ctx_table[x].gmd) begin
            // A fallback job stores P from its map, so P memory is not compared
            for (int e = 0; e < order * order; e++) begin
              if (ctx_table[x].r_seen[e] !== gmd_r[c][e] || ctx_table[x].q_seen[e] !== gmd_q[c][e]
                  || (!gmd_zero[c] && !gmd_rank[c] && ctx_table[x].p_seen[e] !== gmd_p[c][e])) begin
                if (mismatches < 3) begin
                  $display("um_seq_tb: GMD case %0d N=%0d element %0d: R %h expected %h, Q %h expected %h, P %h expected %h",
                           c, order, e, ctx_table[x].r_seen[e], gmd_r[c][e],
                           ctx_table[x].q_seen[e], gmd_q[c][e], ctx_table[x].p_seen[e],
                           gmd_p[c][e]);
                end
                mismatches++;
              end
            end
            gmd_checked++;
            if (ctx_table[x].phase == 6) begin
              $display("um_seq_tb: GMD case %0d N=%0d: %0d steps, %0d rounds, stored %0d cycles after its start",
                       c, order, ctx_table[x].steps, gmd_rounds[c], cycle - ctx_table[x].started);
            end
            if (gmd_zero[c] || gmd_rank[c]) gmd_fallbacks++;
            if (mismatches != 0) begin
              fail($sformatf("GMD case %0d (N=%0d): %0d elements differ from the model", c,
                             order, mismatches));
            end else begin
              gmd_matched++;
            end
          end else if (ctx_table[x].mode == 1) begin
            mismatches = sorted_shape_errors(x);
            if (mismatches != 0) begin
              fail($sformatf("case %0d (N=%0d): sorted R has %0d elements out of shape", c, order,
                             mismatches));
            end else begin
              sorted_checked++;
            end
            mismatches = stored_mismatches(x, "sorted case", "V", sorted_r[c], sorted_q[c]);
            if (mismatches != 0) begin
              fail($sformatf("sorted case %0d (N=%0d): %0d elements differ from the model", c,
                             order, mismatches));
            end else begin
              sorted_matched++;
            end
          end else begin
            mismatches = stored_mismatches(x, "case", "R", case_r[c], case_q[c]);
            if (mismatches != 0) begin
              fail($sformatf("case %0d (N=%0d): %0d elements differ from the model", c, order,
                             mismatches));
            end else begin
              jobs_matched++;
            end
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
          if (space.busy[c] && (ctx_table[c].job % 128) == int'(fin.job)) x = c;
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

  // Aborts of contexts that wait for a pivot choice
  // In the choice phase ring 2 aborts for one cycle as soon as one of its
  // contexts waits for a choice, at most every 150 cycles.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int x = 0; x < NUM_CTX; x++) begin
        if (u_seq.abort_now[x] && u_seq.phase_q[x] == PH_DECIDE) begin
          decide_aborts++;
          if (ctx_table[x].gmd) gmd_decide_aborts++;
        end
      end
      if (choice_aborts && ring_aborting[2]) begin
        ring_aborting[2] <= 1'b0;
      end else if (choice_aborts && cycle - last_pulse > 150) begin
        for (int x = 0; x < NUM_CTX; x++) begin
          if (u_seq.phase_q[x] == PH_DECIDE && space.busy[x] && ctx_table[x].ring == 2
              && !ring_aborting[2]) begin
            ring_aborting[2] <= 1'b1;
            last_pulse = cycle;
          end
        end
      end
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

  // Add a job to the end of the stream
  task automatic queue_job(int case_index, int ring, int phase, int mode);
    stream_case.push_back(case_index);
    stream_ring.push_back(ring);
    stream_phase.push_back(phase);
    stream_mode.push_back(mode);
  endtask

  // Take the first job off the stream
  task automatic pop_job();
    void'(stream_case.pop_front());
    void'(stream_ring.pop_front());
    void'(stream_phase.pop_front());
    void'(stream_mode.pop_front());
  endtask

  task automatic wait_idle(string what);
    while (stream_case.size() > 0 || start_valid || busy_now > 0) @(posedge clk);
    repeat (50) @(posedge clk);
    $display("um_seq_tb: %s done at cycle %0d, %0d started, %0d stored, %0d aborted", what,
             cycle, jobs_started, jobs_stored, jobs_aborted);
  endtask

  // Reset for a number of cycles under QRD traffic
  // The jobs cut by the reset are dropped and the stream starts again, with
  // a start presented in reset so that it meets the first cycle after it.
  // A length of 0 stops the clock low and pulses the reset with no edge in it.
  task automatic reset_under_traffic(int length, bit after_last_step);
    for (int j = 0; j < main_jobs; j++) begin
      queue_job(j, j % 4, 4, 0);
    end
    $display("um_seq_tb: %0d-cycle reset under traffic, %0d jobs", length, stream_case.size());
    repeat (300) @(posedge clk);
    if (after_last_step) begin
      do @(posedge clk);
      while (!(u_seq.sel_valid && u_seq.sel_next.kind == STEP_COMPUTE && u_seq.sel_next.done));
    end
    if (length == 0) begin
      @(negedge clk);
      clk_hold = 1'b1;
      #1;
      rst_n <= 1'b0;
      start_valid <= 1'b0;
      resv_ready <= 1'b0;
      #1;
    end else begin
      rst_n <= 1'b0;
      @(negedge clk);
    end
    jobs_reset += busy_now;
    $display("um_seq_tb: reset with %0d contexts busy", busy_now);
    stream_case.delete();
    stream_ring.delete();
    stream_phase.delete();
    stream_mode.delete();
    space.clear();
    loads.clear();
    busy_now = 0;
    last_step_ctx = -1;
    for (int j = 0; j < main_jobs; j++) begin
      queue_job(j, j % 4, 4, 0);
    end
    if (length == 0) begin
      rst_n <= 1'b1;
      #1;
      clk_hold = 1'b0;
      wait_idle("reset without a clock edge under traffic");
      return;
    end
    present_in_reset = 1'b1;
    for (int c = 0; c < length; c++) begin
      if (c > 0) @(negedge clk);
      if (start_ready) fail("start accepted in reset");
      @(posedge clk);
    end
    rst_n <= 1'b1;
    @(negedge clk);
    if (!start_valid) fail("no start presented in reset");
    present_in_reset = 1'b0;
    wait_idle($sformatf("%0d-cycle reset under traffic", length));
  endtask

  // Test sequence
  initial begin
    string path;
    int    seed;
    int    order_index [$];
    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/seq_qrd.hex";
    read_cases(path);
    if (!$value$plusargs("sorted=%s", path)) path = "dv/tests/cases/seq_sqrd.hex";
    read_sorted(path);
    if (!$value$plusargs("gmd=%s", path)) path = "dv/tests/cases/seq_gmd.hex";
    read_gmd(path);
    build_sorted();
    glob_cfg.rank_shift = 6'd13;
    ring_aborting = '0;
    load_data = '0;
    space.clear();
    loads.clear();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Every order, interleaved, twice in shuffled order
    for (int pass = 0; pass < 2; pass++) begin
      order_index.delete();
      for (int j = 0; j < main_jobs; j++) order_index.push_back(j);
      if (pass == 1) order_index.shuffle();
      foreach (order_index[i]) begin
        queue_job(order_index[i], i % 4, 1, 0);
      end
    end
    $display("um_seq_tb: mixed orders, %0d jobs", stream_case.size());
    wait_idle("mixed orders");

    // Sorted QRD of every order, then sorted and plain QRD interleaved
    for (int pass = 0; pass < 2; pass++) begin
      order_index.delete();
      for (int j = 0; j < main_jobs; j++) order_index.push_back(j);
      if (pass == 1) order_index.shuffle();
      foreach (order_index[i]) begin
        queue_job(order_index[i], i % 4, 5, (pass == 0 || i % 2 == 0) ? 1 : 0);
      end
    end
    $display("um_seq_tb: sorted QRD, %0d jobs", stream_case.size());
    wait_idle("sorted QRD");

    // GMD of orders 2, 4 and 8, then GMD, QRD and sorted QRD interleaved
    for (int pass = 0; pass < 2; pass++) begin
      order_index.delete();
      for (int j = 0; j < gmd_jobs; j++) order_index.push_back(gmd_base + j);
      if (pass == 1) order_index.shuffle();
      foreach (order_index[i]) begin
        queue_job(order_index[i], i % 4, 6, 2);
        if (pass == 1) begin
          queue_job(i % main_jobs, (i + 1) % 4, 6, i % 2);
        end
      end
    end
    $display("um_seq_tb: GMD, %0d jobs", stream_case.size());
    wait_idle("GMD");

    // 4x4 batch at full rate
    for (int r = 0; r < BATCH_REPEAT; r++) begin
      for (int j = 0; j < batch_jobs; j++) begin
        queue_job(main_jobs + j, j % 4, 2, 0);
      end
    end
    $display("um_seq_tb: 4x4 batch, %0d jobs", stream_case.size());
    wait_idle("4x4 batch");

    // Abort of ring 2 under mixed traffic
    for (int j = 0; j < main_jobs; j++) begin
      queue_job(j, j % 4, 3, j % 2);
      if (j < gmd_jobs) begin
        queue_job(gmd_base + j, (j + 2) % 4, 3, 2);
      end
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

    // Aborts while contexts wait for a pivot choice
    for (int pass = 0; pass < 2; pass++) begin
      for (int j = 0; j < main_jobs; j++) begin
        if (case_order[j] < 3) continue;
        queue_job(j, (j + pass) % 4, 3, 1);
      end
      for (int j = 0; j < gmd_jobs; j++) begin
        queue_job(gmd_base + j, (j + pass) % 4, 3, 2);
      end
    end
    choice_aborts = 1'b1;
    $display("um_seq_tb: aborts during pivot choices, %0d jobs", stream_case.size());
    wait_idle("aborts during pivot choices");
    choice_aborts = 1'b0;

    // Reset in mid-traffic, then a start in the first cycle after it
    resv_percent = 70;
    reset_under_traffic(5, 1'b0);

    // One-cycle reset right after a final compute step is selected, so that
    // the hold and commit stages carry a live step into the reset
    reset_under_traffic(1, 1'b1);

    // Reset without a clock edge while writes and writebacks are in flight
    reset_under_traffic(0, 1'b1);

    // Context-memory paths
    direct_start = 1'b1;
    wait (direct_done);
    errors += direct_errors;

    // Expansion of every group kind
    expand_start = 1'b1;
    wait (expand_done);
    errors += expand_errors;

    // Results
    if (jobs_freed + jobs_reset != jobs_started) begin
      fail($sformatf("%0d started, %0d freed, %0d cut by reset", jobs_started, jobs_freed, jobs_reset));
    end
    if (jobs_stored + jobs_aborted + jobs_reset != jobs_started) begin
      fail("a started job neither stored, aborted nor cut by reset");
    end
    if (jobs_aborted == 0) fail("the abort test aborted no context");
    if (min_dependence != STEP_DEP_ISSUE) begin
      fail($sformatf("shortest dependent issue %0d, expected %0d", min_dependence, STEP_DEP_ISSUE));
    end
    $display("um_seq_tb: %0d steps and %0d groups checked, shortest dependent issue %0d cycles",
             steps_checked, groups_checked, min_dependence);
    $display("um_seq_tb: %0d jobs matched the model bit for bit, %0d aborted, %0d cut by reset",
             jobs_matched, jobs_aborted, jobs_reset);
    $display("um_seq_tb: %0d sorted QRD jobs in shape, %0d matched the model bit for bit, %0d sorted groups, %0d pivot choices",
             sorted_checked, sorted_matched, sorted_groups, sorted_choices);
    $display("um_seq_tb: %0d factorizations within 2^-9, worst %g", factor_checked,
             factor_worst);
    $display("um_seq_tb: %0d contexts aborted while waiting for a decision, %0d of them GMD",
             decide_aborts, gmd_decide_aborts);
    $display("um_seq_tb: %0d GMD jobs matched the model bit for bit out of %0d, %0d of them fallbacks, %0d re-reads",
             gmd_matched, gmd_checked, gmd_fallbacks, gmd_rereads);
    if (gmd_checked == 0 || gmd_matched != gmd_checked) fail("GMD jobs missing or not matching the model");
    if (sorted_checked == 0 || sorted_matched != sorted_checked) begin
      fail("sorted QRD jobs missing or not matching the model");
    end
    if (decide_aborts == 0) fail("no context was aborted while waiting for a pivot choice");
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
