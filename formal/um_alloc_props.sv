// Context allocator properties

module um_alloc_watch
  import um_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [QUARTER_W-3:0] watch_group_i,

    input logic                      claim,
    input logic                      claim_valid_i,
    input logic                      claim_ready_o,
    input logic                      claim_large_i,
    input um_ctx_id_t                claim_ctx_o,
    input um_quarter_t               claim_quarter_o,
    input logic                      free_valid_i,
    input um_ctx_id_t                free_ctx_i,
    input logic        [NUM_CTX-1:0] grant_held_q,

    input logic        [     NUM_CTX-1:0] ctx_held_q,
    input logic        [NUM_QUARTERS-1:0] quarter_held_q,
    input um_quarter_t                    ctx_base_q    [NUM_CTX],
    input logic        [     NUM_CTX-1:0] ctx_large_q,
    input logic        [NUM_QUARTERS-1:0] free_mask
);

  // Track the owner of each quarter of the watched group
  logic [3:0] owned_q;
  um_ctx_id_t owner_q[4];
  logic [3:0] claim_hit;
  logic [3:0] release_hit;

  function automatic logic covers(um_quarter_t base, logic four, um_quarter_t quarter);
    return four ? (base[QUARTER_W-1:2] == quarter[QUARTER_W-1:2]) : (base == quarter);
  endfunction

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      claim_hit[k]   = claim && covers(claim_quarter_o, claim_large_i, {watch_group_i, 2'(k)});
      release_hit[k] = free_valid_i && owned_q[k] && (owner_q[k] == free_ctx_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      for (int k = 0; k < 4; k++) begin
        owner_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < 4; k++) begin
        if (claim_hit[k]) begin
          owned_q[k] <= 1'b1;
          owner_q[k] <= claim_ctx_o;
        end else if (release_hit[k]) begin
          owned_q[k] <= 1'b0;
        end
      end
    end
  end

  // Only the recorded owner covers a watched quarter
  logic [3:0] cover_exact;
  logic [3:0] quarter_match;
  logic [3:0] watch_free_mask;

  // Select the watched group
  logic [3:0] watch_held;
  logic [3:0] watch_free;

  always_comb begin
    watch_held = '0;
    watch_free = '0;
    for (int g = 0; g < NUM_QUARTERS / 4; g++) begin
      if (watch_group_i == (QUARTER_W - 2)'(g)) begin
        watch_held = quarter_held_q[4*g+:4];
        watch_free = free_mask[4*g+:4];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      um_quarter_t quarter;
      quarter = {watch_group_i, 2'(k)};
      cover_exact[k] = 1'b1;
      for (int i = 0; i < NUM_CTX; i++) begin
        if ((ctx_held_q[i] && covers(
                ctx_base_q[i], ctx_large_q[i], quarter
            )) != (owned_q[k] && (owner_q[k] == CTX_W'(i)))) begin
          cover_exact[k] = 1'b0;
        end
      end
      quarter_match[k]   = (watch_held[k] == owned_q[k]);
      watch_free_mask[k] = watch_free[k];
    end
  end

  // Remember the space of the previous cycle, as the picks are registered
  logic id_free;
  logic space_small_q;
  logic space_large_q;
  logic claim_before_q;
  logic space_free;

  assign id_free = !(&grant_held_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_small_q  <= 1'b0;
      space_large_q  <= 1'b0;
      claim_before_q <= 1'b0;
    end else begin
      space_small_q  <= id_free && !(&owned_q);
      space_large_q  <= id_free && (owned_q == 4'b0000);
      claim_before_q <= claim;
    end
  end

  assign space_free = !claim_before_q && (claim_large_i ? space_large_q : space_small_q);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      quarter_once : assert ((claim_hit & owned_q) == '0);
      free_exact : assert (!free_valid_i || (watch_free_mask == release_hit));
      grant_progress : assert (!claim_valid_i || !space_free || claim_ready_o);
      quarter_exclusive : assert (&cover_exact);
      quarter_held_match : assert (&quarter_match);
    end
  end
`endif

`ifndef SYNTHESIS
  alloc_quarter_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (claim_hit & owned_q) == '0);
  alloc_free_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_i |-> watch_free_mask == release_hit);
  alloc_grant_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    claim_valid_i && space_free |-> claim_ready_o);
  alloc_quarter_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &cover_exact);
  alloc_quarter_held_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &quarter_match);
`endif

endmodule

module um_alloc_props
  import um_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocator ports
    input logic        claim_valid_i,
    input logic        claim_ready_o,
    input logic        claim_large_i,
    input um_ctx_id_t  claim_ctx_o,
    input um_quarter_t claim_quarter_o,
    input logic        free_valid_i,
    input um_ctx_id_t  free_ctx_i,

    // Allocator state
    input logic        [     NUM_CTX-1:0] ctx_held_q,
    input logic        [NUM_QUARTERS-1:0] quarter_held_q,
    input um_quarter_t                    ctx_base_q    [NUM_CTX],
    input logic        [     NUM_CTX-1:0] ctx_large_q,
    input logic        [NUM_QUARTERS-1:0] free_mask,
    input logic                           fresh_q,
    input logic                           ctx_found_q,
    input um_ctx_id_t                     ctx_pick_q,
    input logic                           small_found_q,
    input um_quarter_t                    small_pick_q,
    input logic                           large_found_q,
    input logic        [   QUARTER_W-3:0] large_pick_q
);

  localparam int unsigned NUM_GROUPS = NUM_QUARTERS / 4;

  // Registered picks name free space while they are fresh
  logic picks_free;

  assign picks_free = !fresh_q
                      || ((!ctx_found_q || !ctx_held_q[ctx_pick_q])
                          && (!small_found_q || !quarter_held_q[small_pick_q])
                          && (!large_found_q || (quarter_held_q[{large_pick_q, 2'b00} +: 4] == 4'b0000)));

  // Record which IDs the claimant holds
  logic [NUM_CTX-1:0] grant_held_q;
  logic               claim;

  assign claim = claim_valid_i && claim_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_held_q <= '0;
    end else begin
      if (free_valid_i) begin
        grant_held_q[free_ctx_i] <= 1'b0;
      end
      if (claim) begin
        grant_held_q[claim_ctx_o] <= 1'b1;
      end
    end
  end

  // Large contexts sit on group boundaries
  logic large_bases_aligned;

  always_comb begin
    large_bases_aligned = 1'b1;
    for (int i = 0; i < NUM_CTX; i++) begin
      if (ctx_held_q[i] && ctx_large_q[i] && (ctx_base_q[i][1:0] != 2'b00)) begin
        large_bases_aligned = 1'b0;
      end
    end
  end

  // Sample the previous cycle for the handshake rule
  logic past_valid_q = 1'b0;
  logic wait_q;
  logic wait_large_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    wait_q <= rst_ni && claim_valid_i && !claim_ready_o;
    wait_large_q <= claim_large_i;
  end

  // Watch one arbitrary quarter group in the proof and every group in simulation
`ifdef FORMAL
  logic [QUARTER_W-3:0] watch_group_q;

  always_ff @(posedge clk_i) begin
    watch_group_q <= watch_group_q;
  end

  um_alloc_watch u_watch (
      .watch_group_i(watch_group_q),
      .*
  );
`else
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_watch
    um_alloc_watch u_watch (
        .watch_group_i((QUARTER_W - 2)'(g)),
        .*
    );
  end
`endif

`ifdef FORMAL
  // Start from reset
  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  // Claimant and releaser obey the interface
  always_comb begin
    if (past_valid_q && rst_ni && wait_q) begin
      assume (claim_valid_i && (claim_large_i == wait_large_q));
    end
    if (free_valid_i) begin
      assume (grant_held_q[free_ctx_i]);
    end
  end

  // Identity ownership
  always_comb begin
    if (rst_ni) begin
      id_once : assert (!claim || !grant_held_q[claim_ctx_o]);
      id_held_match : assert (ctx_held_q == grant_held_q);
      large_aligned : assert (!(claim && claim_large_i) || (claim_quarter_o[1:0] == 2'b00));
      large_held_aligned : assert (large_bases_aligned);
      picks_fresh : assert (picks_free);
    end
  end

  // Reach a held-back large claim and a release in the same cycle as a claim
  always_comb begin
    if (rst_ni) begin
      cover_large_after_wait :
      cover (past_valid_q && wait_q && claim && claim_large_i && (grant_held_q != '0));
      cover_claim_and_free : cover (claim && free_valid_i);
    end
  end
`endif

`ifndef SYNTHESIS
  `include "um_assert.svh"

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(1)

  // Same rules for the simulator
  alloc_claim_hold :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    claim_valid_i && !claim_ready_o |=> !since_reset_q[1] || claim_valid_i && $stable(
      claim_large_i
  ));
  alloc_free_of_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_i |-> grant_held_q[free_ctx_i]);

  alloc_id_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim |-> !grant_held_q[claim_ctx_o]);
  alloc_id_held_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_held_q == grant_held_q);
  alloc_large_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    claim && claim_large_i |-> claim_quarter_o[1:0] == 2'b00);
  alloc_large_held_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) large_bases_aligned);
  alloc_picks_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) picks_free);
`endif

endmodule

bind um_alloc um_alloc_props u_alloc_props (.*);
