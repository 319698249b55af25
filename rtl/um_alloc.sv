// Context allocator

module um_alloc
  import um_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Claim, presented in staging order by the client
    input  logic        claim_valid_i,
    output logic        claim_ready_o,
    input  logic        claim_large_i,
    output um_ctx_id_t  claim_ctx_o,
    output um_quarter_t claim_quarter_o,

    // Release
    input logic       free_valid_i,
    input um_ctx_id_t free_ctx_i
);

  `include "um_assert.svh"

  localparam int unsigned NUM_GROUPS = NUM_QUARTERS / 4;
  localparam int unsigned GROUP_W = QUARTER_W - 2;

  logic        [     NUM_CTX-1:0] ctx_held_q;
  logic        [NUM_QUARTERS-1:0] quarter_held_q;
  um_quarter_t                    ctx_base_q      [NUM_CTX];
  logic        [     NUM_CTX-1:0] ctx_large_q;

  logic        [  NUM_GROUPS-1:0] group_empty;
  logic        [  NUM_GROUPS-1:0] group_partial;
  logic        [NUM_QUARTERS-1:0] quarter_free;
  logic        [NUM_QUARTERS-1:0] quarter_partial;
  logic        [NUM_QUARTERS-1:0] small_pick_mask;

  logic                           ctx_found;
  um_ctx_id_t                     ctx_pick;
  logic                           small_found;
  um_quarter_t                    small_pick;
  logic                           large_found;
  logic        [     GROUP_W-1:0] large_pick;

  // Picks registered from the previous cycle's occupancy
  logic                           fresh_q;
  logic                           ctx_found_q;
  um_ctx_id_t                     ctx_pick_q;
  logic                           small_found_q;
  um_quarter_t                    small_pick_q;
  logic                           large_found_q;
  logic        [     GROUP_W-1:0] large_pick_q;

  logic                           space_now;
  logic                           claim;
  logic        [NUM_QUARTERS-1:0] claim_mask;
  logic        [NUM_QUARTERS-1:0] free_mask;

  // Classify quarter groups
  always_comb begin
    quarter_free = ~quarter_held_q;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_empty[g] = (quarter_held_q[4*g+:4] == 4'b0000);
      group_partial[g] = !group_empty[g] && (quarter_held_q[4*g+:4] != 4'b1111);
      quarter_partial[4*g+:4] = {4{group_partial[g]}};
    end
  end

  // Prefer partly used groups for small contexts to keep aligned groups whole
  assign small_pick_mask = |(quarter_free & quarter_partial)
                         ? (quarter_free & quarter_partial)
                         : quarter_free;

  // Pick lowest free resources
  always_comb begin
    ctx_found = 1'b0;
    ctx_pick  = '0;
    for (int i = NUM_CTX - 1; i >= 0; i--) begin
      if (!ctx_held_q[i]) begin
        ctx_found = 1'b1;
        ctx_pick  = CTX_W'(i);
      end
    end

    small_found = 1'b0;
    small_pick  = '0;
    for (int i = NUM_QUARTERS - 1; i >= 0; i--) begin
      if (small_pick_mask[i]) begin
        small_found = 1'b1;
        small_pick  = QUARTER_W'(i);
      end
    end

    large_found = 1'b0;
    large_pick  = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (group_empty[g]) begin
        large_found = 1'b1;
        large_pick  = GROUP_W'(g);
      end
    end
  end

  // Register the picks. A pick stays good while space is only freed, and a
  // claim makes it stale for one cycle, which keeps the priority encoders
  // out of the claim path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
      ctx_found_q <= 1'b0;
      ctx_pick_q <= '0;
      small_found_q <= 1'b0;
      small_pick_q <= '0;
      large_found_q <= 1'b0;
      large_pick_q <= '0;
    end else begin
      fresh_q <= !claim;
      ctx_found_q <= ctx_found;
      ctx_pick_q <= ctx_pick;
      small_found_q <= small_found;
      small_pick_q <= small_pick;
      large_found_q <= large_found;
      large_pick_q <= large_pick;
    end
  end

  assign claim_ready_o = fresh_q && ctx_found_q && (claim_large_i ? large_found_q : small_found_q);
  assign claim_ctx_o = ctx_pick_q;
  assign claim_quarter_o = claim_large_i ? {large_pick_q, 2'b00} : small_pick_q;
  assign claim = claim_valid_i && claim_ready_o;
  assign space_now = ctx_found && (claim_large_i ? large_found : small_found);

  // Build quarter masks of the claim and the release
  always_comb begin
    claim_mask = '0;
    if (claim) begin
      if (claim_large_i) begin
        claim_mask[{large_pick_q, 2'b00}+:4] = 4'b1111;
      end else begin
        claim_mask[small_pick_q] = 1'b1;
      end
    end

    free_mask = '0;
    if (free_valid_i) begin
      if (ctx_large_q[free_ctx_i]) begin
        free_mask[{ctx_base_q[free_ctx_i][QUARTER_W-1:2], 2'b00}+:4] = 4'b1111;
      end else begin
        free_mask[ctx_base_q[free_ctx_i]] = 1'b1;
      end
    end
  end

  // Update occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_held_q <= '0;
      quarter_held_q <= '0;
    end else begin
      if (claim) begin
        ctx_held_q[ctx_pick_q] <= 1'b1;
      end
      if (free_valid_i) begin
        ctx_held_q[free_ctx_i] <= 1'b0;
      end
      quarter_held_q <= (quarter_held_q & ~free_mask) | claim_mask;
    end
  end

  // Record context placement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_large_q <= '0;
      for (int i = 0; i < NUM_CTX; i++) begin
        ctx_base_q[i] <= '0;
      end
    end else if (claim) begin
      ctx_large_q[ctx_pick_q] <= claim_large_i;
      ctx_base_q[ctx_pick_q]  <= claim_quarter_o;
    end
  end

  // Handshake and ownership checks
  `UM_ASSERT(alloc_free_held, free_valid_i |-> ctx_held_q[free_ctx_i])
  `UM_ASSERT(alloc_claim_ctx_free, claim |-> !ctx_held_q[claim_ctx_o])
  `UM_ASSERT(alloc_claim_quarters_free, claim |-> (claim_mask & quarter_held_q) == '0)
  `UM_ASSERT(alloc_claim_not_freed, claim && free_valid_i |-> claim_ctx_o != free_ctx_i)
  `UM_ASSERT(alloc_free_quarters_held, (free_mask & ~quarter_held_q) == '0)

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(1)

  `UM_ASSERT(
      alloc_progress,
      claim_valid_i && !claim_ready_o && space_now |=> !since_reset_q[1] || !(claim_valid_i && !claim_ready_o && space_now && $stable
      (claim_large_i)))
  `UM_ASSERT(alloc_large_aligned, claim && claim_large_i |-> claim_quarter_o[1:0] == 2'b00)
  `UM_ASSERT_KNOWN(alloc_ready_known, claim_ready_o)

`ifndef SYNTHESIS
  // Rebuild the quarter map from the context table
  logic [NUM_QUARTERS-1:0] quarter_owned;
  logic                    quarter_shared;

  always_comb begin
    quarter_owned  = '0;
    quarter_shared = 1'b0;
    for (int i = 0; i < NUM_CTX; i++) begin
      if (ctx_held_q[i]) begin
        for (int k = 0; k < 4; k++) begin
          if (ctx_large_q[i] || k == 0) begin
            if (quarter_owned[ctx_base_q[i]+QUARTER_W'(k)]) begin
              quarter_shared = 1'b1;
            end
            quarter_owned[ctx_base_q[i]+QUARTER_W'(k)] = 1'b1;
          end
        end
      end
    end
  end

  `UM_ASSERT(alloc_quarter_exclusive, !quarter_shared)
  `UM_ASSERT(alloc_quarter_map, quarter_owned == quarter_held_q)
`endif

endmodule
