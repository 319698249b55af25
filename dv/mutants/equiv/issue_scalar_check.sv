// Scalar reads of the issue stage

module issue_scalar_check
  import um_pkg::*;
  import um_step_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input um_flight_t step_i
);

  logic           valid;
  um_step_issue_t issue;

  um_seq_issue u_issue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .step_i (step_i),
    .valid_o(valid),
    .issue_o(issue)
  );

  // Start from reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // Check that every scalar operand names a bank the step reads
  // This holds for every lane and in every cycle, valid or not.
  always_comb begin
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      if (issue.vpe[p].x.kind == SRC_SCALAR) begin
        assert (issue.scalar[issue.vpe[p].x.bank[SCALAR_BANK_W-1:0]].en);
      end
      if (issue.vpe[p].y.kind == SRC_SCALAR) begin
        assert (issue.scalar[issue.vpe[p].y.bank[SCALAR_BANK_W-1:0]].en);
      end
      if (issue.vpe[p].z.kind == SRC_SCALAR) begin
        assert (issue.scalar[issue.vpe[p].z.bank[SCALAR_BANK_W-1:0]].en);
      end
    end
    for (int unsigned p = 0; p < NUM_BPE; p++) begin
      if (issue.bpe[p].x.kind == SRC_SCALAR) begin
        assert (issue.scalar[issue.bpe[p].x.bank[SCALAR_BANK_W-1:0]].en);
      end
      if (issue.bpe[p].y.kind == SRC_SCALAR) begin
        assert (issue.scalar[issue.bpe[p].y.bank[SCALAR_BANK_W-1:0]].en);
      end
    end
  end

endmodule
