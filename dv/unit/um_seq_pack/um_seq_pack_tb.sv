// Step packer testbench

module um_seq_pack_tb;

  import um_pkg::*;
  import um_step_pkg::*;
  import um_step_desc_pkg::*;
  import um_seq_evd_pkg::*;
  import um_seq_gen_pkg::*;

  localparam int JOBS_PER_ORDER = 40;
  localparam int LANES = 8;
  localparam longint WATCHDOG = 2000000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic             in_valid;
  um_ctx_id_t       in_ctx;
  um_gen_t          in_gen;
  um_map_t          in_map;
  logic       [3:0] in_order;
  logic             in_wide;
  logic             out_valid;
  um_ctx_id_t       out_ctx;
  um_packed_t       out_packed;
  um_gen_t          out_gen;

  um_seq_pack u_pack (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .valid_i  (in_valid),
    .ctx_i    (in_ctx),
    .gen_i    (in_gen),
    .map_i    (in_map),
    .order_i  (in_order),
    .wide_i   (in_wide),
    .valid_o  (out_valid),
    .ctx_o    (out_ctx),
    .packed_o (out_packed),
    .gen_o    (out_gen)
  );

  // Reference group, in positions
  typedef struct {
    int kind;
    int k;
    int s;
    int t;
  } group_t;

  // One job on a lane
  typedef struct {
    bit      busy;
    bit      waiting;
    int      order;
    int      mode;
    int      map [8];
    um_gen_t gen;
    group_t  groups [$];
    int      next;
    int      choices;
    int      steps;
  } lane_t;

  lane_t  lanes [LANES];
  longint cycle = 0;
  int     errors = 0;
  int     jobs_done = 0;
  int     steps_checked = 0;
  int     groups_checked = 0;
  int     full_steps = 0;
  int     choices_made = 0;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $error("um_seq_pack_tb: cycle %0d: %s", cycle, text);
  endtask

  // Pairs of the R2Z tree over a row list starting at first
  function automatic void tree_pairs(int first, int order, ref group_t pairs [$], input int kind,
                                     input int last_kind);
    int list [$];
    int next [$];
    group_t group;
    for (int r = first; r < order; r++) list.push_back(r);
    while (list.size() > 1) begin
      int carry;
      carry = list.size() % 2;
      next.delete();
      if (carry != 0) next.push_back(list[0]);
      for (int i = 0; i < list.size() / 2; i++) begin
        int a;
        int b;
        int want;
        a = list[2 * i + carry];
        b = list[2 * i + carry + 1];
        want = (next.size() % 2 == 0) ? (first % 2) : (1 - first % 2);
        group.kind = kind;
        group.k = first;
        if (a % 2 == want) begin
          group.s = a;
          group.t = b;
        end else begin
          group.s = b;
          group.t = a;
        end
        next.push_back(group.s);
        pairs.push_back(group);
      end
      list = next;
    end
    if (pairs.size() > 0) pairs[pairs.size() - 1].kind = last_kind;
  endfunction

  // Whole groups of a mode and order
  // Kind 8 marks a pivot choice.
  function automatic void build_sequence(int mode, int order, ref group_t groups [$]);
    group_t group;
    group_t pairs [$];
    groups.delete();
    if (mode == 1) begin
      for (int r = 0; r < order; r++) begin
        group = '{kind: 2, k: 0, s: r, t: r};
        groups.push_back(group);
      end
      pairs.delete();
      tree_pairs(0, order, pairs, 3, 4);
      foreach (pairs[i]) begin
        pairs[i].k = 0;
        groups.push_back(pairs[i]);
      end
      group = '{kind: 8, k: 0, s: 0, t: 0};
      groups.push_back(group);
    end
    for (int k = 0; k < order; k++) begin
      for (int r = k; r < order; r++) begin
        group = '{kind: 0, k: k, s: r, t: r};
        groups.push_back(group);
      end
      pairs.delete();
      tree_pairs(k, order, pairs, 1, 1);
      foreach (pairs[i]) groups.push_back(pairs[i]);
      if (mode == 1 && k + 3 <= order) begin
        for (int kind = 5; kind <= 7; kind++) begin
          group = '{kind: kind, k: k, s: k, t: k};
          groups.push_back(group);
        end
        group = '{kind: 8, k: k + 1, s: 0, t: 0};
        groups.push_back(group);
      end
    end
  endfunction

  // Bank of element (r, c) by the layout table of the compute core
  function automatic int bank_of(int r, int c, int order);
    if (order <= 4) return 4 * r + c;
    return ((r + c) % 8) + 8 * (r % 2);
  endfunction

  // First position that a group names
  function automatic int first_position(group_t group);
    if (group.kind >= 2 && group.kind <= 4) return 0;
    if (group.kind >= 5) return group.k + 1;
    return group.k;
  endfunction

  // Resources of a reference group through the map
  typedef struct {
    int vpes;
    int bpes;
    bit vbank [16];
    bit lbank [16];
    bit pbank [16];
    bit sbank [8];
    bit touch [64];
    bit scalar [8];
  } usage_t;

  function automatic usage_t empty_usage();
    usage_t usage;
    usage.vpes = 0;
    usage.bpes = 0;
    for (int b = 0; b < 16; b++) begin
      usage.vbank[b] = 0;
      usage.lbank[b] = 0;
      usage.pbank[b] = 0;
    end
    for (int e = 0; e < 64; e++) usage.touch[e] = 0;
    for (int c = 0; c < 8; c++) begin
      usage.sbank[c] = 0;
      usage.scalar[c] = 0;
    end
    return usage;
  endfunction

  function automatic usage_t usage_of(group_t group, int order, int map [8]);
    usage_t usage;
    int     rows [$];
    int     first;
    usage = empty_usage();
    for (int b = 0; b < 16; b++) begin
      usage.vbank[b] = 0;
      usage.lbank[b] = 0;
      usage.pbank[b] = 0;
    end
    for (int e = 0; e < 64; e++) usage.touch[e] = 0;
    for (int c = 0; c < 8; c++) begin
      usage.sbank[c] = 0;
      usage.scalar[c] = 0;
    end
    first = first_position(group);
    rows.push_back(group.s);
    if (group.kind == 1 || group.kind == 3 || group.kind == 4) rows.push_back(group.t);
    case (group.kind)
      0: begin
        usage.vpes = order - group.k;
        usage.bpes = order;
      end
      1: begin
        usage.vpes = 2 * (order - group.k) - 1;
        usage.bpes = 2 * order;
      end
      default: begin
        usage.vpes = order - first;
        usage.bpes = 0;
      end
    endcase
    foreach (rows[i]) begin
      for (int j = first; j < order; j++) begin
        int c;
        c = map[j];
        usage.touch[rows[i] * 8 + c] = 1;
        case (group.kind)
          0, 1: usage.vbank[bank_of(rows[i], c, order)] = 1;
          2, 5: begin
            usage.vbank[bank_of(rows[i], c, order)] = 1;
            usage.pbank[bank_of(rows[i], c, order)] = 1;
          end
          default: usage.pbank[bank_of(rows[i], c, order)] = 1;
        endcase
        if (group.kind == 4 || group.kind == 6 || group.kind == 7) begin
          usage.sbank[c] = 1;
          usage.scalar[c] = 1;
        end
      end
      if (group.kind <= 1) begin
        for (int i2 = 0; i2 < order; i2++) usage.lbank[bank_of(i2, rows[i], order)] = 1;
      end
    end
    return usage;
  endfunction

  // Does a group fit beside the claims so far
  function automatic bit fits_with(usage_t usage, usage_t claimed, int vused, int bused);
    if (vused + usage.vpes > NUM_VPE || bused + usage.bpes > NUM_BPE) return 0;
    for (int b = 0; b < 16; b++) begin
      if ((usage.vbank[b] && claimed.vbank[b]) || (usage.lbank[b] && claimed.lbank[b])
          || (usage.pbank[b] && claimed.pbank[b])) return 0;
    end
    for (int c = 0; c < 8; c++) begin
      if ((usage.sbank[c] && claimed.sbank[c]) || (usage.scalar[c] && claimed.scalar[c])) return 0;
    end
    for (int e = 0; e < 64; e++) begin
      if (usage.touch[e] && claimed.touch[e]) return 0;
    end
    return 1;
  endfunction

  function automatic void claim(ref usage_t claimed, input usage_t usage);
    for (int b = 0; b < 16; b++) begin
      claimed.vbank[b] |= usage.vbank[b];
      claimed.lbank[b] |= usage.lbank[b];
      claimed.pbank[b] |= usage.pbank[b];
    end
    for (int c = 0; c < 8; c++) begin
      claimed.sbank[c] |= usage.sbank[c];
      claimed.scalar[c] |= usage.scalar[c];
    end
    for (int e = 0; e < 64; e++) claimed.touch[e] |= usage.touch[e];
  endfunction

  // EVD packs, checked against the generator and the use of each group
  // The sequence itself comes from the package, so these steps check the fit
  // with direction banks and entries, not the EVD sequence.
  localparam int EVD_WINDOWS = 3;

  bit      evd_phase = 0;
  bit      evd_waiting = 0;
  bit      evd_busy = 0;
  um_gen_t evd_gen;
  int      evd_order;
  int      evd_windows;
  int      evd_steps = 0;
  int      evd_dir_steps = 0;
  int      evd_dir_stops = 0;

  function automatic bit use_fits(um_group_use_t usage, um_group_use_t claimed, int vused,
                                  int bused, bit with_dir);
    if (!usage.valid) return 0;
    if (vused + int'(usage.vpes) > NUM_VPE || bused + int'(usage.bpes) > NUM_BPE) return 0;
    if ((usage.vbanks & claimed.vbanks) != '0 || (usage.lbanks & claimed.lbanks) != '0
        || (usage.pbanks & claimed.pbanks) != '0 || (usage.sbanks & claimed.sbanks) != '0
        || (usage.touch & claimed.touch) != '0 || (usage.stouch & claimed.stouch) != '0) return 0;
    if (with_dir && ((usage.dbanks & claimed.dbanks) != '0
                     || (usage.dtouch & claimed.dtouch) != '0)) return 0;
    return 1;
  endfunction

  task automatic check_evd_step();
    um_gen_t       state;
    um_gen_step_t  next;
    um_group_use_t usage;
    um_group_use_t claimed;
    int            vused;
    int            bused;
    int            count;
    logic          wide;
    wide = (evd_order > 4);
    state = evd_gen;
    claimed = '0;
    vused = 0;
    bused = 0;
    count = int'(out_packed.count);
    evd_steps++;
    for (int g = 0; g < count; g++) begin
      next = gen_step(state, 4'(evd_order));
      if (!next.valid || next.group != out_packed.group[g]) begin
        fail($sformatf("EVD N=%0d: group %0d of the step is not the next of the sequence",
                       evd_order, g));
        evd_busy = 0;
        return;
      end
      usage = group_use(1'b1, next.group, map_identity(), 4'(evd_order), wide, 1'b0);
      if (!use_fits(usage, claimed, vused, bused, 1'b1)) begin
        fail($sformatf("EVD N=%0d: group kind %0d shares a bank, entry, element or PE in its step",
                       evd_order, next.group.kind));
      end
      if (int'(out_packed.vbase[g]) != vused || int'(out_packed.bbase[g]) != bused) begin
        fail($sformatf("EVD N=%0d: group %0d PE bases %0d %0d, expected %0d %0d", evd_order, g,
                       out_packed.vbase[g], out_packed.bbase[g], vused, bused));
      end
      vused += int'(usage.vpes);
      bused += int'(usage.bpes);
      claimed = use_merge(claimed, usage);
      state = next.next;
    end
    if (out_packed.touch != claimed.touch || out_packed.stouch != claimed.stouch
        || out_packed.dtouch != claimed.dtouch) begin
      fail($sformatf("EVD N=%0d: touched elements or entries differ from the groups", evd_order));
    end
    if (out_gen != state) fail($sformatf("EVD N=%0d: state after the step differs", evd_order));
    if (claimed.dtouch != '0) evd_dir_steps++;

    // The step stops only at a group that does not fit
    next = gen_step(state, 4'(evd_order));
    if (count < MAX_GROUPS && next.valid) begin
      usage = group_use(1'b1, next.group, map_identity(), 4'(evd_order), wide, 1'b0);
      if (use_fits(usage, claimed, vused, bused, 1'b1)) begin
        fail($sformatf("EVD N=%0d: step stopped before a group that fits", evd_order));
      end else if (use_fits(usage, claimed, vused, bused, 1'b0)) begin
        evd_dir_stops++;
      end
    end

    // Window decisions with a full window, then the end of the job
    if (out_gen.seg == SEG_WINDOW) begin
      if (!out_packed.decide) fail($sformatf("EVD N=%0d: window not flagged", evd_order));
      evd_windows++;
      if (evd_windows == EVD_WINDOWS) begin
        evd_busy = 0;
      end else begin
        evd_gen = evd_gen_answer(out_gen, DEC_PAYLOAD_W'({1'($urandom_range(1)), 7'd0,
                                                          3'(evd_order - 1), 3'd0}),
                                 4'(evd_order));
      end
    end else if (out_gen.seg == SEG_DONE || !out_packed.valid) begin
      evd_busy = 0;
    end else begin
      evd_gen = out_gen;
    end
  endtask

  // Fit rule on crafted candidates
  // No generator state gives a step that a direction bank or a direction
  // entry alone stops, so the rule of the fit is also checked on random
  // candidates, some of which meet only there. An entry conflict without a
  // bank conflict cannot come from a real group and is made up here.
  localparam int FIT_TRIALS = 20000;

  int fit_dir_bank_stops = 0;
  int fit_dir_entry_stops = 0;

  function automatic um_group_use_t random_use();
    um_group_use_t usage;
    usage = '0;
    usage.valid = ($urandom_range(19) != 0);
    usage.vpes = um_pe_count_t'($urandom_range(8));
    usage.bpes = um_pe_count_t'($urandom_range(8));
    for (int b = 0; b < NUM_BANKS; b++) begin
      usage.vbanks[b] = ($urandom_range(15) == 0);
      usage.lbanks[b] = ($urandom_range(15) == 0);
      usage.pbanks[b] = ($urandom_range(15) == 0);
    end
    for (int b = 0; b < SCALAR_BANKS; b++) usage.sbanks[b] = ($urandom_range(15) == 0);
    for (int e = 0; e < 64; e++) usage.touch[e] = ($urandom_range(47) == 0);
    for (int e = 0; e < SCALARS_PER_CTX; e++) usage.stouch[e] = ($urandom_range(31) == 0);
    if ($urandom_range(1) == 0) begin
      usage.dbanks[$urandom_range(DIR_BANKS - 1)] = 1'b1;
      usage.dtouch[$urandom_range(DIRS_PER_CTX - 1)] = 1'b1;
    end
    return usage;
  endfunction

  task automatic check_fit_rule();
    for (int trial = 0; trial < FIT_TRIALS; trial++) begin
      um_group_use_t [MAX_GROUPS-1:0] usage;
      um_group_use_t claimed;
      um_fit_t fit;
      int vused;
      int bused;
      int count;
      foreach (usage[g]) usage[g] = random_use();
      fit = fit_groups(usage);
      claimed = '0;
      vused = 0;
      bused = 0;
      count = 0;
      while (count < MAX_GROUPS && use_fits(usage[count], claimed, vused, bused, 1'b1)) begin
        if (int'(fit.vbase[count]) != vused || int'(fit.bbase[count]) != bused) begin
          fail($sformatf("fit trial %0d: group %0d PE bases %0d %0d, expected %0d %0d", trial,
                         count, fit.vbase[count], fit.bbase[count], vused, bused));
        end
        vused += int'(usage[count].vpes);
        bused += int'(usage[count].bpes);
        claimed = use_merge(claimed, usage[count]);
        count++;
      end
      if (int'(fit.count) != count) begin
        fail($sformatf("fit trial %0d: %0d groups taken, expected %0d", trial, fit.count, count));
      end
      if (fit.touch != claimed.touch || fit.stouch != claimed.stouch
          || fit.dtouch != claimed.dtouch) begin
        fail($sformatf("fit trial %0d: touched elements or entries differ", trial));
      end

      // Count stops that only the direction store makes
      if (count < MAX_GROUPS && use_fits(usage[count], claimed, vused, bused, 1'b0)) begin
        if ((usage[count].dbanks & claimed.dbanks) != '0
            && (usage[count].dtouch & claimed.dtouch) == '0) begin
          fit_dir_bank_stops++;
        end
        if ((usage[count].dtouch & claimed.dtouch) != '0
            && (usage[count].dbanks & claimed.dbanks) == '0) begin
          fit_dir_entry_stops++;
        end
      end
    end
    $display("um_seq_pack_tb: %0d crafted fits, %0d stopped by a direction bank alone, %0d by a direction entry alone",
             FIT_TRIALS, fit_dir_bank_stops, fit_dir_entry_stops);
    if (fit_dir_bank_stops == 0 || fit_dir_entry_stops == 0) begin
      fail("no crafted step stopped by a direction bank or entry alone");
    end
  endtask

  // Start a job on a lane with a random column map
  task automatic start_job(int lane, int order, int mode);
    int shuffled [$];
    lanes[lane].busy = 1;
    lanes[lane].waiting = 0;
    lanes[lane].order = order;
    lanes[lane].mode = mode;
    for (int j = 0; j < order; j++) shuffled.push_back(j);
    shuffled.shuffle();
    for (int j = 0; j < 8; j++) lanes[lane].map[j] = (j < order) ? shuffled[j] : j;
    lanes[lane].gen = gen_start(mode == 1 ? MODE_SQRD : MODE_QRD);
    build_sequence(mode, order, lanes[lane].groups);
    lanes[lane].next = 0;
    lanes[lane].choices = 0;
    lanes[lane].steps = 0;
  endtask

  // Check one packed step of a lane
  task automatic check_step(int lane);
    usage_t claimed;
    int     vused;
    int     bused;
    int     count;
    int     order;
    bit     touch [64];
    order = lanes[lane].order;
    claimed = empty_usage();
    vused = 0;
    bused = 0;
    count = int'(out_packed.count);
    steps_checked++;
    lanes[lane].steps++;
    for (int e = 0; e < 64; e++) touch[e] = 0;
    if (!out_packed.valid || out_packed.kind != STEP_COMPUTE || count < 1 || count > MAX_GROUPS) begin
      fail($sformatf("lane %0d: step with %0d groups, valid %0b", lane, count, out_packed.valid));
      return;
    end
    if (count == MAX_GROUPS) full_steps++;

    // Groups in groups order, each exactly once
    for (int g = 0; g < count; g++) begin
      group_t want;
      usage_t usage;
      um_group_t got;
      got = out_packed.group[g];
      if (lanes[lane].next >= lanes[lane].groups.size()) begin
        fail($sformatf("lane %0d: group beyond the groups", lane));
        return;
      end
      want = lanes[lane].groups[lanes[lane].next];
      if (want.kind == 8) begin
        fail($sformatf("lane %0d: group packed across a pivot choice", lane));
        return;
      end
      if (int'(got.kind) != want.kind || int'(got.k) != want.k || int'(got.s) != want.s
          || ((want.kind == 1 || want.kind == 3 || want.kind == 4) && int'(got.t) != want.t)) begin
        fail($sformatf("lane %0d N=%0d mode %0d: group %0d is %0d(%0d,%0d,%0d), expected %0d(%0d,%0d,%0d)",
                       lane, order, lanes[lane].mode, lanes[lane].next, got.kind, got.s, got.t,
                       got.k, want.kind, want.s, want.t, want.k));
      end
      usage = usage_of(want, order, lanes[lane].map);
      if (!fits_with(usage, claimed, vused, bused)) begin
        fail($sformatf("lane %0d N=%0d: group %0d shares a bank, element or PE in its step", lane,
                       order, lanes[lane].next));
      end
      if (int'(out_packed.vbase[g]) != vused || int'(out_packed.bbase[g]) != bused) begin
        fail($sformatf("lane %0d: group %0d PE bases %0d %0d, expected %0d %0d", lane, g,
                       out_packed.vbase[g], out_packed.bbase[g], vused, bused));
      end
      claim(claimed, usage);
      vused += usage.vpes;
      bused += usage.bpes;
      for (int e = 0; e < 64; e++) touch[e] |= usage.touch[e];
      lanes[lane].next++;
      groups_checked++;
    end
    if (vused > NUM_VPE || bused > NUM_BPE) fail($sformatf("lane %0d: PEs over-subscribed", lane));
    for (int e = 0; e < 64; e++) begin
      if (out_packed.touch[e] != touch[e]) begin
        fail($sformatf("lane %0d: touched element %0d is %0b, expected %0b", lane, e,
                       out_packed.touch[e], touch[e]));
        break;
      end
    end

    // The step stops only at a group that does not fit
    if (count < MAX_GROUPS && lanes[lane].next < lanes[lane].groups.size()) begin
      group_t after;
      after = lanes[lane].groups[lanes[lane].next];
      if (after.kind != 8 && fits_with(usage_of(after, order, lanes[lane].map), claimed, vused, bused)) begin
        fail($sformatf("lane %0d N=%0d: step stopped before group %0d, which fits", lane, order,
                       lanes[lane].next));
      end
    end

    // End of groups and pivot choices
    if (lanes[lane].next >= lanes[lane].groups.size()) begin
      if (!out_packed.done || out_gen.seg != SEG_DONE) fail($sformatf("lane %0d: end not flagged", lane));
      lanes[lane].busy = 0;
      jobs_done++;
    end else if (lanes[lane].groups[lanes[lane].next].kind == 8) begin
      int position;
      int from;
      int held;
      position = lanes[lane].groups[lanes[lane].next].k;
      if (!out_packed.decide || out_gen.seg != SEG_DECIDE || int'(out_gen.k) != position) begin
        fail($sformatf("lane %0d: pivot choice %0d not flagged", lane, position));
      end
      // Choose any remaining column, as the pivot unit might
      from = $urandom_range(order - 1, position);
      held = lanes[lane].map[position];
      lanes[lane].map[position] = lanes[lane].map[from];
      lanes[lane].map[from] = held;
      lanes[lane].next++;
      lanes[lane].choices++;
      choices_made++;
      lanes[lane].gen = gen_resume(out_gen);
    end else begin
      if (out_packed.done || out_packed.decide) fail($sformatf("lane %0d: early end or choice", lane));
      lanes[lane].gen = out_gen;
    end
  endtask

  // Feed the packer from every lane that is not in flight
  initial begin
    int queue_order [$];
    int queue_mode [$];
    int lane_ptr;
    in_valid = 1'b0;
    for (int l = 0; l < LANES; l++) lanes[l].busy = 0;
    for (int n = ORDER_MIN; n <= ORDER_MAX; n++) begin
      for (int j = 0; j < JOBS_PER_ORDER; j++) begin
        queue_order.push_back(n);
        queue_mode.push_back(j % 2);
      end
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    $display("um_seq_pack_tb: %0d jobs of orders %0d to %0d, QRD and sorted QRD, random maps",
             queue_order.size(), ORDER_MIN, ORDER_MAX);
    lane_ptr = 0;
    while (queue_order.size() > 0 || lanes[0].busy || lanes[1].busy || lanes[2].busy
           || lanes[3].busy || lanes[4].busy || lanes[5].busy || lanes[6].busy || lanes[7].busy) begin
      int chosen;
      @(negedge clk);
      chosen = -1;
      for (int i = 0; i < LANES; i++) begin
        int l;
        l = (lane_ptr + i) % LANES;
        if (!lanes[l].busy && queue_order.size() > 0) begin
          start_job(l, queue_order.pop_front(), queue_mode.pop_front());
        end
        if (chosen < 0 && lanes[l].busy && !lanes[l].waiting && $urandom_range(3) != 0) chosen = l;
      end
      lane_ptr = (lane_ptr + 1) % LANES;
      in_valid = (chosen >= 0);
      if (chosen >= 0) begin
        lanes[chosen].waiting = 1;
        in_ctx = CTX_W'(chosen);
        in_gen = lanes[chosen].gen;
        for (int j = 0; j < 8; j++) in_map[j] = 3'(lanes[chosen].map[j]);
        in_order = 4'(lanes[chosen].order);
        in_wide = (lanes[chosen].order > 4);
      end else begin
        in_ctx = 'x;
        in_gen = 'x;
        in_map = 'x;
        in_order = 'x;
        in_wide = 'x;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (10) @(posedge clk);

    // EVD jobs of every order, one pack at a time
    $display("um_seq_pack_tb: EVD jobs of orders %0d to %0d, %0d windows each", ORDER_MIN,
             ORDER_MAX, EVD_WINDOWS);
    evd_phase = 1;
    for (int n = ORDER_MIN; n <= ORDER_MAX; n++) begin
      for (int shift = 0; shift < 2; shift++) begin
        evd_order = n;
        evd_windows = 0;
        evd_gen = gen_start(MODE_EVD, 1'b0, shift[0]);
        evd_busy = 1;
        while (evd_busy) begin
          @(negedge clk);
          in_valid = 1'b1;
          in_ctx = '0;
          in_gen = evd_gen;
          in_map = map_identity();
          in_order = 4'(n);
          in_wide = (n > 4);
          evd_waiting = 1;
          @(negedge clk);
          in_valid = 1'b0;
          wait (!evd_waiting);
        end
      end
    end
    $display("um_seq_pack_tb: %0d EVD steps, %0d using the direction store, %0d stopped by a direction bank or entry alone",
             evd_steps, evd_dir_steps, evd_dir_stops);
    if (evd_dir_steps == 0) fail("no EVD step used the direction store");
    check_fit_rule();
    $display("um_seq_pack_tb: %0d jobs, %0d steps and %0d groups checked, %0d steps of four groups, %0d pivot choices",
             jobs_done, steps_checked, groups_checked, full_steps, choices_made);
    if (jobs_done != (ORDER_MAX - ORDER_MIN + 1) * JOBS_PER_ORDER) fail("jobs left unfinished");
    if (full_steps == 0) fail("no step took four groups");
    if (errors == 0) $display("um_seq_pack_tb: PASS");
    else $display("um_seq_pack_tb: FAIL, %0d errors", errors);
    $finish;
  end

  // Check every packed step
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG) begin
        $error("um_seq_pack_tb: watchdog after %0d cycles", cycle);
        $finish;
      end
      if (out_valid && evd_phase) begin
        if (!evd_waiting) fail("EVD step that was not asked for");
        check_evd_step();
        evd_waiting <= 0;
      end else if (out_valid) begin
        int lane;
        lane = int'(out_ctx);
        if (lane >= LANES || !lanes[lane].waiting) begin
          fail($sformatf("packed step for lane %0d that asked for none", lane));
        end else begin
          check_step(lane);
          lanes[lane].waiting = 0;
        end
      end
    end
  end

endmodule
