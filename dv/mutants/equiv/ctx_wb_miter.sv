// Write-back outputs of the context memory against its mutant

module ctx_wb_miter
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

  um_wb_t      gold_wb;
  um_wb_data_t gold_wb_data;
  um_wb_t      gate_wb;
  um_wb_data_t gate_wb_data;

  um_ctx u_gold (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .step_valid_i  (step_valid_i),
    .step_i        (step_i),
    .wb_o          (gold_wb),
    .wb_data_o     (gold_wb_data),
    .load_data_i   (load_data_i),
    .vpe_in_o      (),
    .vpe_out_i     (vpe_out_i),
    .bpe_in_o      (),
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
    .wb_o          (gate_wb),
    .wb_data_o     (gate_wb_data),
    .load_data_i   (load_data_i),
    .vpe_in_o      (),
    .vpe_out_i     (vpe_out_i),
    .bpe_in_o      (),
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

  // Compare what the deciding units sample: decide only with valid
  // The mutated register drives only wb_data_o.decide. The other write-back
  // fields come from registers without a reset, which the proof would start
  // from different values in the two copies, so only the reset fields are
  // compared.
  always_comb begin
    assert (gold_wb == gate_wb);
    assert (gold_wb_data.valid == gate_wb_data.valid);
    if (gold_wb_data.valid) begin
      assert (gold_wb_data.decide == gate_wb_data.decide);
    end
  end

endmodule
