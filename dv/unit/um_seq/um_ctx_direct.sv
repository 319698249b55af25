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
  localparam int FWD_ENTRY = 3;
  localparam int FWD_BASE_AT = -12;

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
  logic                        force_out;
  um_vpe_out_t [NUM_VPE-1:0]   vpe_forced;
  um_bpe_out_t [NUM_BPE-1:0]   bpe_forced;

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

  // Results can be forced for the writes that the forwarding checks time themselves
  assign vpe_out = force_out ? vpe_forced : vpe_pipe[L_PE - 1];
  assign bpe_out = force_out ? bpe_forced : bpe_pipe[L_PE - 1];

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

  // Words of the forwarding checks, one set per write
  function automatic um_flt_t fwd_word(int set, int memory, int bank, int part);
    um_flt_t value;
    value.sign = part[0];
    value.exponent = 8'(90 + 3 * set + memory);
    value.fraction = 18'(set * 40009 + memory * 3001 + bank * 131 + part * 7 + 1);
    return value;
  endfunction

  function automatic um_dir_t fwd_dir(int set, int bank);
    return DIR_W'(set * 99991 + bank * 17 + 5);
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

  // Write half of one forwarding set, real parts alone if asked
  task automatic fwd_write(int set, bit re_only);
    um_step_write_t write;
    write = '0;
    write.valid = 1'b1;
    write.ctx = CTX_W'(CTX);
    write.kind = STEP_COMPUTE;
    for (int b = 0; b < NUM_BANKS; b++) begin
      write.bank[MEM_V][b] = '{word: WORD_W'(QUARTER), re: result(WS_LOAD, 1'b0, 0),
                               im: result(WS_LOAD, 1'b0, 0)};
      write.bank[MEM_L][b] = '{word: WORD_W'(QUARTER), re: result(WS_X, 1'b1, b),
                               im: result(WS_Y, 1'b1, b)};
      write.bank[MEM_P][b] = '{word: WORD_W'(QUARTER), re: result(WS_X, 1'b0, b),
                               im: result(WS_Y, 1'b0, b)};
      if (re_only) begin
        for (int m = 0; m < NUM_MEMS; m++) begin
          write.bank[m][b].im = '0;
        end
      end
      load_data[b].re <= fwd_word(set, MEM_V, b, 0);
      load_data[b].im <= fwd_word(set, MEM_V, b, 1);
      vpe_forced[b] <= '{valid: 1'b1, x: fwd_word(set, MEM_P, b, 0), y: fwd_word(set, MEM_P, b, 1),
                         z: fwd_word(set, 3, b, 0), dir: fwd_dir(set, b)};
      bpe_forced[b] <= '{valid: 1'b1, x: fwd_word(set, MEM_L, b, 0), y: fwd_word(set, MEM_L, b, 1)};
    end
    for (int k = 0; k < SCALAR_BANKS; k++) begin
      write.scalar[k] = '{hi: SCALAR_HI_W'(FWD_ENTRY), sel: result(WS_Z, 1'b0, k),
                          tag: GMD_SRC_NONE};
    end
    for (int k = 0; k < DIR_BANKS; k++) begin
      write.dir[k] = '{en: 1'b1, hi: DIR_HI_W'(FWD_ENTRY), pe: PE_IDX_W'(k)};
    end
    force_out <= 1'b1;
    step.write <= write;
  endtask

  // Read of the forwarding checks
  task automatic fwd_read(bit store);
    um_step_issue_t issue;
    issue = '0;
    issue.ctx = CTX_W'(CTX);
    issue.kind = store ? STEP_STORE : STEP_COMPUTE;
    issue.last = store;
    if (store) begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          issue.bank[m][b] = '{en: 1'b1, word: WORD_W'(QUARTER)};
        end
      end
    end else begin
      for (int k = 0; k < SCALAR_BANKS; k++) begin
        issue.scalar[k] = '{en: 1'b1, hi: SCALAR_HI_W'(FWD_ENTRY)};
        issue.bank[MEM_V][k] = '{en: 1'b1, word: WORD_W'(QUARTER)};
        issue.vpe[k].ctrl = '{valid: 1'b1, op: PE_CROT, dsrc: DSRC_STORE, dir_pe: '0,
                              mirror: 1'b0, half: 1'b0};
        issue.vpe[k].x = '{kind: SRC_SCALAR, bank: BANK_W'(k), im: 1'b0};
        issue.vpe[k].y = '{kind: SRC_V, bank: BANK_W'(k), im: 1'b1};
        issue.vpe[k].z = '{kind: SRC_ZERO, bank: '0, im: 1'b0};
        issue.vpe[k].dir_bank = DIR_BANK_W'(k % DIR_BANKS);
      end
      for (int k = 0; k < DIR_BANKS; k++) begin
        issue.dir[k] = '{en: 1'b1, hi: DIR_HI_W'(FWD_ENTRY)};
      end
    end
    step_valid <= 1'b1;
    step.issue <= issue;
  endtask

  // Write a base set, then set 1 in cycle 0 and, if asked, the real parts of
  // set 2 in cycle 1, and read in cycle read_at. The read sees every write
  // half of a cycle up to read_at, whose write lands by the end of the cycle
  // after the read.
  task automatic fwd_run(int read_at, bit second, bit store);
    string what;
    int    last;
    int    set_re;
    int    set_im;
    what = $sformatf("%s read in cycle %0d after %s", store ? "store" : "compute", read_at,
                     second ? "two writes" : "one write");
    set_im = (read_at >= 0) ? 1 : 0;
    set_re = (second && read_at >= 1) ? 2 : set_im;
    last = read_at + (store ? STORE_DATA_OFFSET : STEP_PE_START);
    for (int t = FWD_BASE_AT; t <= last; t++) begin
      step_valid <= 1'b0;
      step.issue <= '0;
      step.write <= '0;
      force_out <= 1'b0;
      if (t == FWD_BASE_AT) fwd_write(0, 1'b0);
      if (t == 0) fwd_write(1, 1'b0);
      if (t == 1 && second) fwd_write(2, 1'b1);
      if (t == read_at) fwd_read(store);
      @(negedge clk_i);
      if (t == last && store) begin
        check(store_valid, {what, ": store valid"});
        for (int b = 0; b < NUM_BANKS; b++) begin
          check(store_v[b].re == fwd_word(set_re, MEM_V, b, 0)
                && store_v[b].im == fwd_word(set_im, MEM_V, b, 1),
                $sformatf("%s: V bank %0d", what, b));
          check(store_l[b].re == fwd_word(set_re, MEM_L, b, 0)
                && store_l[b].im == fwd_word(set_im, MEM_L, b, 1),
                $sformatf("%s: L bank %0d", what, b));
          check(store_p[b].re == fwd_word(set_re, MEM_P, b, 0)
                && store_p[b].im == fwd_word(set_im, MEM_P, b, 1),
                $sformatf("%s: P bank %0d", what, b));
        end
      end
      if (t == last && !store) begin
        for (int k = 0; k < SCALAR_BANKS; k++) begin
          check(vpe_in[k].ctrl.valid, $sformatf("%s: PE %0d valid", what, k));
          check(vpe_in[k].x == fwd_word(set_re, 3, k, 0), $sformatf("%s: scalar %0d", what, k));
          check(vpe_in[k].y == fwd_word(set_im, MEM_V, k, 1),
                $sformatf("%s: V bank %0d at y", what, k));
          check(vpe_in[k].dir == fwd_dir(set_re, k % DIR_BANKS),
                $sformatf("%s: direction %0d", what, k % DIR_BANKS));
        end
      end
      @(posedge clk_i);
    end
    step_valid <= 1'b0;
    step.issue <= '0;
    step.write <= '0;
    force_out <= 1'b0;
    repeat (STEP_GAP) @(posedge clk_i);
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
    force_out = 1'b0;
    vpe_forced = '0;
    bpe_forced = '0;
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

    // Forward writes to reads
    // One write of every part, or a second write of the real parts one cycle
    // later, and a read from one cycle before the last write half to the
    // cycle after its write has landed. The read is a store step for V, L
    // and P, or a compute step for the scalar file, the direction store and
    // V through the operands.
    $display("um_ctx_direct: forwarding of V, L, P, scalar and direction writes");
    for (int store = 0; store < 2; store++) begin
      for (int second = 0; second < 2; second++) begin
        for (int lead = -1; lead <= 2; lead++) begin
          fwd_run(second + lead, second == 1, store == 1);
        end
      end
    end

    $display("um_ctx_direct: done, %0d errors", errors_o);
    done_o = 1'b1;
  end

endmodule
