// Decision unit bench signals and results

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT connections shared by the decision units
  um_glob_cfg_t  glob_cfg;
  logic          start_valid;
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

  // Lanes in the order of this cycle
  int     busy_now;
  int     order_list[LANES];

  task automatic fail(string text);
    errors++;
    if (errors <= 20) begin
      $error("%s: cycle %0d: %s", TB_NAME, cycle, text);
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
