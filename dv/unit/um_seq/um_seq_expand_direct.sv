// Directed expansion checks

module um_seq_expand_direct
  import um_pkg::*;
  import um_step_pkg::*;
  import um_step_desc_pkg::*;
  import um_seq_gmd_pkg::*;
  import um_seq_evd_pkg::*;
  import um_seq_gen_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  input  logic start_i,
  output logic done_o,
  output int   errors_o
);

  localparam int GROUPS_PER_JOB = 400;

  um_flight_t     step;
  logic           issue_valid;
  um_step_issue_t issue;
  um_step_write_t write;

  um_seq_issue u_issue (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .step_i  (step),
    .valid_o (issue_valid),
    .issue_o (issue)
  );

  um_seq_write u_write (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .step_i  (step),
    .write_o (write)
  );

  int steps_checked = 0;
  int groups_checked = 0;
  int dir_reads = 0;
  int dir_writes = 0;
  int mirrored = 0;
  int zero_passes = 0;

  task automatic check(logic condition, string text);
    if (condition !== 1'b1) begin
      errors_o++;
      if (errors_o <= 20) $error("um_seq_expand_direct: %s", text);
    end
  endtask

  // Reference expansion, written element by element from the descriptions
  function automatic um_src_t ref_src(um_opd_t opd, logic wide);
    case (opd.kind)
      OPD_V:   return '{kind: SRC_V, bank: elem_bank(opd.row, opd.col, wide), im: opd.im};
      OPD_L:   return '{kind: SRC_L, bank: elem_bank(opd.row, opd.col, wide), im: opd.im};
      OPD_P:   return '{kind: SRC_P, bank: elem_bank(opd.row, opd.col, wide), im: opd.im};
      OPD_S:   return '{kind: SRC_SCALAR, bank: BANK_W'(opd.entry % SCALAR_BANKS), im: 1'b0};
      default: return '0;
    endcase
  endfunction

  function automatic void ref_read(ref um_step_issue_t want, input um_opd_t opd,
                                   input um_layout_t layout);
    int mem;
    case (opd.kind)
      OPD_V: mem = 0;
      OPD_L: mem = 1;
      OPD_P: mem = 2;
      OPD_S: begin
        want.scalar[opd.entry % SCALAR_BANKS].en = 1'b1;
        want.scalar[opd.entry % SCALAR_BANKS].hi = SCALAR_HI_W'(opd.entry / SCALAR_BANKS);
        return;
      end
      default: return;
    endcase
    want.bank[mem][elem_bank(opd.row, opd.col, layout.wide)] = '{
        en: 1'b1,
        word: elem_word(opd.row[2:1], layout.quarter, layout.wide)
    };
  endfunction

  function automatic void ref_write(ref um_step_write_t want, input um_opd_t opd,
                                    input um_wsel_t sel, input um_gmd_src_e tag,
                                    input um_layout_t layout);
    int       mem;
    um_bank_t bank;
    case (opd.kind)
      OPD_V: mem = 0;
      OPD_L: mem = 1;
      OPD_P: mem = 2;
      OPD_S: begin
        want.scalar[opd.entry % SCALAR_BANKS].hi = SCALAR_HI_W'(opd.entry / SCALAR_BANKS);
        want.scalar[opd.entry % SCALAR_BANKS].sel = sel;
        want.scalar[opd.entry % SCALAR_BANKS].tag = tag;
        return;
      end
      default: return;
    endcase
    bank = elem_bank(opd.row, opd.col, layout.wide);
    want.bank[mem][bank].word = elem_word(opd.row[2:1], layout.quarter, layout.wide);
    if (opd.im) want.bank[mem][bank].im = sel;
    else want.bank[mem][bank].re = sel;
  endfunction

  function automatic um_wsel_t pe_sel(um_wsrc_e source, logic basis, int pe);
    return '{en: 1'b1, src: source, basis: basis, pe: PE_IDX_W'(pe)};
  endfunction

  function automatic void expand(um_flight_t flight, output um_step_issue_t want_issue,
                                 output um_step_write_t want_write);
    um_group_desc_t desc;
    um_lane_t       lane;
    um_blane_t      blane;
    int             vbase;
    int             bbase;
    int             p;
    want_issue = '0;
    want_write = '0;
    want_issue.ctx = flight.ctx;
    want_issue.kind = flight.kind;
    want_issue.index = flight.index;
    want_issue.last = flight.last;
    want_write.valid = 1'b1;
    want_write.ctx = flight.ctx;
    want_write.kind = flight.kind;
    want_write.decide = flight.decide;
    for (int g = 0; g < int'(flight.count); g++) begin
      desc = step_desc(flight.group[g], flight.map, flight.layout.order, flight.gmd);
      vbase = int'(flight.vbase[g]);
      bbase = int'(flight.bbase[g]);
      for (int l = 0; l < NUM_VPE; l++) begin
        lane = desc.v[l];
        if (!lane.valid) continue;
        p = vbase + l;
        want_issue.vpe[p].ctrl = '{
            valid: 1'b1,
            op: lane.op,
            dsrc: lane.dsrc,
            dir_pe: (lane.dsrc == DSRC_LOCK && lane.op inside {PE_CROT, PE_CROTZ})
                    ? PE_IDX_W'(vbase) : '0,
            mirror: lane.mirror,
            half: lane.half
        };
        want_issue.vpe[p].x = ref_src(lane.x, flight.layout.wide);
        want_issue.vpe[p].y = ref_src(lane.y, flight.layout.wide);
        want_issue.vpe[p].z = ref_src(lane.z, flight.layout.wide);
        ref_read(want_issue, lane.x, flight.layout);
        ref_read(want_issue, lane.y, flight.layout);
        ref_read(want_issue, lane.z, flight.layout);
        if (lane.dsrc == DSRC_STORE) begin
          want_issue.vpe[p].dir_bank = DIR_BANK_W'(lane.dir_entry % DIR_BANKS);
          want_issue.dir[lane.dir_entry % DIR_BANKS] = '{
              en: 1'b1,
              hi: DIR_HI_W'(lane.dir_entry / DIR_BANKS)
          };
          dir_reads++;
        end
        mirrored += int'(lane.mirror);
        ref_write(want_write, lane.xd, pe_sel(WS_X, 1'b0, p), lane.tag, flight.layout);
        ref_write(want_write, lane.xs, pe_sel(WS_X, 1'b0, p), lane.tag, flight.layout);
        ref_write(want_write, lane.yd, pe_sel(WS_Y, 1'b0, p), lane.tag, flight.layout);
        ref_write(want_write, lane.zd, pe_sel(WS_Z, 1'b0, p), lane.tag, flight.layout);
      end
      for (int l = 0; l < NUM_BPE; l++) begin
        blane = desc.b[l];
        if (!blane.valid) continue;
        p = bbase + l;
        want_issue.bpe[p].ctrl = '{
            valid: 1'b1,
            dsrc: blane.dsrc,
            dir_pe: (blane.dsrc == DSRC_LOCK) ? PE_IDX_W'(vbase) : '0,
            mirror: blane.mirror,
            zpass: blane.zpass
        };
        want_issue.bpe[p].x = ref_src(blane.x, flight.layout.wide);
        want_issue.bpe[p].y = ref_src(blane.y, flight.layout.wide);
        ref_read(want_issue, blane.x, flight.layout);
        ref_read(want_issue, blane.y, flight.layout);
        if (blane.dsrc == DSRC_STORE) begin
          want_issue.bpe[p].dir_bank = DIR_BANK_W'(blane.dir_entry % DIR_BANKS);
          want_issue.dir[blane.dir_entry % DIR_BANKS] = '{
              en: 1'b1,
              hi: DIR_HI_W'(blane.dir_entry / DIR_BANKS)
          };
          dir_reads++;
        end
        mirrored += int'(blane.mirror);
        zero_passes += int'(blane.zpass);
        ref_write(want_write, blane.x, pe_sel(WS_X, 1'b1, p), GMD_SRC_NONE, flight.layout);
        ref_write(want_write, blane.y, pe_sel(WS_Y, 1'b1, p), GMD_SRC_NONE, flight.layout);
      end
      if (desc.clear_re) begin
        desc.clear.im = 1'b0;
        ref_write(want_write, desc.clear, '{en: 1'b1, src: WS_ZERO, basis: 1'b0, pe: '0},
                  GMD_SRC_NONE, flight.layout);
      end
      if (desc.clear_im) begin
        desc.clear.im = 1'b1;
        ref_write(want_write, desc.clear, '{en: 1'b1, src: WS_ZERO, basis: 1'b0, pe: '0},
                  GMD_SRC_NONE, flight.layout);
      end
      if (desc.dir_wr) begin
        want_write.dir[desc.dir_wr_entry % DIR_BANKS] = '{
            en: 1'b1,
            hi: DIR_HI_W'(desc.dir_wr_entry / DIR_BANKS),
            pe: PE_IDX_W'(vbase)
        };
        dir_writes++;
      end
    end
  endfunction

  // Compare the expansion, words only where a port is enabled
  task automatic compare(um_flight_t flight, logic issue_valid, um_step_issue_t issue);
    um_step_issue_t want_issue;
    um_step_write_t want_write;
    string          what;
    expand(flight, want_issue, want_write);
    what = $sformatf("order %0d, %0d groups, first kind %0d", flight.layout.order, flight.count,
                     flight.group[0].kind);
    check(issue_valid, {what, ": no issue half"});
    check(issue.vpe == want_issue.vpe, {what, ": value PE fields"});
    check(issue.bpe == want_issue.bpe, {what, ": basis PE fields"});
    check(issue.dir == want_issue.dir, {what, ": direction reads"});
    for (int c = 0; c < SCALAR_BANKS; c++) begin
      check(issue.scalar[c].en == want_issue.scalar[c].en
            && (!want_issue.scalar[c].en || issue.scalar[c].hi == want_issue.scalar[c].hi),
            $sformatf("%s: scalar read %0d", what, c));
      check(write.scalar[c].sel == want_write.scalar[c].sel
            && (!want_write.scalar[c].sel.en
                || (write.scalar[c].hi == want_write.scalar[c].hi
                    && write.scalar[c].tag == want_write.scalar[c].tag)),
            $sformatf("%s: scalar write %0d", what, c));
    end
    for (int m = 0; m < NUM_MEMS; m++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        check(issue.bank[m][b].en == want_issue.bank[m][b].en
              && (!want_issue.bank[m][b].en || issue.bank[m][b].word == want_issue.bank[m][b].word),
              $sformatf("%s: read of memory %0d bank %0d", what, m, b));
        check(write.bank[m][b].re == want_write.bank[m][b].re
              && write.bank[m][b].im == want_write.bank[m][b].im
              && (!(want_write.bank[m][b].re.en || want_write.bank[m][b].im.en)
                  || write.bank[m][b].word == want_write.bank[m][b].word),
              $sformatf("%s: write of memory %0d bank %0d", what, m, b));
      end
    end
    check(write.valid && write.ctx == flight.ctx && write.decide == flight.decide,
          {what, ": write half header"});
    check(write.dir == want_write.dir, {what, ": direction writes"});
  endtask

  // Run one step through both expansions, which take three cycles each
  task automatic run_step(um_flight_t flight);
    step <= flight;
    @(posedge clk_i);
    step <= '0;
    @(posedge clk_i);
    @(posedge clk_i);
    @(negedge clk_i);
    compare(flight, issue_valid, issue);
    steps_checked++;
    groups_checked += int'(flight.count);
    @(posedge clk_i);
  endtask

  // Random column map of the first N positions
  function automatic um_map_t random_map(int order);
    um_map_t map;
    int      other;
    logic [2:0] held;
    map = map_identity();
    for (int j = order - 1; j > 0; j--) begin
      other = $urandom_range(j);
      held = map[j];
      map[j] = map[other];
      map[other] = held;
    end
    return map;
  endfunction

  // Groups of one job from the generator, with made-up decisions
  function automatic void job_groups(um_mode_e mode, int order, ref um_group_t groups [$]);
    um_gen_t      state;
    um_gen_step_t next;
    int           windows;
    int           rounds;
    logic [DEC_PAYLOAD_W-1:0] payload;
    state = gen_start(mode, 1'b0, 1'($urandom_range(1)));
    windows = 0;
    rounds = 0;
    groups.delete();
    while (groups.size() < GROUPS_PER_JOB) begin
      next = gen_step(state, 4'(order));
      if (next.valid) begin
        groups.push_back(next.group);
        state = next.next;
        continue;
      end
      case (state.seg)
        SEG_DECIDE: state = gen_resume(state);
        SEG_RANK: state = gen_gmd_answer(state, '0, 4'(order));
        SEG_ROUND, SEG_START: begin
          if (rounds == 3) break;
          rounds++;
          payload = '0;
          payload[7:0] = 8'($urandom) & 8'b1111_1110;
          payload[15:8] = 8'($urandom) & 8'b1010_1010;
          state = gen_gmd_answer(state, payload, 4'(order));
        end
        SEG_WINDOW: begin
          if (windows == 3) break;
          windows++;
          payload = '0;
          payload[5:3] = 3'(order - 1);
          payload[13] = 1'($urandom_range(1));
          state = evd_gen_answer(state, payload, 4'(order));
        end
        default: break;
      endcase
    end
  endfunction

  // Pack groups in order as the packer does, then check each step
  task automatic run_job(um_mode_e mode, int order, int ctx);
    um_group_t     groups [$];
    um_flight_t    flight;
    um_group_use_t usage;
    um_group_use_t claimed;
    int            vsum;
    int            bsum;
    int            next;
    logic          wide;
    wide = (order > 4);
    job_groups(mode, order, groups);
    next = 0;
    while (next < groups.size()) begin
      flight = '0;
      flight.valid = 1'b1;
      flight.ctx = CTX_W'(ctx);
      flight.kind = STEP_COMPUTE;
      flight.decide = 1'($urandom_range(1));
      flight.gmd = (mode == MODE_GMD);
      flight.layout = '{order: 4'(order), wide: wide, quarter: QUARTER_W'($urandom)};
      flight.map = (mode inside {MODE_QRD, MODE_SQRD}) ? random_map(order) : map_identity();
      claimed = '0;
      vsum = 0;
      bsum = 0;
      while (next < groups.size() && flight.count < 3'(MAX_GROUPS)) begin
        usage = group_use(1'b1, groups[next], flight.map, 4'(order), wide, flight.gmd);
        if (vsum + int'(usage.vpes) > NUM_VPE || bsum + int'(usage.bpes) > NUM_BPE
            || (usage.vbanks & claimed.vbanks) != '0 || (usage.lbanks & claimed.lbanks) != '0
            || (usage.pbanks & claimed.pbanks) != '0 || (usage.sbanks & claimed.sbanks) != '0
            || (usage.dbanks & claimed.dbanks) != '0 || (usage.touch & claimed.touch) != '0
            || (usage.stouch & claimed.stouch) != '0 || (usage.dtouch & claimed.dtouch) != '0) begin
          break;
        end
        flight.group[flight.count] = groups[next];
        flight.vbase[flight.count] = PE_COUNT_W'(vsum);
        flight.bbase[flight.count] = PE_COUNT_W'(bsum);
        flight.count++;
        vsum += int'(usage.vpes);
        bsum += int'(usage.bpes);
        claimed = use_merge(claimed, usage);
        next++;
      end
      if (flight.count == 0) begin
        errors_o++;
        $error("um_seq_expand_direct: group kind %0d of order %0d fits no step",
               groups[next].kind, order);
        return;
      end
      run_step(flight);
    end
  endtask

  initial begin
    errors_o = 0;
    done_o = 1'b0;
    step = '0;
    wait (start_i);
    @(posedge clk_i);
    $display("um_seq_expand_direct: QRD, sorted QRD, GMD and EVD groups of every order");
    for (int order = ORDER_MIN; order <= ORDER_MAX; order++) begin
      run_job(MODE_QRD, order, order);
      run_job(MODE_SQRD, order, order + 8);
      run_job(MODE_GMD, order, order + 16);
      run_job(MODE_EVD, order, order + 24);
    end
    $display("um_seq_expand_direct: %0d steps, %0d groups, %0d stored-direction reads, %0d direction writes, %0d mirrored and %0d zero-passing lanes",
             steps_checked, groups_checked, dir_reads, dir_writes, mirrored, zero_passes);
    check(dir_reads > 0 && dir_writes > 0 && zero_passes > 0,
          "no EVD description reads or writes the direction store");
    $display("um_seq_expand_direct: done, %0d errors", errors_o);
    done_o = 1'b1;
  end

endmodule
