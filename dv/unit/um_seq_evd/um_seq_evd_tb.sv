// EVD sequence testbench

module um_seq_evd_tb;

  import um_pkg::*;
  import um_step_pkg::*;
  import um_step_desc_pkg::*;
  import um_seq_tb_pkg::*;
  import um_seq_evd_pkg::*;
  import um_seq_gen_pkg::*;

  localparam string TB_NAME = "um_seq_evd_tb";
  localparam int ERROR_LIMIT = 30;
  localparam int CASE_WORDS = 131072;
  localparam int MAX_JOBS = 64;
  localparam int SCHEDULE = 64;
  localparam longint WATCHDOG = 3000000;
  localparam int PASSES = 2;
  localparam int ANSWER_DELAY = 4;

  // Case items
  localparam int ITEM_GROUP = 1;
  localparam int ITEM_WRITE = 2;
  localparam int ITEM_DECISION = 3;
  localparam int ITEM_SNAPSHOT = 4;
  localparam int ITEM_END = 5;
  localparam int GROUP_WORDS = 5;

  // Expected writes by key: V parts, L parts, scalar entries
  localparam int KEY_L = 128;
  localparam int KEY_S = 256;
  localparam int KEYS = 288;

  `include "um_seq_dut.svh"

  logic        unit_rsp_valid;
  um_dec_rsp_t unit_rsp;
  logic        model_rsp_valid = 1'b0;
  um_dec_rsp_t model_rsp = '0;
  bit          model_answers = 1'b0;

  // Decisions of the modes under test
  assign dec_rsp_valid = 1'b0;
  assign dec_rsp = '0;
  assign gmd_rsp_valid = 1'b0;
  assign gmd_rsp = '0;

  um_evd u_evd (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .glob_cfg_i    (glob_cfg),
    .start_valid_i (start_valid),
    .start_ready_i (start_ready),
    .start_i       (start),
    .wb_data_i     (wb_data),
    .req_valid_i   (dec_req_valid),
    .req_i         (dec_req),
    .rsp_valid_o   (unit_rsp_valid),
    .rsp_o         (unit_rsp)
  );

  // Answers from um_evd, or from the model with +model_answers
  assign evd_rsp_valid = model_answers ? model_rsp_valid : unit_rsp_valid;
  assign evd_rsp = model_answers ? model_rsp : unit_rsp;

  // Cases from the reference model
  logic [63:0] cases [CASE_WORDS];
  int          jobs;
  int          job_order [MAX_JOBS];
  int          job_shift [MAX_JOBS];
  int          job_cap [MAX_JOBS];
  int          job_label [MAX_JOBS];
  int          job_first [MAX_JOBS];
  int          job_end [MAX_JOBS];
  int          job_result [MAX_JOBS];
  int          job_reduced [MAX_JOBS];
  logic [53:0] job_in [MAX_JOBS][64];
  int          decision_pos [MAX_JOBS][$];
  int          decision_writes [MAX_JOBS][$];
  int          job_writes [MAX_JOBS];

  // Contexts
  typedef struct {
    int          job;
    int          order;
    int          quarter;
    bit          resv_done;
    bit          stored;
    bit          free_seen;
    int          next_store;
    int          consumed;
    int          written;
    int          requested;
    int          answered;
    int          answer_wait;
    int          steps;
    int          reduction_steps;
    longint      started;
    longint      reduced_at;
    logic [53:0] value [64];
    logic [53:0] left [64];
    logic [53:0] v_seen [64];
    logic [53:0] l_seen [64];
  } context_t;

  context_t ctx_table [NUM_CTX];
  int       expect_pos [NUM_CTX][KEYS][$];
  int       stream [$];

  // Results
  int     walked_groups = 0;
  int     walked_jobs = 0;
  int     writes_checked = 0;
  int     decisions_checked = 0;
  int     reductions_checked = 0;
  bit     alone = 1'b0;
  int     alone_jobs = 0;

  function automatic int item_kind(int pos);
    return int'(cases[pos][63:60]);
  endfunction

  function automatic int write_key(logic [63:0] item);
    int memory;
    int element;
    memory = int'(item[59:58]);
    element = 8 * int'(item[56:54]) + int'(item[53:49]);
    if (memory == 2) return KEY_S + int'(item[53:49]);
    return ((memory == 1) ? KEY_L : 0) + 2 * element + int'(item[57]);
  endfunction

  // Read the cases
  task automatic read_cases(string path);
    int pos;
    $readmemh(path, cases);
    jobs = int'(cases[0]);
    pos = 1;
    for (int j = 0; j < jobs; j++) begin
      int n;
      int items;
      int writes;
      n = int'(cases[pos][3:0]);
      job_order[j] = n;
      job_shift[j] = int'(cases[pos][4]);
      job_cap[j] = int'(cases[pos][22:16]);
      job_label[j] = int'(cases[pos][31:24]);
      items = int'(cases[pos][63:32]);
      pos++;
      for (int e = 0; e < n * n; e++) job_in[j][e] = cases[pos + e][53:0];
      pos += n * n;
      job_first[j] = pos;
      job_end[j] = pos + items;
      writes = 0;
      decision_pos[j].delete();
      decision_writes[j].delete();
      while (pos < job_end[j]) begin
        case (item_kind(pos))
          ITEM_GROUP: pos += GROUP_WORDS;
          ITEM_WRITE: begin
            writes++;
            pos++;
          end
          ITEM_DECISION: begin
            decision_pos[j].push_back(pos);
            decision_writes[j].push_back(writes);
            pos++;
          end
          ITEM_SNAPSHOT: begin
            if (cases[pos][1:0] == 2'd1) job_reduced[j] = pos;
            else job_result[j] = pos;
            pos += 1 + 2 * n * n;
          end
          ITEM_END: pos++;
          default: begin
            fail($sformatf("case %0d: unknown item %h at %0d", j, cases[pos], pos));
            pos = job_end[j];
          end
        endcase
      end
      job_writes[j] = writes;
    end
    $display("um_seq_evd_tb: read %0d EVD jobs from %s", jobs, path);
  endtask

  function automatic string group_name(logic [63:0] item);
    string name;
    case (int'(item[5:0]))
      26: name = "TC2R";
      27: name = "TR2Z";
      28: name = "SHIFT";
      29: name = "CHAIN";
      30: name = "REPLAY";
      31: name = "UNSHIFT";
      32: name = "CC2R";
      33: name = "CR2Z";
      34: name = "MU";
      35: name = "WMID";
      36: name = "WRAD";
      37: name = "WPICK";
      38: name = "DEFL";
      default: name = $sformatf("kind %0d", item[5:0]);
    endcase
    return $sformatf("%s k=%0d s=%0d t=%0d", name, item[8:6], item[11:9], item[14:12]);
  endfunction

  // Group of the case that writes an item
  function automatic string group_at(int j, int pos);
    int last;
    last = -1;
    for (int p = job_first[j]; p < pos;) begin
      case (item_kind(p))
        ITEM_GROUP: begin
          last = p;
          p += GROUP_WORDS;
        end
        ITEM_SNAPSHOT: p += 1 + 2 * job_order[j] * job_order[j];
        default: p++;
      endcase
    end
    return (last < 0) ? "no group" : group_name(cases[last]);
  endfunction

  // Sequence walk
  // The generator and the group descriptions run on their own, with the
  // model's answers, and every group is compared with the model's.

  // Operand or destination of a description in the value memory
  function automatic int v_element(um_opd_t opd);
    if (opd.kind != OPD_V) return -1;
    return 8 * int'(opd.row) + int'(opd.col);
  endfunction

  function automatic void claim_bank(ref int table_bank[16], input int bank, input int element,
                                     ref int errors_seen);
    if (table_bank[bank] >= 0 && table_bank[bank] != element) errors_seen++;
    table_bank[bank] = element;
  endfunction

  // Mark an operand of V or S and claim its bank, and tell whether its memory is V, S or zero
  function automatic bit claim_opd(um_opd_t opd, bit wide, ref logic [63:0] v_mark,
                                   ref logic [31:0] s_mark, ref int v_bank[16],
                                   ref int s_bank[16], ref int bank_errors);
    case (opd.kind)
      OPD_V: begin
        v_mark[v_element(opd)] = 1'b1;
        claim_bank(v_bank, int'(elem_bank(opd.row, opd.col, wide)), v_element(opd), bank_errors);
      end
      OPD_S: begin
        s_mark[opd.entry] = 1'b1;
        claim_bank(s_bank, int'(opd.entry[2:0]), int'(opd.entry), bank_errors);
      end
      OPD_ZERO: ;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic check_desc(int j, int pos, um_group_t group);
    um_group_desc_t desc;
    logic [63:0]    item;
    logic [63:0]    v_read;
    logic [63:0]    v_write;
    logic [127:0]   v_parts;
    logic [127:0]   l_parts;
    logic [127:0]   want_v_parts;
    logic [127:0]   want_l_parts;
    logic [31:0]    s_read;
    logic [31:0]    s_write;
    logic [15:0]    d_read;
    logic [15:0]    d_write;
    logic [7:0]     l_cols;
    int             v_bank [16];
    int             l_bank [16];
    int             s_bank [16];
    int             d_bank [16];
    int             bank_errors;
    int             part_errors;
    int             vpes;
    int             bpes;
    int             want_vpes;
    int             n;
    bit             wide;
    um_opd_t        dests [4];
    um_opd_t        operands [3];
    string          label;
    n = job_order[j];
    wide = n > 4;
    item = cases[pos];
    label = $sformatf("case %0d N=%0d %s", j, n, group_name(item));
    desc = group_desc(group, 4'(n));
    v_read = '0;
    v_write = '0;
    v_parts = '0;
    l_parts = '0;
    s_read = '0;
    s_write = '0;
    d_read = '0;
    d_write = '0;
    l_cols = '0;
    bank_errors = 0;
    part_errors = 0;
    vpes = 0;
    bpes = 0;
    for (int b = 0; b < 16; b++) begin
      v_bank[b] = -1;
      l_bank[b] = -1;
      s_bank[b] = -1;
      d_bank[b] = -1;
    end

    // Value lanes, one after another from lane 0
    for (int p = 0; p < NUM_VPE; p++) begin
      if (!desc.v[p].valid) continue;
      vpes++;
      if (p > 0 && !desc.v[p - 1].valid) fail($sformatf("%s: lane %0d follows a gap", label, p));
      operands = '{desc.v[p].x, desc.v[p].y, desc.v[p].z};
      dests = '{desc.v[p].xd, desc.v[p].xs, desc.v[p].yd, desc.v[p].zd};
      foreach (operands[o]) begin
        if (!claim_opd(operands[o], wide, v_read, s_read, v_bank, s_bank, bank_errors)) begin
          fail($sformatf("%s: lane %0d reads memory %0d", label, p, operands[o].kind));
        end
      end
      foreach (dests[o]) begin
        if (dests[o].kind == OPD_V) begin
          int part;
          part = 2 * v_element(dests[o]) + int'(dests[o].im);
          if (v_parts[part]) part_errors++;
          v_parts[part] = 1'b1;
        end
        if (!claim_opd(dests[o], wide, v_write, s_write, v_bank, s_bank, bank_errors)) begin
          fail($sformatf("%s: lane %0d writes memory %0d", label, p, dests[o].kind));
        end
      end
      if (desc.v[p].dsrc == DSRC_STORE) begin
        d_read[desc.v[p].dir_entry] = 1'b1;
        claim_bank(d_bank, int'(desc.v[p].dir_entry[1:0]), int'(desc.v[p].dir_entry),
                   bank_errors);
      end
    end

    // Basis lanes rotate L in place
    for (int p = 0; p < NUM_BPE; p++) begin
      if (!desc.b[p].valid) continue;
      bpes++;
      if (desc.b[p].x.kind != OPD_L || desc.b[p].y.kind != OPD_L
          || desc.b[p].x.row != desc.b[p].y.row) begin
        fail($sformatf("%s: basis lane %0d operands", label, p));
        continue;
      end
      operands = '{desc.b[p].x, desc.b[p].y, '0};
      for (int o = 0; o < 2; o++) begin
        int element;
        element = 8 * int'(operands[o].row) + int'(operands[o].col);
        if (l_parts[2 * element + int'(operands[o].im)]) part_errors++;
        l_parts[2 * element + int'(operands[o].im)] = 1'b1;
        l_cols[operands[o].col] = 1'b1;
        claim_bank(l_bank, int'(elem_bank(operands[o].row, operands[o].col, wide)), element,
                   bank_errors);
      end
    end

    // Cleared element and direction write
    if (desc.clear_re || desc.clear_im) begin
      if (desc.clear.kind != OPD_V) begin
        fail($sformatf("%s: clear outside V", label));
      end else begin
        if (desc.clear_re) begin
          if (v_parts[2 * v_element(desc.clear)]) part_errors++;
          v_parts[2 * v_element(desc.clear)] = 1'b1;
        end
        if (desc.clear_im) begin
          if (v_parts[2 * v_element(desc.clear) + 1]) part_errors++;
          v_parts[2 * v_element(desc.clear) + 1] = 1'b1;
        end
        v_write[v_element(desc.clear)] = 1'b1;
        claim_bank(v_bank, int'(elem_bank(desc.clear.row, desc.clear.col, wide)),
                   v_element(desc.clear), bank_errors);
      end
    end
    if (desc.dir_wr) begin
      d_write[desc.dir_wr_entry] = 1'b1;
      claim_bank(d_bank, int'(desc.dir_wr_entry[1:0]), int'(desc.dir_wr_entry),
                 bank_errors);
    end

    // Written parts of the model
    want_v_parts = '0;
    want_l_parts = '0;
    for (int p = pos + GROUP_WORDS; p < job_end[j] && item_kind(p) == ITEM_WRITE; p++) begin
      int key;
      key = write_key(cases[p]);
      if (key < KEY_L) want_v_parts[key] = 1'b1;
      else if (key < KEY_S) want_l_parts[key - KEY_L] = 1'b1;
    end

    // Compare with the model's group
    if (bank_errors != 0) fail($sformatf("%s: %0d bank conflicts", label, bank_errors));
    if (part_errors != 0) fail($sformatf("%s: %0d parts written twice", label, part_errors));
    if (v_read != cases[pos + 1]) begin
      fail($sformatf("%s: V reads %h, the model %h", label, v_read, cases[pos + 1]));
    end
    if (v_write != cases[pos + 2]) begin
      fail($sformatf("%s: V writes %h, the model %h", label, v_write, cases[pos + 2]));
    end
    if (v_parts != want_v_parts) begin
      fail($sformatf("%s: V parts written %h, the model %h", label, v_parts, want_v_parts));
    end
    if (l_parts != want_l_parts) begin
      fail($sformatf("%s: L parts written %h, the model %h", label, l_parts, want_l_parts));
    end
    if (s_write != cases[pos + 3][31:0] || d_read != cases[pos + 3][47:32]
        || d_write != cases[pos + 3][63:48]) begin
      fail($sformatf("%s: scalar writes %h, direction reads %h and writes %h, the model %h",
                     label, s_write, d_read, d_write, cases[pos + 3]));
    end
    if (s_read != cases[pos + 4][31:0] || l_cols != cases[pos + 4][39:32]) begin
      fail($sformatf("%s: scalar reads %h, L columns %h, the model %h", label, s_read, l_cols,
                     cases[pos + 4]));
    end

    // PEs by the group tables
    // DEFL and the last CR2Z of a reduction step write a zero by a copy,
    // because a group has one cleared element.
    want_vpes = int'(item[19:15]);
    if (group.kind == GROUP_DEFL) want_vpes++;
    if (group.kind == GROUP_CR2Z && group.s == group.k + 3'd1) begin
      int next;
      next = pos + GROUP_WORDS;
      while (next < job_end[j] && item_kind(next) == ITEM_WRITE) next++;
      if (next >= job_end[j] || int'(cases[next][5:0]) != int'(GROUP_CR2Z)
          || cases[next][8:6] != item[8:6]) begin
        want_vpes++;
      end
    end
    if (vpes != want_vpes || bpes != int'(item[24:20])) begin
      fail($sformatf("%s: %0d value and %0d basis PEs, expected %0d and %0d", label, vpes, bpes,
                     want_vpes, item[24:20]));
    end
  endtask

  task automatic walk_job(int j);
    um_gen_t      state;
    um_gen_step_t result;
    int           pos;
    int           n;
    int           decisions;
    n = job_order[j];
    state = gen_start(MODE_EVD, 1'b0, job_shift[j] == 1);
    pos = job_first[j];
    decisions = 0;
    while (pos < job_end[j]) begin
      logic [63:0] item;
      item = cases[pos];
      case (item_kind(pos))
        ITEM_GROUP: begin
          result = gen_step(state, 4'(n));
          if (!result.valid) begin
            fail($sformatf("case %0d N=%0d: no group in segment %s, the model runs %s", j, n,
                           state.seg.name(), group_name(item)));
            return;
          end
          if (result.group.kind != um_group_kind_e'(item[5:0]) || result.group.k != item[8:6]
              || result.group.s != item[11:9] || result.group.t != item[14:12]) begin
            fail($sformatf("case %0d N=%0d: group %s k=%0d s=%0d t=%0d, the model runs %s", j, n,
                           result.group.kind.name(), result.group.k, result.group.s,
                           result.group.t, group_name(item)));
            return;
          end
          check_desc(j, pos, result.group);
          state = result.next;
          walked_groups++;
          pos += GROUP_WORDS;
        end
        ITEM_DECISION: begin
          if (state.seg != SEG_WINDOW || !seg_decides(state.seg)) begin
            fail($sformatf("case %0d N=%0d: decision %0d in segment %s", j, n, decisions,
                           state.seg.name()));
            return;
          end
          if (state.round != 6'(item[39:32])) begin
            fail($sformatf("case %0d N=%0d: decision %0d at round %0d, the model counts %0d", j,
                           n, decisions, state.round, item[39:32]));
          end
          state = evd_gen_answer(state, item[15:0], 4'(n));
          decisions++;
          pos++;
        end
        ITEM_SNAPSHOT: pos += 1 + 2 * n * n;
        default: pos++;
      endcase
    end
    result = gen_step(state, 4'(n));
    if (result.valid || state.seg != SEG_DONE) begin
      fail($sformatf("case %0d N=%0d: segment %s after the last group", j, n, state.seg.name()));
    end
    walked_jobs++;
  endtask

  // Jobs through the sequencer

  // Expected writes of a job, by key in sequence order
  task automatic expect_job(int x, int j);
    int n;
    n = job_order[j];
    for (int key = 0; key < KEYS; key++) expect_pos[x][key].delete();
    for (int pos = job_first[j]; pos < job_end[j];) begin
      case (item_kind(pos))
        ITEM_GROUP: pos += GROUP_WORDS;
        ITEM_WRITE: begin
          expect_pos[x][write_key(cases[pos])].push_back(pos);
          pos++;
        end
        ITEM_SNAPSHOT: pos += 1 + 2 * n * n;
        default: pos++;
      endcase
    end
    for (int e = 0; e < 64; e++) begin
      ctx_table[x].value[e] = (e / 8 < n && e % 8 < n) ? job_in[j][(e / 8) * n + e % 8] : '0;
      ctx_table[x].left[e] = (e / 8 == e % 8 && e / 8 < n) ? 54'(FLT_ONE) : '0;
    end
  endtask

  // One written part against the next expected write of its key
  task automatic check_write(int x, int key, logic [26:0] data);
    int          pos;
    logic [26:0] want;
    int          element;
    if (expect_pos[x][key].size() == 0) begin
      fail($sformatf("ctx %0d case %0d: unexpected write of key %0d (%h)", x, ctx_table[x].job,
                     key, data));
      return;
    end
    pos = expect_pos[x][key].pop_front();
    want = cases[pos][26:0];
    ctx_table[x].consumed++;
    writes_checked++;
    if (data !== want) begin
      fail($sformatf("ctx %0d case %0d N=%0d: %s writes %s (%0d, %0d) part %0d as %h, the model %h",
                     x, ctx_table[x].job, ctx_table[x].order, group_at(ctx_table[x].job, pos),
                     (key >= KEY_S) ? "scalar" : (key >= KEY_L) ? "L" : "V",
                     cases[pos][56:54], cases[pos][53:49], cases[pos][57], data, want));
    end
    element = (key % KEY_L) / 2;
    if (key < KEY_L) begin
      if (key % 2) ctx_table[x].value[element][53:27] = data;
      else ctx_table[x].value[element][26:0] = data;
    end else if (key < KEY_S) begin
      if (key % 2) ctx_table[x].left[element][53:27] = data;
      else ctx_table[x].left[element][26:0] = data;
    end
  endtask

  // Compare V and L with a snapshot of the model
  function automatic int snapshot_errors(int x, int pos, bit stored, bit show);
    int n;
    int mismatches;
    n = ctx_table[x].order;
    mismatches = 0;
    for (int e = 0; e < n * n; e++) begin
      logic [53:0] v_have;
      logic [53:0] l_have;
      logic [53:0] v_want;
      logic [53:0] l_want;
      v_want = cases[pos + 1 + e][53:0];
      l_want = cases[pos + 1 + n * n + e][53:0];
      v_have = stored ? ctx_table[x].v_seen[e] : ctx_table[x].value[(e / n) * 8 + e % n];
      l_have = stored ? ctx_table[x].l_seen[e] : ctx_table[x].left[(e / n) * 8 + e % n];
      if (v_have !== v_want || l_have !== l_want) begin
        if (show && mismatches < 4) begin
          $display("um_seq_evd_tb: case %0d N=%0d element (%0d, %0d): V %h expected %h, L %h expected %h",
                   ctx_table[x].job, n, e / n, e % n, v_have, v_want, l_have, l_want);
        end
        mismatches++;
      end
    end
    return mismatches;
  endfunction

  // Written steps
  // L writes are taken from the write ports of the context memory, in the
  // same cycle as the value writes on the writeback data bus.
  always @(posedge clk) begin
    if (rst_n && wb_data.valid && wb_data.kind == STEP_COMPUTE) begin
      int x;
      x = int'(wb_data.ctx);
      if (!space.busy[x]) begin
        fail($sformatf("compute write for idle context %0d", x));
      end else begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          int element;
          if (wb_data.value[b].re || wb_data.value[b].im) begin
            element = space.element_of(x, b, int'(wb_data.value[b].word));
            if (element < 0) begin
              fail($sformatf("ctx %0d: V write outside the matrix, bank %0d word %0d", x, b,
                             wb_data.value[b].word));
            end else begin
              if (wb_data.value[b].re) check_write(x, 2 * element, wb_data.value[b].data.re);
              if (wb_data.value[b].im) check_write(x, 2 * element + 1, wb_data.value[b].data.im);
            end
          end
          if (u_bench.u_ctx.wr_re_q[MEM_L][b] || u_bench.u_ctx.wr_im_q[MEM_L][b]) begin
            element = space.element_of(x, b, int'(u_bench.u_ctx.wr_word_q[MEM_L][b]));
            if (element < 0) begin
              fail($sformatf("ctx %0d: L write outside the matrix, bank %0d", x, b));
            end else begin
              if (u_bench.u_ctx.wr_re_q[MEM_L][b]) begin
                check_write(x, KEY_L + 2 * element, u_bench.u_ctx.wr_data_q[MEM_L][b].re);
              end
              if (u_bench.u_ctx.wr_im_q[MEM_L][b]) begin
                check_write(x, KEY_L + 2 * element + 1, u_bench.u_ctx.wr_data_q[MEM_L][b].im);
              end
            end
          end
          if (u_bench.u_ctx.wr_re_q[MEM_P][b] || u_bench.u_ctx.wr_im_q[MEM_P][b]) begin
            fail($sformatf("ctx %0d: EVD step writes P", x));
          end
        end
        for (int k = 0; k < SCALAR_BANKS; k++) begin
          if (wb_data.scalar[k].en) begin
            check_write(x, KEY_S + 8 * int'(wb_data.scalar[k].hi) + k, wb_data.scalar[k].data);
          end
        end

        // Everything before a decision has landed with its marked step
        if (wb_data.decide) begin
          int j;
          int d;
          j = ctx_table[x].job;
          d = ctx_table[x].written;
          if (d >= decision_pos[j].size()) begin
            fail($sformatf("ctx %0d case %0d: marked step %0d beyond the model's decisions", x, j,
                           d));
          end else if (ctx_table[x].consumed != decision_writes[j][d]) begin
            fail($sformatf("ctx %0d case %0d: %0d writes before decision %0d, the model makes %0d",
                           x, j, ctx_table[x].consumed, d, decision_writes[j][d]));
          end
          if (d == 0) begin
            int mismatches;
            ctx_table[x].reduced_at = cycle;
            mismatches = snapshot_errors(x, job_reduced[j], 1'b0, 1'b1);
            reductions_checked++;
            if (mismatches != 0) begin
              fail($sformatf("case %0d N=%0d: %0d elements of V and L differ from the model after the reduction",
                             j, ctx_table[x].order, mismatches));
            end
          end
          ctx_table[x].written++;
          ctx_table[x].answer_wait = ANSWER_DELAY;
        end
      end
    end
  end

  // Compute steps of each job, and those of its reduction
  always @(posedge clk) begin
    if (rst_n && step_valid && step.issue.kind == STEP_COMPUTE) begin
      int x;
      x = int'(step.issue.ctx);
      ctx_table[x].steps++;
      if (ctx_table[x].requested == 0) ctx_table[x].reduction_steps++;
    end
  end

  // Requests and answers
  always @(posedge clk) begin
    bit sent;
    if (!rst_n) begin
      model_rsp_valid <= 1'b0;
    end else begin
      model_rsp_valid <= 1'b0;
      if (dec_req_valid) begin
        int x;
        int j;
        int d;
        x = int'(dec_req.ctx);
        j = ctx_table[x].job;
        d = ctx_table[x].requested;
        if (!space.busy[x] || dec_req.mode != MODE_EVD || dec_req.point != DEC_WINDOW
            || int'(dec_req.order) != ctx_table[x].order) begin
          fail($sformatf("request of context %0d: mode %0d point %0d order %0d", x, dec_req.mode,
                         dec_req.point, dec_req.order));
        end else if (d >= decision_pos[j].size()) begin
          fail($sformatf("ctx %0d case %0d: request %0d beyond the model's decisions", x, j, d));
        end else if (dec_req.round != 6'(cases[decision_pos[j][d]][39:32])) begin
          fail($sformatf("ctx %0d case %0d: request %0d at round %0d, the model counts %0d", x,
                         j, d, dec_req.round, cases[decision_pos[j][d]][39:32]));
        end
        ctx_table[x].requested++;
      end

      // Answer from the model once the marked step has written back
      sent = 1'b0;
      for (int x = 0; x < NUM_CTX; x++) begin
        if (space.busy[x] && ctx_table[x].answer_wait > 0) begin
          ctx_table[x].answer_wait--;
          if (ctx_table[x].answer_wait == 0 && model_answers) begin
            logic [63:0] item;
            int          d;
            d = ctx_table[x].answered;
            item = cases[decision_pos[ctx_table[x].job][d]];
            if (ctx_table[x].requested <= d) begin
              ctx_table[x].answer_wait = 1;
            end else if (!sent) begin
              sent = 1'b1;
              model_rsp_valid <= 1'b1;
              model_rsp <= '0;
              model_rsp.ctx <= CTX_W'(x);
              model_rsp.payload <= item[15:0];
              model_rsp.done <= item[16];
              model_rsp.flags <= item[31:24];
              model_rsp.iterations <= item[39:32];
            end else begin
              ctx_table[x].answer_wait = 1;
            end
          end
        end
      end

      // Every answer against the model's decision
      if (evd_rsp_valid) begin
        int          x;
        int          j;
        int          d;
        logic [63:0] item;
        x = int'(evd_rsp.ctx);
        j = ctx_table[x].job;
        d = ctx_table[x].answered;
        if (!space.busy[x] || d >= decision_pos[j].size()) begin
          fail($sformatf("answer for context %0d without a decision", x));
        end else begin
          item = cases[decision_pos[j][d]];
          decisions_checked++;
          if (evd_rsp.payload !== item[15:0] || evd_rsp.done !== item[16]
              || evd_rsp.flags !== item[31:24] || evd_rsp.iterations !== item[39:32]) begin
            fail($sformatf("ctx %0d case %0d N=%0d: answer %0d payload %h done %0d flags %h iterations %0d, the model %h %0d %h %0d",
                           x, j, ctx_table[x].order, d, evd_rsp.payload, evd_rsp.done,
                           evd_rsp.flags, evd_rsp.iterations, item[15:0], item[16], item[31:24],
                           item[39:32]));
          end
          ctx_table[x].answered++;
        end
      end
    end
  end

  task automatic release_context(int x);
    space.release_ctx(x);
    busy_now--;
  endtask

  function automatic um_seq_tb_matrix_t input_matrix(int x);
    return job_in[ctx_table[x].job];
  endfunction

  // Load unit: starts, load data and releases
  task automatic load_unit();
    serve_load();

    if (ctx_free_valid) begin
      int x;
      x = int'(ctx_free);
      if (!space.busy[x] || ctx_table[x].free_seen) fail($sformatf("free of idle context %0d", x));
      ctx_table[x].free_seen = 1'b1;
      if (ctx_table[x].stored) release_context(x);
    end

    if (start_valid && start_ready) begin
      int x;
      x = int'(start.ctx);
      space.start(x, ctx_table[x].order, ctx_table[x].quarter, int'(start.slot));
      jobs_started++;
      busy_now++;
      if (busy_now > busy_peak) busy_peak = busy_now;
      start_valid <= 1'b0;
    end else if (!start_valid && stream.size() > 0) begin
      int j;
      int x;
      int quarter;
      int slot;
      um_ctx_start_t job_start;
      j = stream[0];
      x = space.find_ctx();
      quarter = space.find_quarter(job_order[j]);
      slot = space.find_slot();
      if (x >= 0 && quarter >= 0 && slot >= 0 && $urandom_range(99) < 80) begin
        void'(stream.pop_front());
        ctx_table[x].job = j;
        ctx_table[x].order = job_order[j];
        ctx_table[x].quarter = quarter;
        ctx_table[x].resv_done = 1'b0;
        ctx_table[x].stored = 1'b0;
        ctx_table[x].free_seen = 1'b0;
        ctx_table[x].next_store = 0;
        ctx_table[x].consumed = 0;
        ctx_table[x].written = 0;
        ctx_table[x].requested = 0;
        ctx_table[x].answered = 0;
        ctx_table[x].answer_wait = 0;
        ctx_table[x].steps = 0;
        ctx_table[x].reduction_steps = 0;
        ctx_table[x].started = cycle;
        expect_job(x, j);
        job_start = bench_start(x, quarter, slot, job_counter, job_order[j]);
        job_start.ring = RING_W'(job_counter % 4);
        job_start.mode = MODE_EVD;
        job_start.shift_sel = um_shift_e'(job_shift[j]);
        job_start.iter_cap = 7'(job_cap[j]);
        job_start.flags = cases[job_end[j] - 1][23:16];
        start_valid <= 1'b1;
        start <= job_start;
        job_counter++;
      end
    end
  endtask

  function automatic int last_iterations(int j);
    return int'(cases[job_end[j] - 1][7:0]);
  endfunction

  // Store unit: reservation and store steps
  task automatic store_unit();
    if (resv_valid && resv_ready) begin
      int x;
      int j;
      logic [63:0] last_item;
      x = int'(resv.ctx);
      j = ctx_table[x].job;
      last_item = cases[job_end[j] - 1];
      if (!space.busy[x] || ctx_table[x].resv_done) fail($sformatf("bad reservation for %0d", x));
      if (resv.mode != MODE_EVD || int'(resv.order) != ctx_table[x].order || resv.perm !== '0
          || resv.flags !== (last_item[15:8] | last_item[23:16])
          || int'(resv.iterations) != int'(last_item[7:0])) begin
        fail($sformatf("ctx %0d case %0d: reservation mode %0d flags %h iterations %0d perm %h, the model gives flags %h iterations %0d",
                       x, j, resv.mode, resv.flags, resv.iterations, resv.perm,
                       last_item[15:8] | last_item[23:16], last_item[7:0]));
      end
      if (ctx_table[x].answered != decision_pos[j].size()) begin
        fail($sformatf("ctx %0d case %0d: stored after %0d of %0d decisions", x, j,
                       ctx_table[x].answered, decision_pos[j].size()));
      end
      ctx_table[x].resv_done = 1'b1;
    end
    resv_ready <= ($urandom_range(99) < 70);

    if (store_valid) begin
      int x;
      int j;
      int order;
      x = int'(store_tag.ctx);
      j = int'(store_tag.step);
      order = ctx_table[x].order;
      if (!ctx_table[x].resv_done) fail($sformatf("ctx %0d: store before reservation", x));
      void'(store_words(order, j, store_v, ctx_table[x].v_seen));
      void'(store_words(order, j, store_l, ctx_table[x].l_seen));
      if (store_tag.last) begin
        int c;
        int mismatches;
        c = ctx_table[x].job;
        mismatches = snapshot_errors(x, job_result[c], 1'b1, 1'b1);
        if (ctx_table[x].consumed != job_writes[c]) begin
          fail($sformatf("ctx %0d case %0d: %0d of the model's %0d writes seen", x, c,
                         ctx_table[x].consumed, job_writes[c]));
        end
        if (mismatches != 0) begin
          fail($sformatf("case %0d (N=%0d): %0d elements of V and L differ from the model", c,
                         order, mismatches));
        end else begin
          jobs_matched++;
        end
        $display("um_seq_evd_tb: case %0d N=%0d shift %0d: %0d decisions, %0d compute steps, stored %0d cycles after its start",
                 c, order, job_shift[c], ctx_table[x].answered, ctx_table[x].steps,
                 cycle - ctx_table[x].started);
        if (alone) begin
          $display("um_seq_evd_tb: case %0d N=%0d alone: reduction %0d compute steps, first decision written %0d cycles after the start (%0.1f T), %0d iterations, %0d compute steps in all",
                   c, order, ctx_table[x].reduction_steps,
                   ctx_table[x].reduced_at - ctx_table[x].started,
                   real'(ctx_table[x].reduced_at - ctx_table[x].started) / STEP_DEP_ISSUE,
                   last_iterations(c), ctx_table[x].steps);
        end
        ctx_table[x].stored = 1'b1;
        jobs_stored++;
        if (ctx_table[x].free_seen) release_context(x);
      end
    end

    if (fin_valid) fail($sformatf("fin with status %0d", fin.status));
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      store_unit();
      load_unit();
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG) begin
        $error("um_seq_evd_tb: watchdog after %0d cycles", cycle);
        $finish;
      end
    end
  end

  task automatic wait_idle(string what);
    while (stream.size() > 0 || start_valid || busy_now > 0) @(posedge clk);
    repeat (50) @(posedge clk);
    $display("um_seq_evd_tb: %s done at cycle %0d, %0d started, %0d stored", what, cycle,
             jobs_started, jobs_stored);
  endtask

  // Test sequence
  initial begin
    string path;
    int    order_index [$];
    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/evd_seq_jobs.hex";
    model_answers = $test$plusargs("model_answers");
    read_cases(path);

    // Generator and descriptions alone
    for (int j = 0; j < jobs; j++) walk_job(j);
    $display("um_seq_evd_tb: sequence walk: %0d jobs and %0d groups compared with the model, %0d errors",
             walked_jobs, walked_groups, errors);

    // Jobs through the sequencer, the context memory and the PEs
    glob_cfg.defl_shift = 6'(18);
    space.clear();
    loads.clear();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    $display("um_seq_evd_tb: answers from %s", model_answers ? "the model" : "um_evd");
    for (int pass = 0; pass < PASSES; pass++) begin
      order_index.delete();
      for (int j = 0; j < jobs; j++) order_index.push_back(j);
      if (pass > 0) order_index.shuffle();
      foreach (order_index[i]) stream.push_back(order_index[i]);
      $display("um_seq_evd_tb: pass %0d, %0d jobs", pass, stream.size());
      wait_idle($sformatf("pass %0d", pass));
    end

    // Order-8 jobs one at a time, for their step counts and times
    alone = 1'b1;
    for (int j = 0; j < jobs; j++) begin
      if (job_order[j] != 8) continue;
      stream.push_back(j);
      wait_idle($sformatf("case %0d alone", j));
      alone_jobs++;
    end
    alone = 1'b0;

    // Results
    if (jobs_stored != jobs_started || jobs_started != PASSES * jobs + alone_jobs) begin
      fail($sformatf("%0d jobs started and %0d stored of %0d", jobs_started, jobs_stored,
                     PASSES * jobs + alone_jobs));
    end
    $display("um_seq_evd_tb: %0d writes, %0d answers and %0d reductions checked, peak %0d contexts",
             writes_checked, decisions_checked, reductions_checked, busy_peak);
    $display("um_seq_evd_tb: %0d of %0d jobs matched the model bit for bit", jobs_matched,
             jobs_stored);
    if (jobs_matched != PASSES * jobs + alone_jobs) fail("jobs missing or not matching the model");
    if (errors == 0) begin
      $display("um_seq_evd_tb: PASS");
    end else begin
      $display("um_seq_evd_tb: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
