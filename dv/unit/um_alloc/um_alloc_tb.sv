// Context allocator testbench

module um_alloc_tb;
  import um_pkg::*;

  localparam int unsigned NUM_GROUPS = NUM_QUARTERS / 4;
  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic        clk;
  logic        rst_n;
  logic        claim_valid;
  logic        claim_ready;
  logic        claim_large;
  um_ctx_id_t  claim_ctx;
  um_quarter_t claim_quarter;
  logic        free_valid;
  um_ctx_id_t  free_ctx;
  logic [NUM_CTX-1:0]      ctx_held;
  logic [NUM_QUARTERS-1:0] quarter_held;

  um_alloc dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .claim_valid_i   (claim_valid),
    .claim_ready_o   (claim_ready),
    .claim_large_i   (claim_large),
    .claim_ctx_o     (claim_ctx),
    .claim_quarter_o (claim_quarter),
    .free_valid_i    (free_valid),
    .free_ctx_i      (free_ctx)
  );

  // Occupancy is read from inside the allocator
  assign ctx_held = dut.ctx_held_q;
  assign quarter_held = dut.quarter_held_q;

  // Reference state
  bit          model_held [NUM_CTX];
  bit          model_large [NUM_CTX];
  int unsigned model_base [NUM_CTX];
  int          model_owner [NUM_QUARTERS];
  longint      model_claim_seq [NUM_CTX];

  // Claims in staging order
  bit          queue_large [QUEUE_DEPTH];
  longint      queue_seq [QUEUE_DEPTH];
  int unsigned queue_head;
  int unsigned queue_count;
  longint      next_seq;
  longint      expected_seq;

  // Statistics
  int unsigned errors;
  longint      cycle;
  longint      claims;
  longint      frees;
  longint      dropped;
  longint      wait_cycles;
  longint      max_wait;
  longint      space_cycles;

  int unsigned seed;
  bit          space_small_prev;
  bit          space_large_prev;
  bit          granted_prev;
  int unsigned phase_large_pct;
  int unsigned phase_free_pct;
  int unsigned phase_claim_pct;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "um_alloc_tb: watchdog after %0d cycles", cycle);
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("um_alloc_tb: cycle %0d: %s", cycle, text);
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < NUM_CTX; i++) begin
      model_held[i] = 1'b0;
      model_large[i] = 1'b0;
      model_base[i] = 0;
    end
    for (int q = 0; q < NUM_QUARTERS; q++) begin
      model_owner[q] = -1;
    end
    queue_head = 0;
    queue_count = 0;
    expected_seq = next_seq;
  endfunction

  function automatic int model_held_count();
    int count = 0;
    for (int i = 0; i < NUM_CTX; i++) begin
      count += int'(model_held[i]);
    end
    return count;
  endfunction

  // Space for the claim at the head of the queue
  function automatic bit model_space(bit is_large);
    bit id_free = 1'b0;
    bit room = 1'b0;
    for (int i = 0; i < NUM_CTX; i++) begin
      if (!model_held[i]) begin
        id_free = 1'b1;
      end
    end
    if (is_large) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (model_owner[4*g] < 0 && model_owner[4*g+1] < 0 &&
            model_owner[4*g+2] < 0 && model_owner[4*g+3] < 0) begin
          room = 1'b1;
        end
      end
    end else begin
      for (int q = 0; q < NUM_QUARTERS; q++) begin
        if (model_owner[q] < 0) begin
          room = 1'b1;
        end
      end
    end
    return id_free && room;
  endfunction

  function automatic void push_claim(bit is_large);
    int unsigned index = (queue_head + queue_count) % QUEUE_DEPTH;
    queue_large[index] = is_large;
    queue_seq[index] = next_seq;
    next_seq++;
    queue_count++;
  endfunction

  // Check a grant against the reference and record it
  function automatic void take_grant();
    bit          is_large = queue_large[queue_head];
    int unsigned ctx = int'(claim_ctx);
    int unsigned base = int'(claim_quarter);
    int unsigned span = is_large ? 4 : 1;

    if (queue_seq[queue_head] != expected_seq) begin
      fail($sformatf("claim %0d granted out of order, expected %0d",
                     queue_seq[queue_head], expected_seq));
    end
    if (model_held[ctx]) begin
      fail($sformatf("context %0d granted while held", ctx));
    end
    if (is_large && base % 4 != 0) begin
      fail($sformatf("large claim at unaligned quarter %0d", base));
    end
    for (int k = 0; k < span; k++) begin
      if (model_owner[base + k] >= 0) begin
        fail($sformatf("quarter %0d granted to %0d while held by %0d",
                       base + k, ctx, model_owner[base + k]));
      end
      model_owner[base + k] = ctx;
    end
    model_held[ctx] = 1'b1;
    model_large[ctx] = is_large;
    model_base[ctx] = base;
    model_claim_seq[ctx] = queue_seq[queue_head];
    expected_seq = queue_seq[queue_head] + 1;
    queue_head = (queue_head + 1) % QUEUE_DEPTH;
    queue_count--;
    claims++;
  endfunction

  function automatic void take_free(int unsigned ctx);
    int unsigned span = model_large[ctx] ? 4 : 1;
    for (int k = 0; k < span; k++) begin
      model_owner[model_base[ctx] + k] = -1;
    end
    model_held[ctx] = 1'b0;
    frees++;
  endfunction

  // Compare the occupancy outputs with the reference
  function automatic void check_occupancy();
    for (int i = 0; i < NUM_CTX; i++) begin
      if (ctx_held[i] !== model_held[i]) begin
        fail($sformatf("context %0d held %b, expected %b", i, ctx_held[i], model_held[i]));
      end
    end
    for (int q = 0; q < NUM_QUARTERS; q++) begin
      if (quarter_held[q] !== (model_owner[q] >= 0)) begin
        fail($sformatf("quarter %0d held %b, expected %b", q, quarter_held[q],
                       model_owner[q] >= 0));
      end
    end
  endfunction

  function automatic int pick_held();
    int count = model_held_count();
    int choice;
    if (count == 0) begin
      return -1;
    end
    choice = $urandom_range(count - 1);
    for (int i = 0; i < NUM_CTX; i++) begin
      if (model_held[i]) begin
        if (choice == 0) begin
          return i;
        end
        choice--;
      end
    end
    return -1;
  endfunction

  // Drive one cycle of random traffic
  task automatic run_cycle();
    int  victim;
    bit  space;
    bit  space_small;
    bit  space_large;
    bit  granted;

    @(negedge clk);
    if (queue_count < QUEUE_DEPTH && $urandom_range(99) < phase_claim_pct) begin
      push_claim($urandom_range(99) < phase_large_pct);
    end

    free_valid = 1'b0;
    free_ctx = '0;
    if ($urandom_range(99) < phase_free_pct) begin
      victim = pick_held();
      if (victim >= 0) begin
        free_valid = 1'b1;
        free_ctx = CTX_W'(victim);
      end
    end

    claim_valid = (queue_count != 0);
    claim_large = (queue_count != 0) ? queue_large[queue_head] : 1'b0;
    #1;

    check_occupancy();

    // The allocator decides on the previous cycle's occupancy and skips the
    // cycle after a grant, so a waiting claim is granted at most one cycle
    // after its space is free.
    space_small = model_space(1'b0);
    space_large = model_space(1'b1);
    granted = 1'b0;
    if (claim_valid) begin
      space = !granted_prev && (claim_large ? space_large_prev : space_small_prev);
      if (claim_ready !== space) begin
        fail($sformatf("ready %b with space %b for a %s claim", claim_ready, space,
                       claim_large ? "large" : "small"));
      end
      if (space) begin
        space_cycles++;
      end
      if (claim_ready === 1'b1) begin
        take_grant();
        granted = 1'b1;
      end else begin
        wait_cycles++;
      end
    end
    if (free_valid) begin
      take_free(int'(free_ctx));
    end
    space_small_prev = space_small;
    space_large_prev = space_large;
    granted_prev = granted;
  endtask

  // Track the longest wait of a claim at the head
  longint head_since;

  always @(posedge clk) begin
    if (!rst_n || !claim_valid) begin
      head_since <= cycle;
    end else if (claim_ready) begin
      if (cycle - head_since > max_wait) begin
        max_wait <= cycle - head_since;
      end
      head_since <= cycle + 1;
    end
  end

  task automatic run_phase(string name, int unsigned cycles, int unsigned claim_pct,
                           int unsigned large_pct, int unsigned free_pct);
    longint claims_before = claims;
    phase_claim_pct = claim_pct;
    phase_large_pct = large_pct;
    phase_free_pct = free_pct;
    for (int i = 0; i < cycles; i++) begin
      run_cycle();
    end
    $display("um_alloc_tb: phase %s: %0d cycles, %0d claims, %0d held, %0d waiting",
             name, cycles, claims - claims_before, model_held_count(), queue_count);
  endtask

  // Reset for some cycles, or with no cycles for 3 ns inside a low phase of the clock
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    if (cycles == 0) #1;
    rst_n = 1'b0;
    claim_valid = 1'b0;
    free_valid = 1'b0;
    if (cycles == 0) #3;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    dropped += model_held_count();
    model_reset();
    space_small_prev = model_space(1'b0);
    space_large_prev = model_space(1'b1);
    granted_prev = 1'b0;
  endtask

  // Release every context and check that the allocator empties
  task automatic drain();
    phase_claim_pct = 0;
    phase_free_pct = 100;
    while (queue_count != 0 || model_held_count() != 0) begin
      run_cycle();
    end
    @(negedge clk);
    free_valid = 1'b0;
    claim_valid = 1'b0;
    #1;
    check_occupancy();
  endtask

  initial begin
    // Take the simulator's seed unless one is given
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("um_alloc_tb: seed %0d", seed);
    end else begin
      $display("um_alloc_tb: seed from the simulator");
    end
    errors = 0;
    claims = 0;
    frees = 0;
    dropped = 0;
    wait_cycles = 0;
    max_wait = 0;
    space_cycles = 0;
    next_seq = 0;
    cycle = 0;
    rst_n = 1'b0;
    claim_valid = 1'b0;
    claim_large = 1'b0;
    free_valid = 1'b0;
    free_ctx = '0;
    model_reset();

    // Start from a random fill of both sizes
    apply_reset(3);
    run_phase("fill", 200, 90, 30, 0);
    run_phase("mixed", 20000, 50, 30, 40);
    run_phase("small", 5000, 80, 0, 50);
    run_phase("large", 5000, 60, 100, 30);

    // Fragment the memory with small contexts, then queue is_large claims
    run_phase("fragment", 3000, 90, 5, 20);
    run_phase("starve", 8000, 40, 50, 15);
    run_phase("scarce", 8000, 95, 40, 5);

    // Reset with contexts held and claims waiting
    run_phase("busy", 500, 60, 40, 20);
    $display("um_alloc_tb: reset with %0d held and %0d waiting", model_held_count(),
             queue_count);
    apply_reset(2);
    check_occupancy();
    run_phase("after-reset", 10000, 50, 40, 40);

    // Reset without a clock edge, with contexts held and claims waiting
    run_phase("busy-again", 500, 60, 40, 20);
    $display("um_alloc_tb: reset without a clock edge with %0d held and %0d waiting",
             model_held_count(), queue_count);
    apply_reset(0);
    check_occupancy();
    run_phase("after-edgeless-reset", 3000, 50, 40, 40);
    drain();

    $display("um_alloc_tb: %0d claims, %0d frees, %0d head-waiting cycles, longest wait %0d",
             claims, frees, wait_cycles, max_wait);
    if (claims != frees + dropped) begin
      fail($sformatf("%0d claims but %0d frees and %0d dropped by reset", claims, frees,
                     dropped));
    end
    if (errors == 0) begin
      $display("um_alloc_tb: 1 passed, 0 failed");
    end else begin
      $display("um_alloc_tb: 0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

endmodule
