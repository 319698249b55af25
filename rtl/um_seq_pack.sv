// Step packer

module um_seq_pack
  import um_pkg::*;
  import um_step_pkg::*;
  import um_seq_gmd_pkg::*;
  import um_seq_gen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Context to pack, from its generator state
    input logic             valid_i,
    input um_ctx_id_t       ctx_i,
    input um_gen_t          gen_i,
    input um_map_t          map_i,
    input logic       [3:0] order_i,
    input logic             wide_i,

    // Packed step and the generator state after it
    output logic       valid_o,
    output um_ctx_id_t ctx_o,
    output um_packed_t packed_o,
    output um_gen_t    gen_o
);

  typedef struct packed {
    um_ctx_id_t ctx;
    um_map_t    map;
    logic [3:0] order;
    logic       wide;
    logic       gmd;
  } stage_t;

  localparam int unsigned STAGES = MAX_GROUPS + 2;

  // Stage registers
  // Generate stage g holds the groups before g, and the state after each of
  // them, with the state that generates group g last.
  logic [STAGES-1:0] stage_valid_q;
  stage_t in_q;
  stage_t [MAX_GROUPS-1:0] gen_stage_q;
  um_ctx_id_t use_ctx_q;
  um_gen_t in_gen_q;
  logic [MAX_GROUPS-1:0][MAX_GROUPS-1:0] gen_valid_q;
  um_group_t [MAX_GROUPS-1:0][MAX_GROUPS-1:0] gen_group_q;
  um_gen_t [MAX_GROUPS-1:0][MAX_GROUPS:0] gen_state_q;
  um_group_t [MAX_GROUPS-1:0] use_group_q;
  um_gen_t [MAX_GROUPS:0] use_state_q;
  um_group_use_t [MAX_GROUPS-1:0] use_usage_q;

  um_gen_step_t [MAX_GROUPS-1:0] step;
  um_group_use_t [MAX_GROUPS-1:0] usage;

  um_fit_t fit;
  um_packed_t fit_packed;
  um_gen_t fit_gen;

  logic valid_q;
  um_ctx_id_t ctx_q;
  um_packed_t packed_q;
  um_gen_t gen_q;

  // Take the context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      valid_q <= 1'b0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], valid_i};
      valid_q <= stage_valid_q[STAGES-1];
    end
  end

  always_ff @(posedge clk_i) begin
    in_q.ctx   <= ctx_i;
    in_q.map   <= map_i;
    in_q.order <= order_i;
    in_q.wide  <= wide_i;
    in_q.gmd   <= gen_i.mode == MODE_GMD;
    in_gen_q   <= gen_i;
  end

  // Generate one group per stage
  // Each generator step takes a stage of its own, because two chained steps
  // do not fit in one cycle.
  assign step[0] = gen_step(in_gen_q, in_q.order);
  for (genvar g = 1; g < MAX_GROUPS; g++) begin : g_step
    assign step[g] = gen_step(gen_state_q[g-1][g], gen_stage_q[g-1].order);
  end

  always_ff @(posedge clk_i) begin
    gen_stage_q[0] <= in_q;
    gen_valid_q[0] <= '0;
    gen_group_q[0] <= '0;
    gen_state_q[0] <= '0;
    gen_valid_q[0][0] <= step[0].valid;
    gen_group_q[0][0] <= step[0].group;
    gen_state_q[0][0] <= in_gen_q;
    gen_state_q[0][1] <= step[0].next;
    for (int unsigned g = 1; g < MAX_GROUPS; g++) begin
      gen_stage_q[g] <= gen_stage_q[g-1];
      gen_valid_q[g] <= gen_valid_q[g-1];
      gen_group_q[g] <= gen_group_q[g-1];
      gen_state_q[g] <= gen_state_q[g-1];
      gen_valid_q[g][g] <= step[g].valid;
      gen_group_q[g][g] <= step[g].group;
      gen_state_q[g][g+1] <= step[g].next;
    end
  end

  // Map the groups to banks, PEs and elements
  for (genvar g = 0; g < MAX_GROUPS; g++) begin : g_use
    assign usage[g] = group_use(
        gen_valid_q[MAX_GROUPS-1][g],
        gen_group_q[MAX_GROUPS-1][g],
        gen_stage_q[MAX_GROUPS-1].map,
        gen_stage_q[MAX_GROUPS-1].order,
        gen_stage_q[MAX_GROUPS-1].wide,
        gen_stage_q[MAX_GROUPS-1].gmd
    );
  end

  always_ff @(posedge clk_i) begin
    use_ctx_q   <= gen_stage_q[MAX_GROUPS-1].ctx;
    use_group_q <= gen_group_q[MAX_GROUPS-1];
    use_state_q <= gen_state_q[MAX_GROUPS-1];
    use_usage_q <= usage;
  end

  // Fit groups in order while PEs, banks and elements allow
  assign fit = fit_groups(use_usage_q);

  // A GMD plan can reach a decision with no group before it. The step is
  // then empty and only carries the decide mark.
  always_comb begin
    fit_gen = use_state_q[MAX_GROUPS];
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      if (fit.count == 3'(g)) begin
        fit_gen = use_state_q[g];
      end
    end
    fit_packed = '0;
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      if (3'(g) < fit.count) begin
        fit_packed.group[g] = use_group_q[g];
      end
    end
    fit_packed.vbase  = fit.vbase;
    fit_packed.bbase  = fit.bbase;
    fit_packed.touch  = fit.touch;
    fit_packed.stouch = fit.stouch;
    fit_packed.dtouch = fit.dtouch;
    fit_packed.kind   = STEP_COMPUTE;
    fit_packed.count  = fit.count;
    fit_packed.done   = (fit_gen.seg == SEG_DONE);
    fit_packed.decide = seg_decides(fit_gen.seg);
    fit_packed.valid  = (fit.count != '0) || fit_packed.decide;
  end

  // Hand the step to the context table
  always_ff @(posedge clk_i) begin
    ctx_q <= use_ctx_q;
    packed_q <= fit_packed;
    gen_q <= fit_gen;
  end

  assign valid_o  = valid_q;
  assign ctx_o    = ctx_q;
  assign packed_o = packed_q;
  assign gen_o    = gen_q;

endmodule
