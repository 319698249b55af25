// PE inputs of the context memory against its mutant

module ctx_pe_miter
  import um_pkg::*;
  import um_step_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          step_valid_i,
  input um_step_t                      step_i,
  input um_cpx_t     [NUM_BANKS-1:0]   load_data_i,
  input um_vpe_out_t [NUM_VPE-1:0]     vpe_out_i,
  input um_bpe_out_t [NUM_BPE-1:0]     bpe_out_i
);

  um_vpe_in_t [NUM_VPE-1:0] gold_vpe;
  um_bpe_in_t [NUM_BPE-1:0] gold_bpe;
  um_vpe_in_t [NUM_VPE-1:0] gate_vpe;
  um_bpe_in_t [NUM_BPE-1:0] gate_bpe;

  um_ctx u_gold (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .step_valid_i  (step_valid_i),
    .step_i        (step_i),
    .wb_o          (),
    .wb_data_o     (),
    .load_data_i   (load_data_i),
    .vpe_in_o      (gold_vpe),
    .vpe_out_i     (vpe_out_i),
    .bpe_in_o      (gold_bpe),
    .bpe_out_i     (bpe_out_i),
    .store_valid_o (),
    .store_tag_o   (),
    .store_v_o     (),
    .store_l_o     (),
    .store_p_o     ()
  );

  um_ctx_mutant u_gate (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .step_valid_i  (step_valid_i),
    .step_i        (step_i),
    .wb_o          (),
    .wb_data_o     (),
    .load_data_i   (load_data_i),
    .vpe_in_o      (gate_vpe),
    .vpe_out_i     (vpe_out_i),
    .bpe_in_o      (gate_bpe),
    .bpe_out_i     (bpe_out_i),
    .store_valid_o (),
    .store_tag_o   (),
    .store_v_o     (),
    .store_l_o     (),
    .store_p_o     ()
  );

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // Take steps as the issue stage builds them
  // A valid lane of a compute step reads a scalar operand only from a bank
  // that the step reads. The issue stage sets the read of every bank that
  // any operand names, which the issue task of the same proof shows.
  um_step_issue_t issue;
  logic           scalar_unread;

  assign issue = step_i.issue;

  always_comb begin
    scalar_unread = 1'b0;
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      if (issue.vpe[p].ctrl.valid) begin
        if (issue.vpe[p].x.kind == SRC_SCALAR) begin
          scalar_unread |= !issue.scalar[issue.vpe[p].x.bank[SCALAR_BANK_W-1:0]].en;
        end
        if (issue.vpe[p].y.kind == SRC_SCALAR) begin
          scalar_unread |= !issue.scalar[issue.vpe[p].y.bank[SCALAR_BANK_W-1:0]].en;
        end
        if (issue.vpe[p].z.kind == SRC_SCALAR) begin
          scalar_unread |= !issue.scalar[issue.vpe[p].z.bank[SCALAR_BANK_W-1:0]].en;
        end
      end
    end
    for (int unsigned p = 0; p < NUM_BPE; p++) begin
      if (issue.bpe[p].ctrl.valid) begin
        if (issue.bpe[p].x.kind == SRC_SCALAR) begin
          scalar_unread |= !issue.scalar[issue.bpe[p].x.bank[SCALAR_BANK_W-1:0]].en;
        end
        if (issue.bpe[p].y.kind == SRC_SCALAR) begin
          scalar_unread |= !issue.scalar[issue.bpe[p].y.bank[SCALAR_BANK_W-1:0]].en;
        end
      end
    end
    if (step_valid_i && issue.kind == STEP_COMPUTE) begin
      assume (!scalar_unread);
    end
  end

  // Compare the PE inputs that the PEs take
  // The operands and controls of a lane count only while its valid is set.
  // The direction word comes from the direction store, which the mutated
  // line does not reach, and the model starts the two copies' read registers
  // at different values, so it is left out.
  always_comb begin
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      assert (gold_vpe[p].ctrl.valid == gate_vpe[p].ctrl.valid);
      if (gold_vpe[p].ctrl.valid) begin
        assert (gold_vpe[p].ctrl == gate_vpe[p].ctrl);
        assert (gold_vpe[p].x == gate_vpe[p].x);
        assert (gold_vpe[p].y == gate_vpe[p].y);
        assert (gold_vpe[p].z == gate_vpe[p].z);
      end
    end
    for (int unsigned p = 0; p < NUM_BPE; p++) begin
      assert (gold_bpe[p].ctrl.valid == gate_bpe[p].ctrl.valid);
      if (gold_bpe[p].ctrl.valid) begin
        assert (gold_bpe[p].ctrl == gate_bpe[p].ctrl);
        assert (gold_bpe[p].x == gate_bpe[p].x);
        assert (gold_bpe[p].y == gate_bpe[p].y);
      end
    end
  end

endmodule
