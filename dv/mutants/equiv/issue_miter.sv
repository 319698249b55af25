// Issue stage against its mutant

module issue_miter
  import um_pkg::*;
  import um_step_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input um_flight_t step_i
);

  logic           gold_valid;
  um_step_issue_t gold_issue;
  logic           gate_valid;
  um_step_issue_t gate_issue;

  um_seq_issue u_gold (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .step_i (step_i),
    .valid_o(gold_valid),
    .issue_o(gold_issue)
  );

  um_seq_issue_mutant u_gate (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .step_i (step_i),
    .valid_o(gate_valid),
    .issue_o(gate_issue)
  );

  // Start both copies from reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // Compare both outputs
  always_comb begin
    if (started) begin
      assert (gold_valid == gate_valid);
      assert (gold_issue == gate_issue);
    end
  end

endmodule
