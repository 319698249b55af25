// GMD decisions

module um_gmd
  import um_pkg::*;
  import um_step_pkg::*;
  import um_gmd_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input um_glob_cfg_t glob_cfg_i,

    // Context starts
    input logic          start_valid_i,
    input logic          start_ready_i,
    input um_ctx_start_t start_i,

    // Written steps
    input um_wb_data_t wb_data_i,

    // Requests and answers
    input  logic        req_valid_i,
    input  um_dec_req_t req_i,
    output logic        rsp_valid_o,
    output um_dec_rsp_t rsp_o
);

  `include "um_assert.svh"

  localparam int unsigned KEY_W = FLT_W - 1;
  localparam int unsigned KEY_HALF_W = KEY_W / 2;
  localparam int unsigned LEVEL_W = 12;
  localparam int unsigned RANK_STAGES = 2 * ORDER_MAX - 1;

  typedef logic [NUM_CTX-1:0] ctx_vec_t;
  typedef logic [SCALAR_BANKS-1:0] bank_vec_t;

  // Signed order of two internal floats
  function automatic logic float_greater(um_flt_t a, um_flt_t b);
    logic             zero_a;
    logic             zero_b;
    logic             neg_a;
    logic             neg_b;
    logic [KEY_W-1:0] mag_a;
    logic [KEY_W-1:0] mag_b;
    logic             less;
    logic             equal;
    zero_a = (a.exponent == '0);
    zero_b = (b.exponent == '0);
    neg_a = a.sign && !zero_a;
    neg_b = b.sign && !zero_b;
    mag_a = zero_a ? '0 : {a.exponent, a.fraction};
    mag_b = zero_b ? '0 : {b.exponent, b.fraction};

    // Compare the halves apart to shorten the chain
    less = (mag_a[KEY_W-1:KEY_HALF_W] < mag_b[KEY_W-1:KEY_HALF_W]) ||
        ((mag_a[KEY_W-1:KEY_HALF_W] == mag_b[KEY_W-1:KEY_HALF_W]) &&
         (mag_a[KEY_HALF_W-1:0] < mag_b[KEY_HALF_W-1:0]));
    equal = mag_a == mag_b;
    case ({
      neg_a, neg_b
    })
      2'b00:   return !less && !equal;
      2'b01:   return 1'b1;
      2'b10:   return 1'b0;
      default: return less;
    endcase
  endfunction

  // A start drops the answer of the context's previous job
  function automatic logic killed(logic valid, um_ctx_id_t ctx, logic start, um_ctx_id_t start_at);
    return valid && start && start_at == ctx;
  endfunction

  // Per-context state
  ctx_vec_t                    known;
  ctx_vec_t                    asked;
  ctx_vec_t                    waiting;
  um_gmd_stage_e               stage_q     [NUM_CTX];
  um_order_t                   order_q     [NUM_CTX];
  logic          [NUM_CTX-1:0] odd_q;
  um_gmd_round_t               round_q     [NUM_CTX];
  um_gmd_nodes_t               active_q    [NUM_CTX];
  um_gmd_nodes_t               last_q      [NUM_CTX];
  um_gmd_nodes_t               settled_q   [NUM_CTX];
  ctx_vec_t                    test_due_q;
  ctx_vec_t                    tested_q;
  ctx_vec_t                    deficient_q;
  bank_vec_t                   g_wait_q    [NUM_CTX];
  um_gmd_slots_t               s1_wait_q   [NUM_CTX];
  um_gmd_slots_t               s2_wait_q   [NUM_CTX];
  um_gmd_nodes_t               t0_wait_q   [NUM_CTX];
  um_gmd_nodes_t               v_wait_q    [NUM_CTX];

  logic                        start_valid;
  um_ctx_id_t                  start_ctx;

  // Take the accepted starts
  assign start_valid = start_valid_i && start_ready_i;
  assign start_ctx   = start_i.ctx;

  // Tag each scalar write with its source, none where the bank is not written
  um_gmd_snoop_t snoop;

  always_comb begin
    snoop.valid = wb_data_i.valid;
    snoop.ctx   = wb_data_i.ctx;
    snoop.value = wb_data_i.value;
    for (int unsigned k = 0; k < SCALAR_BANKS; k++) begin
      snoop.scalar[k].src  = wb_data_i.scalar[k].en ? wb_data_i.scalar[k].tag : GMD_SRC_NONE;
      snoop.scalar[k].hi   = wb_data_i.scalar[k].hi;
      snoop.scalar[k].data = wb_data_i.scalar[k].data;
    end
  end

  // Track the writes
  // The copies are read in every cycle, so that the pick drives only their
  // address. Their data is used only after a pick.
  logic                               pick;
  um_ctx_id_t                         pick_ctx;
  um_flt_t         [SCALAR_BANKS-1:0] node_word;
  um_flt_t         [   GMD_SLOTS-1:0] s1_word;
  um_flt_t         [   GMD_SLOTS-1:0] s2_word;
  um_gmd_super_t                      super_re;
  um_gmd_super_t                      super_im;
  logic                               super_valid;
  um_ctx_id_t                         super_ctx;
  logic                               copied_valid;
  um_gmd_copied_t                     copied;
  logic                               settled_valid;
  um_gmd_settled_t                    settled;

  um_gmd_track u_track (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_valid_i  (start_valid),
      .start_ctx_i    (start_ctx),
      .start_wide_i   (start_i.order > um_order_t'(4)),
      .snoop_i        (snoop),
      .rd_en_i        (1'b1),
      .rd_ctx_i       (pick_ctx),
      .node_word_o    (node_word),
      .s1_word_o      (s1_word),
      .s2_word_o      (s2_word),
      .super_re_o     (super_re),
      .super_im_o     (super_im),
      .copied_valid_o (copied_valid),
      .copied_o       (copied),
      .settled_valid_o(settled_valid),
      .settled_o      (settled),
      .super_valid_o  (super_valid),
      .super_ctx_o    (super_ctx)
  );

  // Pick a rank test, else a waiting context whose writes have all arrived
  // The rank test runs once G_0 to G_(N-1) have arrived, well before EQT
  // overwrites their copies with t0, and round 1 is planned only after it.
  typedef struct packed {
    logic       found;
    um_ctx_id_t ctx;
  } first_t;

  // Lowest set context, by a tree of pairs
  // A loop that lets the last hit win chains all contexts in one path, which
  // feeds the copy reads in the same cycle.
  function automatic first_t lowest(ctx_vec_t vec);
    first_t level[NUM_CTX];
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      level[x] = '{found: vec[x], ctx: CTX_W'(x)};
    end
    for (int unsigned width = NUM_CTX / 2; width >= 1; width /= 2) begin
      for (int unsigned x = 0; x < width; x++) begin
        level[x] = level[2*x].found ? level[2*x] : level[2*x+1];
      end
    end
    return level[0];
  endfunction

  ctx_vec_t ready;
  ctx_vec_t test_ready;
  logic     pick_test;
  first_t   ready_first;
  first_t   test_first;

  always_comb begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      ready[x] = waiting[x] && (stage_q[x] == GMD_AT_RANK ||
          ((stage_q[x] != GMD_AT_FIRST || tested_q[x]) && g_wait_q[x] == '0 &&
           s1_wait_q[x] == '0 && s2_wait_q[x] == '0 && t0_wait_q[x] == '0 && v_wait_q[x] == '0));
      test_ready[x] = test_due_q[x] && g_wait_q[x] == '0;
    end
    ready_first = lowest(ready);
    test_first  = lowest(test_ready);
    pick        = ready_first.found || test_first.found;
    pick_test   = test_first.found;
    pick_ctx    = test_first.found ? test_first.ctx : ready_first.ctx;
  end

  // Read the context state
  typedef struct packed {
    um_ctx_id_t    ctx;
    logic          test;
    logic          deficient;
    um_gmd_stage_e stage;
    um_order_t     order;
    logic          odd;
    um_gmd_round_t round;
    um_gmd_nodes_t active;
    um_gmd_nodes_t settled;
  } view_t;

  view_t view_q;
  logic  view_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_valid_q <= 1'b0;
    end else begin
      view_valid_q <= pick && !killed(pick, pick_ctx, start_valid, start_ctx);
    end
  end

  always_ff @(posedge clk_i) begin
    view_q.ctx       <= pick_ctx;
    view_q.test      <= pick_test;
    view_q.deficient <= deficient_q[pick_ctx];
    view_q.stage     <= stage_q[pick_ctx];
    view_q.order     <= order_q[pick_ctx];
    view_q.odd       <= odd_q[pick_ctx];
    view_q.round     <= round_q[pick_ctx];
    view_q.active    <= active_q[pick_ctx];
    view_q.settled   <= settled_q[pick_ctx];
  end

  // Exponents of B for the rank test
  typedef struct packed {
    logic                                zero;
    logic [ORDER_MAX-1:0][FLT_EXP_W-1:0] diag;
    um_gmd_super_t                       upper;
    logic [ORDER_MAX-1:0]                present;
  } rank_in_t;

  // Compare t0 with s1 and s2, choose the targets, and take the exponents of B
  typedef struct packed {
    view_t                    view;
    um_gmd_nodes_t            next_set;
    logic                     finished;
    logic                     capped;
    logic [DEC_PAYLOAD_W-1:0] payload;
    rank_in_t                 rank;
  } plan_t;

  // Compare both candidates for t0, the node of either parity
  // The parity is taken after the compares and kept apart from them, because
  // it fans out to the whole word ahead of them.
  (* keep *)logic [GMD_SLOTS-1:0] above_odd;
  (* keep *)logic [GMD_SLOTS-1:0] above_even;
  (* keep *)logic [GMD_SLOTS-1:0] below_odd;
  (* keep *)logic [GMD_SLOTS-1:0] below_even;

  for (genvar j = 0; j < GMD_SLOTS; j++) begin : g_compare
    localparam int unsigned EVEN_BANK = (2 * j + 2) % 8;
    um_flt_t even_word;

    assign even_word     = (j < GMD_SLOTS - 1) ? node_word[EVEN_BANK] : '0;
    assign above_odd[j]  = float_greater(node_word[2*j+1], s1_word[j]);
    assign above_even[j] = float_greater(even_word, s1_word[j]);
    assign below_odd[j]  = float_greater(s2_word[j], node_word[2*j+1]);
    assign below_even[j] = float_greater(s2_word[j], even_word);
  end

  plan_t                            plan;
  plan_t                            plan_q;
  logic                             plan_valid_q;
  um_gmd_nodes_t                    nodes;
  logic                             above;
  logic                             below;
  logic                             member;

  always_comb begin
    nodes = order_nodes(view_q.order);
    plan.view = view_q;
    plan.next_set = parity_nodes(view_q.odd) & nodes & ~view_q.settled;
    plan.finished = (nodes & ~view_q.settled) == '0;
    plan.capped = 6'(view_q.round) == 6'({view_q.order, 1'b0});
    plan.payload = '0;
    plan.payload[GMD_SET_LSB+:ORDER_MAX] = view_q.active;
    for (int unsigned j = 0; j < GMD_SLOTS; j++) begin
      member = view_q.active[view_q.odd?2*j+1 : (2*j+2)%8];
      above  = view_q.odd ? above_odd[j] : above_even[j];
      below  = view_q.odd ? below_odd[j] : below_even[j];
      if (member) begin
        if (above) begin
          plan.payload[GMD_TARGET_LSB+2*j+:2] = GMD_T0;
        end else if (below) begin
          plan.payload[GMD_TARGET_LSB+2*j+:2] = GMD_T1;
        end else begin
          plan.payload[GMD_TARGET_LSB+2*j+:2] = GMD_T4;
        end
      end
    end

    // Take D_k from G_k in entry 8 + (k + 1 mod 8), and E_k, zero beyond the order
    plan.rank.zero = 1'b0;
    for (int unsigned k = 0; k < ORDER_MAX; k++) begin
      plan.rank.present[k] = k < 32'(view_q.order);
      plan.rank.diag[k] = plan.rank.present[k] ? node_word[(k+1)%SCALAR_BANKS].exponent : '0;
      plan.rank.zero = plan.rank.zero || (plan.rank.present[k] && plan.rank.diag[k] == '0);
    end
    for (int unsigned k = 0; k < ORDER_MAX - 1; k++) begin
      plan.rank.upper[k] = (k + 1 >= 32'(view_q.order)) ? '0 :
          (super_im[k] > super_re[k]) ? super_im[k] : super_re[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_valid_q <= 1'b0;
    end else begin
      plan_valid_q <= view_valid_q && !killed(view_valid_q, view_q.ctx, start_valid, start_ctx);
    end
  end

  always_ff @(posedge clk_i) begin
    plan_q <= plan;
  end

  // Run the rank test
  // One add or compare per stage. Stage 2k - 1 forms E_(k-1) - L_(k-1) and
  // the running minimum S, stage 2k forms L_k, and the last stage compares
  // with M - p. M is taken by a tree of maxima over the first stages. Steps
  // beyond the order keep L, so they change neither S nor the outcome.
  typedef struct packed {
    um_ctx_id_t                          ctx;
    logic                                zero;
    logic [ORDER_MAX-1:0][FLT_EXP_W-1:0] diag;
    um_gmd_super_t                       upper;
    logic [ORDER_MAX-1:0]                present;
    logic [ORDER_MAX-1:0][FLT_EXP_W-1:0] top;
    logic signed [LEVEL_W-1:0]           level;
    logic signed [LEVEL_W-1:0]           excess;
    logic signed [LEVEL_W-1:0]           least;
    logic signed [LEVEL_W-1:0]           bound;
    logic                                low;
  } rank_t;

  function automatic logic [FLT_EXP_W-1:0] larger(logic [FLT_EXP_W-1:0] a,
                                                  logic [FLT_EXP_W-1:0] b);
    return (b > a) ? b : a;
  endfunction

  function automatic logic signed [LEVEL_W-1:0] smaller(logic signed [LEVEL_W-1:0] a,
                                                        logic signed [LEVEL_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  rank_t                 rank        [RANK_STAGES];
  rank_t                 rank_q      [1:RANK_STAGES];
  logic  [RANK_STAGES:1] rank_valid_q;
  logic                  test_now;

  assign test_now = plan_valid_q && plan_q.view.test;

  always_comb begin
    rank[0] = '0;
    rank[0].ctx = plan_q.view.ctx;
    rank[0].zero = plan_q.rank.zero;
    rank[0].diag = plan_q.rank.diag;
    rank[0].upper = plan_q.rank.upper;
    rank[0].present = plan_q.rank.present;
    rank[0].level = LEVEL_W'(plan_q.rank.diag[0]);

    // Take the maxima of the first level
    for (int unsigned j = 0; j < ORDER_MAX - 1; j++) begin
      rank[0].top[j] = larger(plan_q.rank.diag[j], plan_q.rank.upper[j]);
    end
    rank[0].top[ORDER_MAX-1] = plan_q.rank.diag[ORDER_MAX-1];

    for (int unsigned stage = 1; stage < RANK_STAGES; stage++) begin
      rank[stage] = rank_q[stage];
    end
  end

  // Advance the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_valid_q <= '0;
    end else begin
      rank_valid_q[1] <= test_now && !killed(test_now, plan_q.view.ctx, start_valid, start_ctx);
      for (int unsigned stage = 2; stage <= RANK_STAGES; stage++) begin
        rank_valid_q[stage] <= rank_valid_q[stage-1] && !killed(
            rank_valid_q[stage-1], rank_q[stage-1].ctx, start_valid, start_ctx
        );
      end
    end
  end

  for (genvar stage = 1; stage <= RANK_STAGES; stage++) begin : g_rank
    localparam int unsigned K = (stage + 1) / 2;
    localparam int unsigned DIAG_AT = (K < ORDER_MAX) ? K : 0;
    localparam int unsigned UPPER_AT = (K < ORDER_MAX) ? K - 1 : 0;
    localparam int unsigned JOINS = (stage <= 3) ? (ORDER_MAX >> stage) : 1;
    rank_t prior;
    rank_t next;

    assign prior = rank[stage-1];

    always_comb begin
      next = prior;

      // Join the maxima, then subtract p
      if (stage <= 3) begin
        for (int unsigned j = 0; j < JOINS; j++) begin
          next.top[j] = larger(prior.top[2*j], prior.top[2*j+1]);
        end
      end
      if (stage == 4) begin
        next.bound = LEVEL_W'(prior.top[0]) - LEVEL_W'(glob_cfg_i.rank_shift);
      end

      // Form E_(k-1) - L_(k-1) and fold L_(k-1) into S
      if (stage % 2 == 1 && stage < RANK_STAGES) begin
        next.excess = LEVEL_W'(prior.upper[UPPER_AT]) - prior.level;
        next.least  = (stage == 1) ? prior.level : smaller(prior.least, prior.level);
      end

      // Form L_k = D_k - max(0, E_(k-1) - L_(k-1))
      if (stage % 2 == 0 && prior.present[DIAG_AT]) begin
        next.level = LEVEL_W'(prior.diag[DIAG_AT]) - (prior.excess[LEVEL_W-1] ? '0 : prior.excess);
      end

      // Compare S, with L_(N-1) folded in, against M - p
      if (stage == RANK_STAGES) begin
        next.low = prior.zero || prior.least < prior.bound || prior.level < prior.bound;
      end
    end

    always_ff @(posedge clk_i) begin
      rank_q[stage] <= next;
    end
  end

  // Take the outcome
  // The state updates below take the rank test, the answer and the copied
  // writes without the start's kill, because a start of the same context
  // overrides them there. This keeps the start off their long paths.
  logic       tested;
  um_ctx_id_t tested_ctx;
  logic       rank_low;

  assign tested = rank_valid_q[RANK_STAGES];
  assign tested_ctx = rank_q[RANK_STAGES].ctx;
  assign rank_low = rank_q[RANK_STAGES].low;

  // Answer
  logic          planned;
  logic          answer;
  um_ctx_id_t    answer_ctx;
  um_gmd_stage_e answer_stage;
  logic          deficient;
  logic          ending;
  um_dec_rsp_t   rsp;

  assign planned = plan_valid_q && !plan_q.view.test;
  assign answer = planned && !killed(planned, plan_q.view.ctx, start_valid, start_ctx);
  assign answer_ctx = plan_q.view.ctx;
  assign answer_stage = plan_q.view.stage;
  assign deficient = answer_stage == GMD_AT_FIRST && plan_q.view.deficient;
  assign ending = !deficient && (plan_q.finished || plan_q.capped);

  always_comb begin
    rsp = '0;
    rsp.ctx = answer_ctx;
    rsp.iterations = um_iter_t'(plan_q.view.round);
    case (answer_stage)
      GMD_AT_RANK: ;
      GMD_AT_START: begin
        rsp.payload[GMD_SET_LSB+:ORDER_MAX] = plan_q.next_set;
      end
      default: begin
        rsp.fallback = deficient;
        rsp.flags[FLAG_RANK_FALLBACK] = deficient;
        rsp.done = ending;
        rsp.flags[FLAG_ROUND_CAP] = ending && !plan_q.finished;
        rsp.payload = (ending || deficient) ? '0 : plan_q.payload;
      end
    endcase
  end

  // Answer and update the context state
  logic          take_req;
  logic          answer_end;
  um_gmd_nodes_t first_set  [NUM_CTX];

  assign take_req = req_valid_i && (req_i.point == DEC_RANK || req_i.point == DEC_ROUND);
  assign answer_end = deficient ||
      (answer_stage != GMD_AT_START && answer_stage != GMD_AT_RANK && ending);

  um_dec_port u_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_valid_i (start_valid),
      .start_ctx_i   (start_ctx),
      .start_own_i   (start_i.mode == MODE_GMD),
      .req_valid_i   (take_req),
      .req_ctx_i     (req_i.ctx),
      .pick_valid_i  (pick && !pick_test),
      .pick_ctx_i    (pick_ctx),
      .answer_valid_i(planned),
      .answer_ctx_i  (answer_ctx),
      .answer_end_i  (answer_end),
      .rsp_valid_i   (answer),
      .rsp_i         (rsp),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_o         (rsp_o),
      .known_o       (known),
      .asked_o       (asked),
      .waiting_o     (waiting)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_due_q  <= '0;
      tested_q    <= '0;
      deficient_q <= '0;
    end else begin
      for (int unsigned x = 0; x < NUM_CTX; x++) begin
        if (start_valid && start_ctx == CTX_W'(x)) begin
          test_due_q[x]  <= start_i.mode == MODE_GMD;
          tested_q[x]    <= 1'b0;
          deficient_q[x] <= 1'b0;
        end else begin
          if (pick && pick_test && pick_ctx == CTX_W'(x)) begin
            test_due_q[x] <= 1'b0;
          end
          if (tested && tested_ctx == CTX_W'(x)) begin
            tested_q[x]    <= 1'b1;
            deficient_q[x] <= rank_low;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      first_set[x] = parity_nodes(1'b1) & order_nodes(order_q[x]);
    end
  end

  // Start a context and track its round
  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      if (start_valid && start_ctx == CTX_W'(x)) begin
        stage_q[x]   <= GMD_AT_RANK;
        order_q[x]   <= start_i.order;
        odd_q[x]     <= 1'b1;
        round_q[x]   <= '0;
        settled_q[x] <= '0;
        for (int unsigned b = 0; b < SCALAR_BANKS; b++) begin
          g_wait_q[x][b] <= ((b + SCALAR_BANKS - 1) % SCALAR_BANKS) < 32'(start_i.order);
        end
      end else begin
        if (copied_valid && copied.ctx == CTX_W'(x)) begin
          g_wait_q[x] <= g_wait_q[x] & ~copied.g;
        end
        if (settled_valid && settled.ctx == CTX_W'(x)) begin
          for (int unsigned b = 1; b < SCALAR_BANKS; b++) begin
            if (settled.v[b]) begin
              settled_q[x][b] <= settled.settled[b];
            end
          end
        end

        // Advance the stage
        // The rank point is answered at once, and the outcome of the rank
        // test comes with the plan of round 1.
        if (planned && answer_ctx == CTX_W'(x)) begin
          case (answer_stage)
            GMD_AT_RANK:  stage_q[x] <= GMD_AT_FIRST;
            GMD_AT_START: stage_q[x] <= GMD_AT_ROUND;
            default: begin
              stage_q[x] <= GMD_AT_START;
              odd_q[x]   <= !odd_q[x];
              if (active_q[x] != '0) begin
                round_q[x] <= round_q[x] + 1'b1;
              end
            end
          endcase
        end
      end
    end
  end

  // Plan the next round and wait for its writes
  // A start leaves the node sets and these waits as the previous job left
  // them, because the rank answer sets them all and the rank point does not
  // wait on them. This keeps the start decode off most of the state.
  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      if (copied_valid && copied.ctx == CTX_W'(x)) begin
        s1_wait_q[x] <= s1_wait_q[x] & ~copied.s1;
        s2_wait_q[x] <= s2_wait_q[x] & ~copied.s2;
        t0_wait_q[x] <= t0_wait_q[x] & ~copied.t0;
      end
      if (settled_valid && settled.ctx == CTX_W'(x)) begin
        v_wait_q[x] <= v_wait_q[x] & ~settled.v;
      end
      if (planned && answer_ctx == CTX_W'(x)) begin
        case (answer_stage)
          GMD_AT_RANK: begin
            active_q[x]  <= first_set[x];
            s1_wait_q[x] <= node_slots(first_set[x]);
            s2_wait_q[x] <= node_slots(first_set[x]);
            t0_wait_q[x] <= first_set[x];
            v_wait_q[x]  <= '0;
          end
          GMD_AT_START: begin
            active_q[x]  <= plan_q.next_set;
            s1_wait_q[x] <= node_slots(plan_q.next_set);
            s2_wait_q[x] <= node_slots(plan_q.next_set);
            t0_wait_q[x] <= plan_q.next_set;
            v_wait_q[x]  <= last_q[x];
          end
          default: begin
            last_q[x] <= active_q[x];
          end
        endcase
      end
    end
  end

  // Handshakes
  logic unused_inputs;
  assign unused_inputs = ^{req_i.mode, req_i.order, req_i.k, req_i.pair, req_i.round, start_i,
                           wb_data_i.kind, wb_data_i.decide, glob_cfg_i.herm_shift,
                           glob_cfg_i.defl_shift, rank_q[RANK_STAGES]};

  `UM_ASSERT(gmd_req_mode, take_req |-> req_i.mode == MODE_GMD)
  `UM_ASSERT(gmd_req_point,
             take_req |-> (req_i.point == DEC_RANK) == (stage_q[req_i.ctx] == GMD_AT_RANK))
  `UM_ASSERT(gmd_test_once, pick && pick_test |-> !tested_q[pick_ctx])

  // The rank test ends before the plan of round 1 is asked for
  `UM_ASSERT(gmd_test_before_round,
             take_req && stage_q[req_i.ctx] == GMD_AT_FIRST |-> tested_q[req_i.ctx])

  // Copied writes of a context that does not start in this cycle
  logic copied_live;

  assign copied_live = copied_valid && !killed(copied_valid, copied.ctx, start_valid, start_ctx);

  // Nothing the context waits for arrives once it is ready or picked
  // Round 1 does not wait for its V_k, because EQT(1) reads m after the
  // last GMP level has written it, so its t0 comes a whole step after them.
  // This check covers that order too.
  `UM_ASSERT(
      gmd_no_late_copy,
      copied_live |-> !asked[copied.ctx] || stage_q[copied.ctx] == GMD_AT_RANK || (waiting[copied.ctx] && !ready[copied.ctx]))

  // No t0 overwrites a G copy before the rank test has read it
  `UM_ASSERT(
      gmd_test_before_t0,
      copied_live && copied.t0 != '0 |-> !test_due_q[copied.ctx] || (pick && pick_test && pick_ctx == copied.ctx))

  // Every superdiagonal element is final once the last G_k has been copied
  logic super_live;

  assign super_live = super_valid && !killed(super_valid, super_ctx, start_valid, start_ctx);

  `UM_ASSERT(gmd_super_before_test,
             super_live && test_due_q[super_ctx] |-> g_wait_q[super_ctx] != '0)
  `UM_ASSERT(
      gmd_no_late_settle,
      settled_valid |-> !asked[settled.ctx] || stage_q[settled.ctx] == GMD_AT_RANK || (waiting[settled.ctx] && !ready[settled.ctx]))

  // Round count never passes 2N
  for (genvar x = 0; x < NUM_CTX; x++) begin : g_round_bound
    `UM_ASSERT(gmd_round_cap, known[x] |-> 6'(round_q[x]) <= 6'({order_q[x], 1'b0}))
  end

endmodule
