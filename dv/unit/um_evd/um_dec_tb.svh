// Decision unit bench signals and results

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT connections shared by the decision units
  um_glob_cfg_t  glob_cfg;
  logic          start_valid;
  logic          start_ready;
  um_ctx_start_t start;
  logic          req_valid;
  um_dec_req_t   req;
  logic          rsp_valid;
  um_dec_rsp_t   rsp;

  // Cases
  logic [63:0] cases[MAX_WORDS];
  int          job_count;
  int          job_base[$];
  int          job_items[$];
  int          job_order[$];
  int          job_label[$];

  // Results
  bit     ctx_busy[NUM_CTX];
  longint cycle = 0;
  int     errors = 0;
  int     next_job = 0;
  int     phase_end = 0;
  int     jobs_done = 0;
  int     answers = 0;
  int     early_requests = 0;
  int     busy_peak = 0;
  bit     restarts_on = 1'b0;
  int     abandoned = 0;
  int     inside_restarts = 0;
  int     refused_starts = 0;
  int     lone_readies = 0;

  // Lanes and their order in this cycle
  lane_t  lanes[LANES];
  int     busy_now;
  int     order_list[LANES];

  task automatic fail(string text);
    errors++;
    if (errors <= 20) begin
      $error("%s: cycle %0d: %s", TB_NAME, cycle, text);
    end
  endtask

  // Take a context and present its start, whose fields the caller fills in
  function automatic void start_context(int ctx);
    ctx_busy[ctx] = 1'b1;
    start_valid = 1'b1;
    start_ready = 1'b1;
    start = '0;
    start.ctx = CTX_W'(ctx);
  endfunction

  // Offer a start with the ready low, or raise the ready alone, in some idle cycles
  // The start takes the context of the drawn lane where that lane is busy, and its
  // job must go on unharmed.
  function automatic void offer_refused_start();
    int lane;
    if (start_valid || $urandom_range(0, 3) != 0) return;
    lane = $urandom_range(0, LANES - 1);
    start = '0;
    start.ctx = lanes[lane].busy ? CTX_W'(lanes[lane].ctx) : CTX_W'($urandom_range(0, NUM_CTX - 1));
    start.mode = um_mode_e'($urandom_range(0, 3));
    start.order = um_order_t'($urandom_range(ORDER_MIN, ORDER_MAX));
    start.iter_cap = 7'($urandom_range(1, ITER_CAP_MAX));
    if ($urandom_range(0, 1) == 0) begin
      start_valid = 1'b1;
      refused_starts++;
    end else begin
      start_ready = 1'b1;
      lone_readies++;
    end
  endfunction

  task automatic report_refused();
    $display("%s: %0d starts refused, %0d cycles with the ready alone", TB_NAME, refused_starts,
             lone_readies);
    if (refused_starts == 0 || lone_readies == 0) fail("no start was refused");
  endtask

  // Run the jobs that share the setting of the first, from the next falling edge
  task automatic open_phase(int first, int setting[$], bit restarts);
    next_job = first;
    phase_end = run_end(setting, first);
    @(negedge clk);
    restarts_on = restarts;
  endtask

  task automatic report_result();
    if (errors == 0) begin
      $display("%s: PASS", TB_NAME);
    end else begin
      $error("%s: FAIL, %0d errors", TB_NAME, errors);
    end
  endtask

  // Read the cases, each job a header word and its items
  task automatic read_cases();
    int position;
    $readmemh(CASE_FILE, cases);
    job_count = int'(cases[0]);
    position  = 1;
    for (int j = 0; j < job_count; j++) begin
      job_order.push_back(int'(cases[position][3:0]));
      job_label.push_back(int'(cases[position][23:16]));
      job_items.push_back(int'(cases[position][47:32]));
      job_base.push_back(position + 1);
      read_settings(cases[position]);
      position += 1 + job_items[j] * ITEM_WORDS;
    end
    if (job_count == 0 || position > MAX_WORDS || $isunknown(cases[position-1])) begin
      $fatal(1, "%s: unreadable case file %s", TB_NAME, CASE_FILE);
    end
    $display("%s: read %0d jobs, %0d words from %s", TB_NAME, job_count, position, CASE_FILE);
  endtask

  // Move the busy lanes on in random order
  task automatic move_lanes();
    for (int l = 0; l < LANES; l++) order_list[l] = l;
    order_list.shuffle();
    busy_now = 0;
    for (int i = 0; i < LANES; i++) begin
      move_lane(order_list[i]);
      if (lane_busy(order_list[i])) busy_now++;
    end
    if (busy_now > busy_peak) busy_peak = busy_now;
  endtask

  function automatic bit lane_busy(int l);
    return lanes[l].busy;
  endfunction

  // Last free lane, or -1
  function automatic int free_lane();
    int lane;
    lane = -1;
    for (int l = 0; l < LANES; l++) begin
      if (!lanes[l].busy) lane = l;
    end
    return lane;
  endfunction

  // Last lane of this mode that asked in a context and has no answer yet, or -1
  function automatic int asking_lane(int ctx);
    int lane;
    lane = -1;
    for (int l = 0; l < LANES; l++) begin
      if (own_lane(l) && lanes[l].ctx == ctx && lanes[l].asked && !lanes[l].answered) lane = l;
    end
    return lane;
  endfunction

  // Drop the job of this mode that runs in a context picked inside the unit
  task automatic restart_picked(int picked);
    if (picked < 0) return;
    for (int l = 0; l < LANES; l++) begin
      if (own_lane(l) && lanes[l].ctx == picked) begin
        drop_job(l);
        inside_restarts++;
        return;
      end
    end
  endtask

  // End a lane after its last item or count down its gap, and tell whether it rests
  function automatic bit lane_rests(int l);
    if (lanes[l].item >= job_items[lanes[l].job]) begin
      lanes[l].busy = 1'b0;
      ctx_busy[lanes[l].ctx] = 1'b0;
      jobs_done++;
      return 1'b1;
    end
    if (lanes[l].gap > 0) begin
      lanes[l].gap--;
      return 1'b1;
    end
    return 1'b0;
  endfunction
