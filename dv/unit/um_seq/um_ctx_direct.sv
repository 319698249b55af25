// Directed context-memory checks

module um_ctx_direct
  import um_pkg::*;
  import um_step_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  input  logic start_i,
  output logic done_o,
  output int   errors_o
);

  localparam int CTX = 5;
  localparam int QUARTER = 9;
  localparam int STEP_GAP = 40;

  // Forwarding cases
  localparam int PLAN_CYCLES = 80;
  localparam int FIRST = 1;
  localparam int WRITE_LAG = STEP_WB_OFFSET - 1;
  localparam int FAR = 40;
  localparam int CTX_A = 7;
  localparam int CTX_B = 12;
  localparam int WORD_A = 20;
  localparam int WORD_A2 = 21;
  localparam int WORD_B = 48;
  localparam int BANK_A = 5;
  localparam int SCALAR_A = 11;
  localparam int DIR_A = 6;
  localparam int OLD = -1;
  localparam int PRINT_LIMIT = 8;

  typedef enum int {
    LOC_BANK,
    LOC_SCALAR,
    LOC_DIR
  } loc_kind_e;

  typedef struct packed {
    loc_kind_e kind;
    int        mem;
    int        bank;
    int        word;
    logic      im;
    int        ctx;
    int        entry;
  } loc_t;

  typedef enum int {
    PROBE_VPE_X,
    PROBE_VPE_Y,
    PROBE_VPE_Z,
    PROBE_VPE_DIR,
    PROBE_BPE_X,
    PROBE_BPE_Y,
    PROBE_BPE_DIR,
    PROBE_STORE_V,
    PROBE_STORE_L,
    PROBE_STORE_P,
    PROBE_STORE_TAG
  } probe_e;

  typedef enum int {
    ROLE_NONE,
    ROLE_WRITER,
    ROLE_READER,
    ROLE_STORE
  } role_e;

  // A check holds the write whose value must be seen, or OLD for the value
  // held before the case
  typedef struct {
    int          issued;
    int          cycle;
    probe_e      probe;
    int          index;
    loc_t        loc;
    int          want_id;
    logic [31:0] prior;
    string       what;
  } check_t;

  typedef struct packed {
    int          at_edge;
    loc_t        loc;
    logic [31:0] value;
  } landing_t;

  logic                        step_valid;
  um_step_t                    step;
  um_wb_t                      wb;
  um_wb_data_t                 wb_data;
  um_cpx_t     [NUM_BANKS-1:0] load_data;
  um_vpe_in_t  [NUM_VPE-1:0]   vpe_in;
  um_vpe_out_t [NUM_VPE-1:0]   vpe_out;
  um_bpe_in_t  [NUM_BPE-1:0]   bpe_in;
  um_bpe_out_t [NUM_BPE-1:0]   bpe_out;
  logic                        store_valid;
  um_store_tag_t               store_tag;
  um_cpx_t     [NUM_BANKS-1:0] store_v;
  um_cpx_t     [NUM_BANKS-1:0] store_l;
  um_cpx_t     [NUM_BANKS-1:0] store_p;

  um_vpe_in_t  [NUM_VPE-1:0]   vpe_seen;
  um_vpe_out_t [NUM_VPE-1:0]   vpe_pipe [L_PE];
  um_bpe_out_t [NUM_BPE-1:0]   bpe_pipe [L_PE];

  // Results given by the forwarding cases in place of the echo
  logic                        inject;
  um_vpe_out_t [NUM_VPE-1:0]   vpe_inject;
  um_bpe_out_t [NUM_BPE-1:0]   bpe_inject;

  // Plan of one forwarding case, cycle by cycle
  role_e                       plan_role   [PLAN_CYCLES];
  logic                        plan_valid  [PLAN_CYCLES];
  um_step_issue_t              plan_issue  [PLAN_CYCLES];
  um_step_write_t              plan_write  [PLAN_CYCLES];
  logic                        plan_inject [PLAN_CYCLES];
  um_vpe_out_t [NUM_VPE-1:0]   plan_vpe    [PLAN_CYCLES];
  um_bpe_out_t [NUM_BPE-1:0]   plan_bpe    [PLAN_CYCLES];
  int                          next_vpe    [PLAN_CYCLES];
  int                          next_bpe    [PLAN_CYCLES];
  int                          next_vz     [PLAN_CYCLES];
  int                          next_vdir   [PLAN_CYCLES];
  check_t                      checks      [$];
  landing_t                    landings    [$];

  // Record of every value written by the cases, and what the memory holds
  logic        [31:0]          written      [$];
  string                       written_note [$];
  um_flt_t                     bank_model   [NUM_MEMS][NUM_BANKS][BANK_WORDS][2];
  um_flt_t                     scalar_model [NUM_CTX][SCALARS_PER_CTX];
  um_dir_t                     dir_model    [NUM_CTX][DIRS_PER_CTX];

  int                          serial = 0;
  string                       case_name;
  int                          case_errors;
  int                          cases_run = 0;
  string                       cases_failed [$];

  um_ctx u_ctx (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .step_valid_i  (step_valid),
    .step_i        (step),
    .wb_o          (wb),
    .wb_data_o     (wb_data),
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

  // Echo PEs: results are the operands, the direction word a pattern of x
  function automatic um_dir_t direction_of(um_flt_t x);
    return DIR_W'(x) ^ DIR_W'(21'h15a5a5);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_VPE; p++) begin
      vpe_pipe[0][p].valid <= vpe_in[p].ctrl.valid;
      vpe_pipe[0][p].x <= vpe_in[p].x;
      vpe_pipe[0][p].y <= vpe_in[p].y;
      vpe_pipe[0][p].z <= vpe_in[p].z;
      vpe_pipe[0][p].dir <= direction_of(vpe_in[p].x);
      bpe_pipe[0][p].valid <= bpe_in[p].ctrl.valid;
      bpe_pipe[0][p].x <= bpe_in[p].x;
      bpe_pipe[0][p].y <= bpe_in[p].y;
    end
    for (int s = 1; s < L_PE; s++) begin
      vpe_pipe[s] <= vpe_pipe[s - 1];
      bpe_pipe[s] <= bpe_pipe[s - 1];
    end
  end

  assign vpe_out = inject ? vpe_inject : vpe_pipe[L_PE - 1];
  assign bpe_out = inject ? bpe_inject : bpe_pipe[L_PE - 1];

  // Pattern words
  function automatic um_flt_t pattern(int bank, int part);
    um_flt_t value;
    value.sign = part[0];
    value.exponent = 8'(100 + bank);
    value.fraction = 18'(bank * 4099 + part * 77 + 1);
    return value;
  endfunction

  function automatic um_flt_t identity(int bank);
    return (bank / 4 == bank % 4) ? FLT_ONE : FLT_ZERO;
  endfunction

  function automatic um_wsel_t result(um_wsrc_e source, logic basis, int pe);
    return '{en: 1'b1, src: source, basis: basis, pe: PE_IDX_W'(pe)};
  endfunction

  task automatic check(logic condition, string text);
    if (condition !== 1'b1) begin
      errors_o++;
      $error("um_ctx_direct: %s", text);
    end
  endtask

  // Issue one step and its write half at their own cycles
  task automatic run_step(um_step_issue_t issue, um_step_write_t write);
    step_valid <= 1'b1;
    step.issue <= issue;
    step.write <= '0;
    @(posedge clk_i);
    step_valid <= 1'b0;
    step.issue <= '0;
    repeat (STEP_WB_OFFSET - 2) @(posedge clk_i);
    step.write <= write;
    @(posedge clk_i);
    step.write <= '0;
  endtask

  // Store step and a check of every word
  task automatic check_store(string what, um_flt_t want_v [NUM_BANKS][2],
                             um_flt_t want_l [NUM_BANKS][2], um_flt_t want_p [NUM_BANKS][2]);
    um_step_issue_t issue;
    issue = '0;
    issue.ctx = CTX_W'(CTX);
    issue.kind = STEP_STORE;
    issue.last = 1'b1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        issue.bank[m][b] = '{en: 1'b1, word: WORD_W'(QUARTER)};
      end
    end
    step_valid <= 1'b1;
    step.issue <= issue;
    @(posedge clk_i);
    step_valid <= 1'b0;
    step.issue <= '0;
    repeat (STORE_DATA_OFFSET - 1) @(posedge clk_i);
    @(negedge clk_i);
    check(store_valid && int'(store_tag.ctx) == CTX && store_tag.last, {what, ": store tag"});
    for (int b = 0; b < NUM_BANKS; b++) begin
      check(store_v[b].re == want_v[b][0] && store_v[b].im == want_v[b][1],
            $sformatf("%s: V bank %0d", what, b));
      check(store_l[b].re == want_l[b][0] && store_l[b].im == want_l[b][1],
            $sformatf("%s: L bank %0d", what, b));
      check(store_p[b].re == want_p[b][0] && store_p[b].im == want_p[b][1],
            $sformatf("%s: P bank %0d", what, b));
    end
    repeat (STEP_GAP) @(posedge clk_i);
  endtask

  // Names
  function automatic string mem_name(int mem);
    case (mem)
      MEM_V:   return "V";
      MEM_L:   return "L";
      default: return "P";
    endcase
  endfunction

  function automatic string half_name(logic im);
    return im ? "imaginary" : "real";
  endfunction

  function automatic string entry_name(loc_kind_e kind);
    return kind == LOC_SCALAR ? "scalar entry" : "direction entry";
  endfunction

  function automatic string loc_name(loc_t loc);
    if (loc.kind == LOC_BANK) begin
      return $sformatf("%s bank %0d word %0d %s half", mem_name(loc.mem), loc.bank, loc.word,
                       half_name(loc.im));
    end
    return $sformatf("%s %0d of context %0d", entry_name(loc.kind), loc.entry, loc.ctx);
  endfunction

  function automatic string distance_note(int distance);
    if (distance < STEP_DEP_ISSUE) return "write not due yet, old value";
    if (distance == STEP_DEP_ISSUE) return "write lands at the edge after the read cycle";
    if (distance == STEP_DEP_ISSUE + 1) return "write lands at the edge ending the read cycle";
    return "write already in the memory";
  endfunction

  // Locations
  function automatic loc_t bank_loc(int mem, int bank, int word, logic im);
    loc_t loc;
    loc = '0;
    loc.kind = LOC_BANK;
    loc.mem = mem;
    loc.bank = bank;
    loc.word = word;
    loc.im = im;
    return loc;
  endfunction

  function automatic loc_t entry_loc(loc_kind_e kind, int ctx, int entry);
    loc_t loc;
    loc = '0;
    loc.kind = kind;
    loc.ctx = ctx;
    loc.entry = entry;
    return loc;
  endfunction

  // Model of the memory, updated at the edge that lands each write
  function automatic logic [31:0] model_get(loc_t loc);
    case (loc.kind)
      LOC_BANK:   return 32'(bank_model[loc.mem][loc.bank][loc.word][loc.im]);
      LOC_SCALAR: return 32'(scalar_model[loc.ctx][loc.entry]);
      default:    return 32'(dir_model[loc.ctx][loc.entry]);
    endcase
  endfunction

  function automatic void model_put(loc_t loc, logic [31:0] value);
    case (loc.kind)
      LOC_BANK:   bank_model[loc.mem][loc.bank][loc.word][loc.im] = um_flt_t'(value[FLT_W-1:0]);
      LOC_SCALAR: scalar_model[loc.ctx][loc.entry] = um_flt_t'(value[FLT_W-1:0]);
      default:    dir_model[loc.ctx][loc.entry] = um_dir_t'(value[DIR_W-1:0]);
    endcase
  endfunction

  // Fresh values, each one written once
  function automatic um_flt_t fresh_float();
    um_flt_t value;
    serial++;
    value.sign = serial[0];
    value.exponent = 8'(64 + serial % 128);
    value.fraction = 18'(serial * 1009 + 3);
    return value;
  endfunction

  function automatic um_dir_t fresh_dir();
    serial++;
    return DIR_W'(serial * 40503 + 11);
  endfunction

  // Errors
  task automatic fail(string text);
    errors_o++;
    case_errors++;
    if (case_errors <= PRINT_LIMIT) $error("um_ctx_direct: %s: %s", case_name, text);
  endtask

  task automatic bench_fail(string text);
    errors_o++;
    case_errors++;
    $error("um_ctx_direct: bench: %s: %s", case_name, text);
  endtask

  // Plan a case
  task automatic begin_case(string name);
    case_name = name;
    case_errors = 0;
    cases_run++;
    $display("um_ctx_direct: forwarding %0d: %s", cases_run, name);
    for (int t = 0; t < PLAN_CYCLES; t++) begin
      plan_role[t] = ROLE_NONE;
      plan_valid[t] = 1'b0;
      plan_issue[t] = '0;
      plan_write[t] = '0;
      plan_inject[t] = 1'b0;
      plan_vpe[t] = '0;
      plan_bpe[t] = '0;
      next_vpe[t] = 0;
      next_bpe[t] = 0;
      next_vz[t] = 0;
      next_vdir[t] = 0;
    end
    checks.delete();
    landings.delete();
  endtask

  task automatic take_cycle(int t, int ctx, um_step_kind_e kind, role_e role);
    if (t < 0 || t + WRITE_LAG + 2 >= PLAN_CYCLES || plan_role[t] != ROLE_NONE) begin
      bench_fail($sformatf("cycle %0d cannot take a step", t));
      return;
    end
    plan_role[t] = role;
    plan_valid[t] = 1'b1;
    plan_issue[t].ctx = CTX_W'(ctx);
    plan_issue[t].kind = kind;
  endtask

  task automatic add_check(int issued, int offset, probe_e probe, int index, loc_t loc,
                           int want_id, string what);
    check_t entry;
    entry.issued = issued;
    entry.cycle = issued + offset;
    entry.probe = probe;
    entry.index = index;
    entry.loc = loc;
    entry.want_id = want_id;
    entry.prior = model_get(loc);
    entry.what = what;
    checks.push_back(entry);
  endtask

  // Record a write that lands at the edge ending cycle t + STEP_WB_OFFSET
  function automatic int land(int t, loc_t loc, logic [31:0] value);
    landing_t entry;
    entry.at_edge = t + STEP_WB_OFFSET;
    entry.loc = loc;
    entry.value = value;
    landings.push_back(entry);
    written.push_back(value);
    written_note.push_back($sformatf("%s written by the step issued in cycle %0d", loc_name(loc),
                                     t));
    return written.size() - 1;
  endfunction

  // Writer steps: the results of the write half are given to the PEs'
  // outputs in the cycle of the write half
  task automatic writer(int t, int ctx);
    take_cycle(t, ctx, STEP_COMPUTE, ROLE_WRITER);
    plan_write[t + WRITE_LAG].valid = 1'b1;
    plan_write[t + WRITE_LAG].ctx = CTX_W'(ctx);
    plan_write[t + WRITE_LAG].kind = STEP_COMPUTE;
    plan_inject[t + WRITE_LAG] = 1'b1;
  endtask

  task automatic use_vpe(int t, int pe);
    plan_issue[t].vpe[pe].ctrl = '{valid: 1'b1, op: PE_COPY, dsrc: DSRC_LOCK, dir_pe: '0,
                                   mirror: 1'b0, half: 1'b0};
    plan_vpe[t + WRITE_LAG][pe].valid = 1'b1;
  endtask

  task automatic wr_word(int t, int mem, int bank, int word, logic re_en, logic im_en,
                         output int re_id, output int im_id);
    int      w;
    int      pe;
    logic    basis;
    um_flt_t re_value;
    um_flt_t im_value;
    w = t + WRITE_LAG;
    re_id = OLD;
    im_id = OLD;
    if (plan_role[t] != ROLE_WRITER) begin
      bench_fail($sformatf("no writer step in cycle %0d", t));
      return;
    end
    if (plan_write[w].bank[mem][bank].re.en || plan_write[w].bank[mem][bank].im.en) begin
      bench_fail($sformatf("two writes of %s bank %0d in one step", mem_name(mem), bank));
      return;
    end
    re_value = fresh_float();
    im_value = fresh_float();
    basis = (mem == MEM_L);
    if (basis) begin
      pe = next_bpe[t]++;
      plan_issue[t].bpe[pe].ctrl = '{valid: 1'b1, dsrc: DSRC_LOCK, dir_pe: '0, mirror: 1'b0,
                                     zpass: 1'b0};
      plan_bpe[w][pe] = '{valid: 1'b1, x: re_value, y: im_value};
    end else begin
      pe = next_vpe[t]++;
      use_vpe(t, pe);
      plan_vpe[w][pe].x = re_value;
      plan_vpe[w][pe].y = im_value;
    end
    plan_write[w].bank[mem][bank].word = WORD_W'(word);
    if (re_en) begin
      plan_write[w].bank[mem][bank].re = result(WS_X, basis, pe);
      re_id = land(t, bank_loc(mem, bank, word, 1'b0), 32'(re_value));
    end
    if (im_en) begin
      plan_write[w].bank[mem][bank].im = result(WS_Y, basis, pe);
      im_id = land(t, bank_loc(mem, bank, word, 1'b1), 32'(im_value));
    end
  endtask

  task automatic wr_entry(int t, loc_kind_e kind, int entry, output int id);
    int ctx;
    int w;
    int pe;
    int bank;
    w = t + WRITE_LAG;
    id = OLD;
    ctx = int'(plan_issue[t].ctx);
    if (plan_role[t] != ROLE_WRITER) begin
      bench_fail($sformatf("no writer step in cycle %0d", t));
      return;
    end
    if (kind == LOC_SCALAR) begin
      um_flt_t value;
      bank = entry % SCALAR_BANKS;
      if (plan_write[w].scalar[bank].sel.en) begin
        bench_fail($sformatf("two writes of scalar bank %0d in one step", bank));
        return;
      end
      value = fresh_float();
      pe = next_vz[t]++;
      use_vpe(t, pe);
      plan_vpe[w][pe].z = value;
      plan_write[w].scalar[bank] = '{hi: SCALAR_HI_W'(entry / SCALAR_BANKS),
                                     sel: result(WS_Z, 1'b0, pe), tag: GMD_SRC_NONE};
      id = land(t, entry_loc(kind, ctx, entry), 32'(value));
    end else begin
      um_dir_t value;
      bank = entry % DIR_BANKS;
      if (plan_write[w].dir[bank].en) begin
        bench_fail($sformatf("two writes of direction bank %0d in one step", bank));
        return;
      end
      value = fresh_dir();
      pe = next_vdir[t]++;
      use_vpe(t, pe);
      plan_vpe[w][pe].dir = value;
      plan_write[w].dir[bank] = '{en: 1'b1, hi: DIR_HI_W'(entry / DIR_BANKS), pe: PE_IDX_W'(pe)};
      id = land(t, entry_loc(kind, ctx, entry), 32'(value));
    end
  endtask

  // Reader steps, checked at the PE inputs
  task automatic reader(int t, int ctx);
    take_cycle(t, ctx, STEP_COMPUTE, ROLE_READER);
  endtask

  task automatic read_bank(int t, int mem, int bank, int word);
    if (plan_issue[t].bank[mem][bank].en && int'(plan_issue[t].bank[mem][bank].word) != word) begin
      bench_fail($sformatf("two words of %s bank %0d in one step", mem_name(mem), bank));
    end
    plan_issue[t].bank[mem][bank] = '{en: 1'b1, word: WORD_W'(word)};
  endtask

  function automatic um_src_kind_e src_of(int mem);
    case (mem)
      MEM_V:   return SRC_V;
      MEM_L:   return SRC_L;
      default: return SRC_P;
    endcase
  endfunction

  // Read both halves of a word on the x and y operands of a value or basis PE
  task automatic rd_word(int t, int mem, int bank, int word, logic basis, int want_re,
                         int want_im);
    rd_parts(t, mem, bank, word, basis, 1'b1, 1'b1, want_re, want_im);
  endtask

  // Read one part of a word, with the other operand left at zero
  // A part that a write leaves alone while the other part lands at the end
  // of the read cycle is not promised, so such cases read the written part
  // alone.
  task automatic rd_part(int t, int mem, int bank, int word, logic basis, logic im, int want);
    rd_parts(t, mem, bank, word, basis, !im, im, want, want);
  endtask

  // Read the real part on x and the imaginary part on y of one PE
  task automatic rd_parts(int t, int mem, int bank, int word, logic basis, logic use_re,
                          logic use_im, int want_re, int want_im);
    int      pe;
    string   where;
    um_src_t re_src;
    um_src_t im_src;
    if (plan_role[t] != ROLE_READER) begin
      bench_fail($sformatf("no reader step in cycle %0d", t));
      return;
    end
    read_bank(t, mem, bank, word);
    re_src = use_re ? '{kind: src_of(mem), bank: BANK_W'(bank), im: 1'b0} : '0;
    im_src = use_im ? '{kind: src_of(mem), bank: BANK_W'(bank), im: 1'b1} : '0;
    if (basis) begin
      pe = next_bpe[t]++;
      plan_issue[t].bpe[pe].ctrl = '{valid: 1'b1, dsrc: DSRC_LOCK, dir_pe: '0, mirror: 1'b0,
                                     zpass: 1'b0};
      plan_issue[t].bpe[pe].x = re_src;
      plan_issue[t].bpe[pe].y = im_src;
      where = $sformatf("basis PE %0d", pe);
      if (use_re) begin
        add_check(t, STEP_PE_START, PROBE_BPE_X, pe, bank_loc(mem, bank, word, 1'b0), want_re,
                  {where, " x"});
      end
      if (use_im) begin
        add_check(t, STEP_PE_START, PROBE_BPE_Y, pe, bank_loc(mem, bank, word, 1'b1), want_im,
                  {where, " y"});
      end
    end else begin
      pe = next_vpe[t]++;
      plan_issue[t].vpe[pe].ctrl = '{valid: 1'b1, op: PE_COPY, dsrc: DSRC_LOCK, dir_pe: '0,
                                     mirror: 1'b0, half: 1'b0};
      plan_issue[t].vpe[pe].x = re_src;
      plan_issue[t].vpe[pe].y = im_src;
      where = $sformatf("value PE %0d", pe);
      if (use_re) begin
        add_check(t, STEP_PE_START, PROBE_VPE_X, pe, bank_loc(mem, bank, word, 1'b0), want_re,
                  {where, " x"});
      end
      if (use_im) begin
        add_check(t, STEP_PE_START, PROBE_VPE_Y, pe, bank_loc(mem, bank, word, 1'b1), want_im,
                  {where, " y"});
      end
    end
  endtask

  // Read a scalar on x and z of a value PE, or a direction word on a value
  // and a basis PE in stored replay
  task automatic rd_entry(int t, loc_kind_e kind, int entry, int want_id);
    int   ctx;
    int   pe;
    int   bank;
    loc_t loc;
    if (plan_role[t] != ROLE_READER) begin
      bench_fail($sformatf("no reader step in cycle %0d", t));
      return;
    end
    ctx = int'(plan_issue[t].ctx);
    loc = entry_loc(kind, ctx, entry);
    pe = next_vpe[t]++;
    if (kind == LOC_SCALAR) begin
      bank = entry % SCALAR_BANKS;
      if (plan_issue[t].scalar[bank].en
          && int'(plan_issue[t].scalar[bank].hi) != entry / SCALAR_BANKS) begin
        bench_fail($sformatf("two words of scalar bank %0d in one step", bank));
      end
      plan_issue[t].scalar[bank] = '{en: 1'b1, hi: SCALAR_HI_W'(entry / SCALAR_BANKS)};
      plan_issue[t].vpe[pe].ctrl = '{valid: 1'b1, op: PE_COPY, dsrc: DSRC_LOCK, dir_pe: '0,
                                     mirror: 1'b0, half: 1'b0};
      plan_issue[t].vpe[pe].x = '{kind: SRC_SCALAR, bank: BANK_W'(bank), im: 1'b0};
      plan_issue[t].vpe[pe].z = '{kind: SRC_SCALAR, bank: BANK_W'(bank), im: 1'b0};
      add_check(t, STEP_PE_START, PROBE_VPE_X, pe, loc, want_id,
                $sformatf("value PE %0d x", pe));
      add_check(t, STEP_PE_START, PROBE_VPE_Z, pe, loc, want_id,
                $sformatf("value PE %0d z", pe));
    end else begin
      int q;
      bank = entry % DIR_BANKS;
      if (plan_issue[t].dir[bank].en && int'(plan_issue[t].dir[bank].hi) != entry / DIR_BANKS) begin
        bench_fail($sformatf("two words of direction bank %0d in one step", bank));
      end
      plan_issue[t].dir[bank] = '{en: 1'b1, hi: DIR_HI_W'(entry / DIR_BANKS)};
      plan_issue[t].vpe[pe].ctrl = '{valid: 1'b1, op: PE_CROT, dsrc: DSRC_STORE, dir_pe: '0,
                                     mirror: 1'b0, half: 1'b0};
      plan_issue[t].vpe[pe].dir_bank = DIR_BANK_W'(bank);
      q = next_bpe[t]++;
      plan_issue[t].bpe[q].ctrl = '{valid: 1'b1, dsrc: DSRC_STORE, dir_pe: '0, mirror: 1'b0,
                                    zpass: 1'b0};
      plan_issue[t].bpe[q].dir_bank = DIR_BANK_W'(bank);
      add_check(t, STEP_PE_START, PROBE_VPE_DIR, pe, loc, want_id,
                $sformatf("value PE %0d direction", pe));
      add_check(t, STEP_PE_START, PROBE_BPE_DIR, q, loc, want_id,
                $sformatf("basis PE %0d direction", q));
    end
  endtask

  // Store step of one word of every bank, all halves expected old until
  // store_expect names a write
  task automatic store(int t, int ctx, int word);
    take_cycle(t, ctx, STEP_STORE, ROLE_STORE);
    plan_issue[t].last = 1'b1;
    add_check(t, STORE_DATA_OFFSET, PROBE_STORE_TAG, 0, entry_loc(LOC_BANK, ctx, 0), OLD,
              "store tag");
    for (int m = 0; m < NUM_MEMS; m++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        plan_issue[t].bank[m][b] = '{en: 1'b1, word: WORD_W'(word)};
        for (int h = 0; h < 2; h++) begin
          add_check(t, STORE_DATA_OFFSET, probe_e'(PROBE_STORE_V + m), b,
                    bank_loc(m, b, word, h[0]), OLD, "store data");
        end
      end
    end
  endtask

  task automatic store_expect(int t, int mem, int bank, logic im, int id);
    int found;
    found = 0;
    foreach (checks[i]) begin
      if (checks[i].cycle == t + STORE_DATA_OFFSET
          && checks[i].probe == probe_e'(PROBE_STORE_V + mem) && checks[i].index == bank
          && checks[i].loc.im == im) begin
        checks[i].want_id = id;
        found++;
      end
    end
    if (found != 1) bench_fail($sformatf("no store check of %s bank %0d", mem_name(mem), bank));
  endtask

  // A read issued in cycle r sees every write that lands at the edge ending
  // r + 1 or earlier, the last two of them through forwarding
  function automatic logic seen(int write_t, int read_t);
    return write_t + STEP_WB_OFFSET <= read_t + 1;
  endfunction

  function automatic int latest(int first_id, int first_t, int second_id, int second_t,
                                int read_t);
    if (second_id != OLD && seen(second_t, read_t)) return second_id;
    if (first_id != OLD && seen(first_t, read_t)) return first_id;
    return OLD;
  endfunction

  // Run the plan
  function automatic logic [31:0] probe_value(probe_e probe, int index, logic im);
    case (probe)
      PROBE_VPE_X:   return 32'(vpe_in[index].x);
      PROBE_VPE_Y:   return 32'(vpe_in[index].y);
      PROBE_VPE_Z:   return 32'(vpe_in[index].z);
      PROBE_VPE_DIR: return 32'(vpe_in[index].dir);
      PROBE_BPE_X:   return 32'(bpe_in[index].x);
      PROBE_BPE_Y:   return 32'(bpe_in[index].y);
      PROBE_BPE_DIR: return 32'(bpe_in[index].dir);
      PROBE_STORE_V: return im ? 32'(store_v[index].im) : 32'(store_v[index].re);
      PROBE_STORE_L: return im ? 32'(store_l[index].im) : 32'(store_l[index].re);
      PROBE_STORE_P: return im ? 32'(store_p[index].im) : 32'(store_p[index].re);
      default:       return 'x;
    endcase
  endfunction

  task automatic evaluate(int t);
    logic [31:0] want;
    logic [31:0] seen_value;
    string       source;
    foreach (checks[i]) begin
      if (checks[i].cycle == t) begin
        if (checks[i].probe == PROBE_STORE_TAG) begin
          if (!(store_valid === 1'b1 && int'(store_tag.ctx) == checks[i].loc.ctx
                && store_tag.last === 1'b1)) begin
            fail($sformatf("store tag, step issued in cycle %0d: valid %b, context %0d, last %b",
                           checks[i].issued, store_valid, store_tag.ctx, store_tag.last));
          end
        end else begin
          if (checks[i].want_id == OLD) begin
            want = checks[i].prior;
            source = "value before the case";
          end else begin
            want = written[checks[i].want_id];
            source = written_note[checks[i].want_id];
          end
          if (model_get(checks[i].loc) !== want) begin
            bench_fail($sformatf("%s on %s: the case expects %h (%s), the record holds %h",
                                 loc_name(checks[i].loc), checks[i].what, want, source,
                                 model_get(checks[i].loc)));
          end
          seen_value = probe_value(checks[i].probe, checks[i].index, checks[i].loc.im);
          if (seen_value !== want) begin
            fail($sformatf("%s on %s, read issued in cycle %0d: expected %h (%s), seen %h",
                           loc_name(checks[i].loc), checks[i].what, checks[i].issued, want, source,
                           seen_value));
          end
        end
      end
    end
  endtask

  task automatic land_writes(int t);
    foreach (landings[i]) begin
      if (landings[i].at_edge == t) model_put(landings[i].loc, landings[i].value);
    end
  endtask

  task automatic run_plan();
    for (int t = 0; t < PLAN_CYCLES; t++) begin
      step_valid <= plan_valid[t];
      step.issue <= plan_issue[t];
      step.write <= plan_write[t];
      inject <= plan_inject[t];
      vpe_inject <= plan_vpe[t];
      bpe_inject <= plan_bpe[t];
      @(negedge clk_i);
      evaluate(t);
      @(posedge clk_i);
      land_writes(t);
    end
    step_valid <= 1'b0;
    step <= '0;
    inject <= 1'b0;
    if (case_errors != 0) begin
      $display("um_ctx_direct: forwarding %0d: %0d errors", cases_run, case_errors);
      cases_failed.push_back($sformatf("%0d (%s)", cases_run, case_name));
    end
  endtask

  // Fill the words and entries of both contexts
  task automatic case_fill();
    int id;
    int t;
    begin_case({$sformatf("fill words %0d and %0d and the entries of context %0d", WORD_A, WORD_A2,
                          CTX_A),
                $sformatf(", and word %0d and the entries of context %0d", WORD_B, CTX_B)});
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < 4; s++) begin
        t = FIRST + 3 * (4 * x + s);
        writer(t, x == 0 ? CTX_A : CTX_B);
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (x == 0) begin
            if (s == 0) wr_word(t, MEM_V, b, WORD_A, 1'b1, 1'b1, id, id);
            if (s == 0) wr_word(t, MEM_L, b, WORD_A, 1'b1, 1'b1, id, id);
            if (s == 1) wr_word(t, MEM_P, b, WORD_A, 1'b1, 1'b1, id, id);
            if (s == 1) wr_word(t, MEM_L, b, WORD_A2, 1'b1, 1'b1, id, id);
            if (s == 2) wr_word(t, MEM_V, b, WORD_A2, 1'b1, 1'b1, id, id);
            if (s == 3) wr_word(t, MEM_P, b, WORD_A2, 1'b1, 1'b1, id, id);
          end else begin
            if (s == 0) wr_word(t, MEM_V, b, WORD_B, 1'b1, 1'b1, id, id);
            if (s == 0) wr_word(t, MEM_L, b, WORD_B, 1'b1, 1'b1, id, id);
            if (s == 1) wr_word(t, MEM_P, b, WORD_B, 1'b1, 1'b1, id, id);
          end
        end
        for (int k = 0; k < SCALAR_BANKS; k++) wr_entry(t, LOC_SCALAR, s * SCALAR_BANKS + k, id);
        for (int k = 0; k < DIR_BANKS; k++) wr_entry(t, LOC_DIR, s * DIR_BANKS + k, id);
      end
    end
    run_plan();
  endtask

  task automatic case_fill_check();
    int t;
    begin_case("read back the filled words and entries long after their writes");
    store(FIRST, CTX_A, WORD_A);
    store(FIRST + 3, CTX_A, WORD_A2);
    store(FIRST + 6, CTX_B, WORD_B);
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < 4; s++) begin
        t = FIRST + 9 + 3 * (4 * x + s);
        reader(t, x == 0 ? CTX_A : CTX_B);
        for (int k = 0; k < SCALAR_BANKS; k++) rd_entry(t, LOC_SCALAR, s * SCALAR_BANKS + k, OLD);
        for (int k = 0; k < DIR_BANKS; k++) rd_entry(t, LOC_DIR, s * DIR_BANKS + k, OLD);
      end
    end
    run_plan();
  endtask

  // One write, one read at a distance from the writer's issue
  task automatic case_distance(int mem, int distance);
    int re_id;
    int im_id;
    int r;
    begin_case($sformatf("%s bank %0d word %0d read %0d cycles after its writer, %s", mem_name(mem),
                         BANK_A, WORD_A, distance, distance_note(distance)));
    r = FIRST + distance;
    writer(FIRST, CTX_A);
    wr_word(FIRST, mem, BANK_A, WORD_A, 1'b1, 1'b1, re_id, im_id);
    reader(r, CTX_A);
    re_id = latest(OLD, 0, re_id, FIRST, r);
    im_id = latest(OLD, 0, im_id, FIRST, r);
    rd_word(r, mem, BANK_A, WORD_A, mem == MEM_L, re_id, im_id);
    if (mem == MEM_P) rd_word(r, mem, BANK_A, WORD_A, 1'b1, re_id, im_id);
    run_plan();
  endtask

  // Write of one half only
  task automatic case_half(int mem, logic im, int distance);
    int re_id;
    int im_id;
    int r;
    begin_case($sformatf("%s bank %0d word %0d, %s half written alone, read %0d cycles after, %s",
                         mem_name(mem), BANK_A, WORD_A, half_name(im), distance,
                         distance_note(distance)));
    r = FIRST + distance;
    writer(FIRST, CTX_A);
    wr_word(FIRST, mem, BANK_A, WORD_A, !im, im, re_id, im_id);
    reader(r, CTX_A);
    re_id = latest(OLD, 0, re_id, FIRST, r);
    im_id = latest(OLD, 0, im_id, FIRST, r);
    if (distance == STEP_WB_OFFSET) begin
      rd_part(r, mem, BANK_A, WORD_A, mem == MEM_L, im, im ? im_id : re_id);
      if (mem == MEM_P) rd_part(r, mem, BANK_A, WORD_A, 1'b1, im, im ? im_id : re_id);
    end else begin
      rd_word(r, mem, BANK_A, WORD_A, mem == MEM_L, re_id, im_id);
      if (mem == MEM_P) rd_word(r, mem, BANK_A, WORD_A, 1'b1, re_id, im_id);
    end
    run_plan();
  endtask

  // Two writes of one word at consecutive edges
  function automatic string parts_name(logic re_en, logic im_en);
    if (re_en && im_en) return "whole";
    return re_en ? "real half" : "imaginary half";
  endfunction

  task automatic case_two(int mem, logic first_re, logic first_im, logic second_re,
                          logic second_im, int distance);
    int a_re;
    int a_im;
    int b_re;
    int b_im;
    int r;
    begin_case({$sformatf("%s bank %0d word %0d, %s then %s at consecutive edges",
                          mem_name(mem), BANK_A, WORD_A, parts_name(first_re, first_im),
                          parts_name(second_re, second_im)),
                $sformatf(", read %0d cycles after the first writer", distance)});
    r = FIRST + distance;
    writer(FIRST, CTX_A);
    wr_word(FIRST, mem, BANK_A, WORD_A, first_re, first_im, a_re, a_im);
    writer(FIRST + 1, CTX_A);
    wr_word(FIRST + 1, mem, BANK_A, WORD_A, second_re, second_im, b_re, b_im);
    reader(r, CTX_A);
    if (distance == STEP_WB_OFFSET + 1 && second_re != second_im) begin
      // The second write lands with the read and leaves a part alone
      rd_part(r, mem, BANK_A, WORD_A, mem == MEM_L, second_im,
              second_im ? latest(a_im, FIRST, b_im, FIRST + 1, r)
                        : latest(a_re, FIRST, b_re, FIRST + 1, r));
      if (mem == MEM_P) begin
        rd_part(r, mem, BANK_A, WORD_A, 1'b1, second_im,
                second_im ? latest(a_im, FIRST, b_im, FIRST + 1, r)
                          : latest(a_re, FIRST, b_re, FIRST + 1, r));
      end
    end else begin
      rd_word(r, mem, BANK_A, WORD_A, mem == MEM_L, latest(a_re, FIRST, b_re, FIRST + 1, r),
              latest(a_im, FIRST, b_im, FIRST + 1, r));
      if (mem == MEM_P) begin
        rd_word(r, mem, BANK_A, WORD_A, 1'b1, latest(a_re, FIRST, b_re, FIRST + 1, r),
                latest(a_im, FIRST, b_im, FIRST + 1, r));
      end
    end
    run_plan();
  endtask

  // Words beside a written one keep their values
  task automatic case_neighbours(int mem, int distance);
    int id;
    int r;
    begin_case({$sformatf("%s bank %0d word %0d written, neighbours read %0d cycles after",
                          mem_name(mem), BANK_A, WORD_A, distance),
                $sformatf(": word %0d, banks %0d and %0d, the other memories", WORD_A2,
                          BANK_A + 1, BANK_A + 8)});
    r = FIRST + distance;
    writer(FIRST, CTX_A);
    wr_word(FIRST, mem, BANK_A, WORD_A, 1'b1, 1'b1, id, id);
    reader(r, CTX_A);
    rd_word(r, mem, BANK_A, WORD_A2, mem == MEM_L, OLD, OLD);
    rd_word(r, mem, BANK_A + 1, WORD_A, mem == MEM_L, OLD, OLD);
    rd_word(r, mem, BANK_A + 8, WORD_A, mem == MEM_L, OLD, OLD);
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (m != mem) rd_word(r, m, BANK_A, WORD_A, m == MEM_L, OLD, OLD);
    end
    run_plan();
  endtask

  // Another context's words and entries keep their values
  task automatic case_other_context(int distance);
    int id;
    int r;
    begin_case({$sformatf("context %0d writes word %0d, scalar %0d and direction %0d", CTX_A,
                          WORD_A, SCALAR_A, DIR_A),
                $sformatf(", and %0d cycles after context %0d reads the same entries", distance,
                          CTX_B),
                $sformatf(" and its word %0d", WORD_B)});
    r = FIRST + distance;
    writer(FIRST, CTX_A);
    for (int m = 0; m < NUM_MEMS; m++) wr_word(FIRST, m, BANK_A, WORD_A, 1'b1, 1'b1, id, id);
    wr_entry(FIRST, LOC_SCALAR, SCALAR_A, id);
    wr_entry(FIRST, LOC_DIR, DIR_A, id);
    reader(r, CTX_B);
    for (int m = 0; m < NUM_MEMS; m++) rd_word(r, m, BANK_A, WORD_B, m == MEM_L, OLD, OLD);
    rd_entry(r, LOC_SCALAR, SCALAR_A, OLD);
    rd_entry(r, LOC_DIR, DIR_A, OLD);
    run_plan();
  endtask

  // Scalar and direction entries
  task automatic case_entry_distance(loc_kind_e kind, int entry, int distance);
    int id;
    int r;
    begin_case($sformatf("%s %0d read %0d cycles after its writer, %s", entry_name(kind), entry,
                         distance, distance_note(distance)));
    r = FIRST + distance;
    writer(FIRST, CTX_A);
    wr_entry(FIRST, kind, entry, id);
    reader(r, CTX_A);
    rd_entry(r, kind, entry, latest(OLD, 0, id, FIRST, r));
    run_plan();
  endtask

  task automatic case_entry_two(loc_kind_e kind, int entry, int distance);
    int a;
    int b;
    int r;
    begin_case($sformatf(
               "%s %0d written at consecutive edges, read %0d cycles after the first writer",
               entry_name(kind), entry, distance));
    r = FIRST + distance;
    writer(FIRST, CTX_A);
    wr_entry(FIRST, kind, entry, a);
    writer(FIRST + 1, CTX_A);
    wr_entry(FIRST + 1, kind, entry, b);
    reader(r, CTX_A);
    rd_entry(r, kind, entry, latest(a, FIRST, b, FIRST + 1, r));
    run_plan();
  endtask

  task automatic case_entry_neighbours(loc_kind_e kind, int entry, int distance);
    int id;
    int r;
    int banks;
    banks = kind == LOC_SCALAR ? SCALAR_BANKS : DIR_BANKS;
    begin_case($sformatf("%s %0d written, entries %0d (same bank) and %0d read %0d cycles after",
                         entry_name(kind), entry, entry + banks, entry + 1, distance));
    r = FIRST + distance;
    writer(FIRST, CTX_A);
    wr_entry(FIRST, kind, entry, id);
    reader(r, CTX_A);
    rd_entry(r, kind, entry + banks, OLD);
    rd_entry(r, kind, entry + 1, OLD);
    run_plan();
  endtask

  // Store steps
  task automatic case_store(int distance);
    int v_re;
    int v_im;
    int l_re;
    int l_im;
    int p_re;
    int p_im;
    int r;
    begin_case({$sformatf("store of word %0d, %0d cycles after its writer, %s", WORD_A, distance,
                          distance_note(distance)),
                $sformatf(": V bank %0d whole, L bank %0d real half, P bank %0d imaginary half",
                          BANK_A, BANK_A + 1, BANK_A + 4)});
    r = FIRST + distance;
    writer(FIRST, CTX_A);
    // A store step reads whole words, so it meets no part write that lands
    // with its read
    wr_word(FIRST, MEM_V, BANK_A, WORD_A, 1'b1, 1'b1, v_re, v_im);
    wr_word(FIRST, MEM_L, BANK_A + 1, WORD_A, 1'b1, distance == STEP_WB_OFFSET, l_re, l_im);
    wr_word(FIRST, MEM_P, BANK_A + 4, WORD_A, distance == STEP_WB_OFFSET, 1'b1, p_re, p_im);
    store(r, CTX_A, WORD_A);
    if (seen(FIRST, r)) begin
      store_expect(r, MEM_V, BANK_A, 1'b0, v_re);
      store_expect(r, MEM_V, BANK_A, 1'b1, v_im);
      store_expect(r, MEM_L, BANK_A + 1, 1'b0, l_re);
      store_expect(r, MEM_P, BANK_A + 4, 1'b1, p_im);
      if (distance == STEP_WB_OFFSET) begin
        store_expect(r, MEM_L, BANK_A + 1, 1'b1, l_im);
        store_expect(r, MEM_P, BANK_A + 4, 1'b0, p_re);
      end
    end
    run_plan();
  endtask

  task automatic case_store_two();
    int a_v_re;
    int a_v_im;
    int a_l_re;
    int a_l_im;
    int b_v_re;
    int b_v_im;
    int b_p_re;
    int b_p_im;
    int r;
    begin_case({$sformatf("store of word %0d, %0d cycles after the first of two writers",
                          WORD_A, STEP_DEP_ISSUE + 1),
                $sformatf(": V bank %0d by both, L bank %0d by the first", BANK_A, BANK_A + 1),
                $sformatf(", real half of P bank %0d by the second", BANK_A + 4)});
    r = FIRST + STEP_DEP_ISSUE + 1;
    writer(FIRST, CTX_A);
    wr_word(FIRST, MEM_V, BANK_A, WORD_A, 1'b1, 1'b1, a_v_re, a_v_im);
    wr_word(FIRST, MEM_L, BANK_A + 1, WORD_A, 1'b1, 1'b1, a_l_re, a_l_im);
    writer(FIRST + 1, CTX_A);
    wr_word(FIRST + 1, MEM_V, BANK_A, WORD_A, 1'b1, 1'b1, b_v_re, b_v_im);
    wr_word(FIRST + 1, MEM_P, BANK_A + 4, WORD_A, 1'b1, 1'b0, b_p_re, b_p_im);
    store(r, CTX_A, WORD_A);
    store_expect(r, MEM_V, BANK_A, 1'b0, b_v_re);
    store_expect(r, MEM_V, BANK_A, 1'b1, b_v_im);
    store_expect(r, MEM_L, BANK_A + 1, 1'b0, a_l_re);
    store_expect(r, MEM_L, BANK_A + 1, 1'b1, a_l_im);
    store_expect(r, MEM_P, BANK_A + 4, 1'b0, b_p_re);
    run_plan();
  endtask

  task automatic run_forwarding();
    int distances[5];
    distances = '{STEP_DEP_ISSUE - 1, STEP_DEP_ISSUE, STEP_DEP_ISSUE + 1, STEP_WB_OFFSET + 1, FAR};
    $display("um_ctx_direct: write forwarding of the last %0d edges, dependent issue %0d cycles",
             STEP_FWD_DEPTH, STEP_DEP_ISSUE);
    case_fill();
    case_fill_check();

    // Banks
    for (int m = 0; m < NUM_MEMS; m++) begin
      foreach (distances[d]) case_distance(m, distances[d]);
      for (int d = STEP_DEP_ISSUE; d <= STEP_DEP_ISSUE + 1; d++) begin
        case_half(m, 1'b0, d);
        case_half(m, 1'b1, d);
      end
      for (int d = STEP_DEP_ISSUE; d <= STEP_DEP_ISSUE + 2; d++) begin
        case_two(m, 1'b1, 1'b1, 1'b1, 1'b1, d);
      end
      case_two(m, 1'b1, 1'b1, 1'b1, 1'b0, STEP_DEP_ISSUE + 1);
      case_two(m, 1'b1, 1'b0, 1'b0, 1'b1, STEP_DEP_ISSUE + 1);
      case_two(m, 1'b1, 1'b1, 1'b0, 1'b1, STEP_DEP_ISSUE + 2);
      for (int d = STEP_DEP_ISSUE; d <= STEP_DEP_ISSUE + 1; d++) case_neighbours(m, d);
    end
    for (int d = STEP_DEP_ISSUE; d <= STEP_DEP_ISSUE + 1; d++) case_other_context(d);

    // Scalar file and direction store
    for (int k = 0; k < 2; k++) begin
      loc_kind_e kind;
      int        entry;
      kind = k == 0 ? LOC_SCALAR : LOC_DIR;
      entry = k == 0 ? SCALAR_A : DIR_A;
      foreach (distances[d]) case_entry_distance(kind, entry, distances[d]);
      for (int d = STEP_DEP_ISSUE; d <= STEP_DEP_ISSUE + 2; d++) case_entry_two(kind, entry, d);
      for (int d = STEP_DEP_ISSUE; d <= STEP_DEP_ISSUE + 1; d++) begin
        case_entry_neighbours(kind, entry, d);
      end
    end

    // Store steps
    for (int d = STEP_DEP_ISSUE - 1; d <= STEP_WB_OFFSET + 1; d++) case_store(d);
    case_store_two();

    $display("um_ctx_direct: forwarding, %0d cases, %0d with errors", cases_run,
             cases_failed.size());
    foreach (cases_failed[i]) $display("um_ctx_direct: forwarding case %s failed", cases_failed[i]);
  endtask

  initial begin
    um_step_issue_t issue;
    um_step_write_t write;
    um_flt_t        want_v [NUM_BANKS][2];
    um_flt_t        want_l [NUM_BANKS][2];
    um_flt_t        want_p [NUM_BANKS][2];
    um_dir_t        want_dir [DIR_BANKS];

    done_o = 1'b0;
    errors_o = 0;
    step_valid = 1'b0;
    step = '0;
    inject = 1'b0;
    vpe_inject = '0;
    bpe_inject = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      load_data[b].re = pattern(b, 0);
      load_data[b].im = pattern(b, 1);
    end
    wait (start_i);
    @(posedge clk_i);
    $display("um_ctx_direct: load, scalar, direction and right-basis paths");

    // Load values and identity bases
    issue = '0;
    issue.ctx = CTX_W'(CTX);
    issue.kind = STEP_LOAD;
    issue.last = 1'b1;
    write = '0;
    write.valid = 1'b1;
    write.ctx = CTX_W'(CTX);
    write.kind = STEP_LOAD;
    for (int b = 0; b < NUM_BANKS; b++) begin
      write.bank[MEM_V][b] = '{word: WORD_W'(QUARTER), re: result(WS_LOAD, 1'b0, 0),
                               im: result(WS_LOAD, 1'b0, 0)};
      for (int m = 1; m < NUM_MEMS; m++) begin
        write.bank[m][b] = '{word: WORD_W'(QUARTER),
                             re: result(identity(b) == FLT_ONE ? WS_ONE : WS_ZERO, 1'b0, 0),
                             im: result(WS_ZERO, 1'b0, 0)};
      end
      want_v[b][0] = pattern(b, 0);
      want_v[b][1] = pattern(b, 1);
      want_l[b][0] = identity(b);
      want_l[b][1] = FLT_ZERO;
      want_p[b][0] = identity(b);
      want_p[b][1] = FLT_ZERO;
    end
    run_step(issue, write);
    repeat (4) @(posedge clk_i);
    check_store("after load", want_v, want_l, want_p);

    // Write scalars, direction words, P and L from PE results
    issue = '0;
    issue.ctx = CTX_W'(CTX);
    issue.kind = STEP_COMPUTE;
    write = '0;
    write.valid = 1'b1;
    write.ctx = CTX_W'(CTX);
    write.kind = STEP_COMPUTE;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        issue.bank[m][b] = '{en: 1'b1, word: WORD_W'(QUARTER)};
        write.bank[m][b].word = WORD_W'(QUARTER);
      end
    end
    for (int p = 0; p < NUM_VPE; p++) begin
      issue.vpe[p].ctrl = '{valid: 1'b1, op: PE_COPY, dsrc: DSRC_LOCK, dir_pe: '0,
                            mirror: 1'b0, half: 1'b0};
      if (p < SCALAR_BANKS) begin
        issue.vpe[p].x = '{kind: SRC_V, bank: BANK_W'(p), im: 1'b0};
        issue.vpe[p].y = '{kind: SRC_V, bank: BANK_W'(p), im: 1'b1};
        issue.vpe[p].z = '{kind: SRC_ZERO, bank: '0, im: 1'b0};
        write.scalar[p] = '{hi: SCALAR_HI_W'(1), sel: result(WS_Y, 1'b0, p), tag: GMD_SRC_NONE};
        if (p < DIR_BANKS) begin
          write.dir[p] = '{en: 1'b1, hi: DIR_HI_W'(2), pe: PE_IDX_W'(p)};
          want_dir[p] = direction_of(pattern(p, 0));
        end
      end else begin
        issue.vpe[p].x = '{kind: SRC_V, bank: BANK_W'(p), im: 1'b1};
        issue.vpe[p].y = '{kind: SRC_V, bank: BANK_W'(p), im: 1'b0};
        issue.vpe[p].z = '{kind: SRC_ZERO, bank: '0, im: 1'b0};
        write.bank[MEM_P][p].re = result(WS_X, 1'b0, p);
        write.bank[MEM_P][p].im = result(WS_Y, 1'b0, p);
        want_p[p][0] = pattern(p, 1);
        want_p[p][1] = pattern(p, 0);
      end
    end
    for (int q = 0; q < NUM_BPE; q++) begin
      issue.bpe[q].ctrl = '{valid: 1'b1, dsrc: DSRC_LOCK, dir_pe: '0, mirror: 1'b0, zpass: 1'b0};
      issue.bpe[q].x = '{kind: SRC_P, bank: BANK_W'(q), im: 1'b0};
      issue.bpe[q].y = '{kind: SRC_L, bank: BANK_W'(q), im: 1'b0};
      write.bank[MEM_L][q].im = result(WS_X, 1'b1, q);
      write.bank[MEM_L][q].re = result(WS_Y, 1'b1, q);
      want_l[q][1] = identity(q);
      want_l[q][0] = identity(q);
    end
    run_step(issue, write);
    repeat (4) @(posedge clk_i);
    check_store("after results", want_v, want_l, want_p);

    // Read scalars and stored directions back into the PEs
    issue = '0;
    issue.ctx = CTX_W'(CTX);
    issue.kind = STEP_COMPUTE;
    for (int k = 0; k < SCALAR_BANKS; k++) begin
      issue.scalar[k] = '{en: 1'b1, hi: SCALAR_HI_W'(1)};
    end
    for (int k = 0; k < DIR_BANKS; k++) begin
      issue.dir[k] = '{en: 1'b1, hi: DIR_HI_W'(2)};
    end
    for (int p = 0; p < SCALAR_BANKS; p++) begin
      issue.vpe[p].ctrl = '{valid: 1'b1, op: PE_CROT, dsrc: DSRC_STORE, dir_pe: '0,
                            mirror: 1'b0, half: 1'b0};
      issue.vpe[p].x = '{kind: SRC_SCALAR, bank: BANK_W'(p), im: 1'b0};
      issue.vpe[p].y = '{kind: SRC_ZERO, bank: '0, im: 1'b0};
      issue.vpe[p].z = '{kind: SRC_SCALAR, bank: BANK_W'((p + 1) % SCALAR_BANKS), im: 1'b0};
      issue.vpe[p].dir_bank = DIR_BANK_W'(p % DIR_BANKS);
    end
    step_valid <= 1'b1;
    step.issue <= issue;
    @(posedge clk_i);
    step_valid <= 1'b0;
    step.issue <= '0;
    repeat (STEP_PE_START - 1) @(posedge clk_i);
    @(negedge clk_i);
    vpe_seen = vpe_in;
    for (int p = 0; p < SCALAR_BANKS; p++) begin
      check(vpe_seen[p].ctrl.valid && vpe_seen[p].ctrl.dsrc == DSRC_STORE,
            $sformatf("replay controls of PE %0d", p));
      check(vpe_seen[p].x == pattern(p, 1), $sformatf("scalar %0d read back", p));
      check(vpe_seen[p].y == FLT_ZERO, $sformatf("zero at PE %0d", p));
      check(vpe_seen[p].z == pattern((p + 1) % SCALAR_BANKS, 1),
            $sformatf("scalar %0d read back at z", (p + 1) % SCALAR_BANKS));
      check(vpe_seen[p].dir == want_dir[p % DIR_BANKS], $sformatf("direction word at PE %0d", p));
    end
    for (int p = SCALAR_BANKS; p < NUM_VPE; p++) begin
      check(!vpe_seen[p].ctrl.valid, $sformatf("idle PE %0d", p));
    end
    repeat (STEP_GAP) @(posedge clk_i);
    $display("um_ctx_direct: paths done, %0d errors", errors_o);

    // Write forwarding
    run_forwarding();

    $display("um_ctx_direct: done, %0d errors", errors_o);
    done_o = 1'b1;
  end

endmodule
