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

  // Stage registers
  logic [3:0] stage_valid_q;
  stage_t in_q, gen1_q, gen2_q;
  um_ctx_id_t use_ctx_q;
  um_gen_t in_gen_q;
  logic [1:0] gen1_valid_q;
  um_group_t [1:0] gen1_group_q;
  um_gen_t [2:0] gen1_state_q;
  logic [MAX_GROUPS-1:0] gen2_valid_q;
  um_group_t [MAX_GROUPS-1:0] gen2_group_q, use_group_q;
  um_gen_t [MAX_GROUPS:0] gen2_state_q, use_state_q;
  um_group_use_t [MAX_GROUPS-1:0] use_usage_q;

  um_gen_step_t step0, step1, step2, step3;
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
      stage_valid_q <= {stage_valid_q[2:0], valid_i};
      valid_q <= stage_valid_q[3];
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

  // Generate the first two groups
  assign step0 = gen_step(in_gen_q, in_q.order);
  assign step1 = gen_step(step0.next, in_q.order);

  always_ff @(posedge clk_i) begin
    gen1_q.ctx   <= in_q.ctx;
    gen1_q.map   <= in_q.map;
    gen1_q.order <= in_q.order;
    gen1_q.wide  <= in_q.wide;
    gen1_q.gmd   <= in_q.gmd;
    gen1_valid_q <= {step1.valid, step0.valid};
    gen1_group_q <= {step1.group, step0.group};
    gen1_state_q <= {step1.next, step0.next, in_gen_q};
  end

  // Generate the next two
  assign step2 = gen_step(gen1_state_q[2], gen1_q.order);
  assign step3 = gen_step(step2.next, gen1_q.order);

  always_ff @(posedge clk_i) begin
    gen2_q.ctx   <= gen1_q.ctx;
    gen2_q.map   <= gen1_q.map;
    gen2_q.order <= gen1_q.order;
    gen2_q.wide  <= gen1_q.wide;
    gen2_q.gmd   <= gen1_q.gmd;
    gen2_valid_q <= {step3.valid, step2.valid, gen1_valid_q};
    gen2_group_q <= {step3.group, step2.group, gen1_group_q};
    gen2_state_q <= {step3.next, step2.next, gen1_state_q};
  end

  // Map the groups to banks, PEs and elements
  for (genvar g = 0; g < MAX_GROUPS; g++) begin : g_use
    assign usage[g] = group_use(
        gen2_valid_q[g], gen2_group_q[g], gen2_q.map, gen2_q.order, gen2_q.wide, gen2_q.gmd
    );
  end

  always_ff @(posedge clk_i) begin
    use_ctx_q   <= gen2_q.ctx;
    use_group_q <= gen2_group_q;
    use_state_q <= gen2_state_q;
    use_usage_q <= usage;
  end

  // Fit groups in order while PEs, banks and elements allow
  assign fit = fit_groups(use_usage_q);

  // A GMD plan can reach a decision with no group before it. The step is
  // then empty and only carries the decide mark.
  always_comb begin
    fit_gen = use_state_q[fit.count];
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
