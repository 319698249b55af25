// Difference test against its mutant, result taken only when valid

module herm_cmp_miter
  import um_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 valid_i,
  input  logic                 a_sign_i,
  input  logic [FLT_EXP_W-1:0] a_exp_i,
  input  logic [FLT_FRAC_W:0]  a_mag_i,
  input  logic                 b_sign_i,
  input  logic [FLT_EXP_W-1:0] b_exp_i,
  input  logic [FLT_FRAC_W:0]  b_mag_i,
  input  logic [FLT_EXP_W-1:0] limit_exp_i
);

  logic gold_valid;
  logic gold_over;
  logic gate_valid;
  logic gate_over;

  um_ld_herm_cmp u_gold (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (valid_i),
    .a_sign_i    (a_sign_i),
    .a_exp_i     (a_exp_i),
    .a_mag_i     (a_mag_i),
    .b_sign_i    (b_sign_i),
    .b_exp_i     (b_exp_i),
    .b_mag_i     (b_mag_i),
    .limit_exp_i (limit_exp_i),
    .valid_o     (gold_valid),
    .over_o      (gold_over)
  );

  um_ld_herm_cmp_mutant u_gate (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (valid_i),
    .a_sign_i    (a_sign_i),
    .a_exp_i     (a_exp_i),
    .a_mag_i     (a_mag_i),
    .b_sign_i    (b_sign_i),
    .b_exp_i     (b_exp_i),
    .b_mag_i     (b_mag_i),
    .limit_exp_i (limit_exp_i),
    .valid_o     (gate_valid),
    .over_o      (gate_over)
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

  // Compare what the parent samples: over_o only with valid_o
  always_comb begin
    assert (gold_valid == gate_valid);
    if (gold_valid) begin
      assert (gold_over == gate_over);
    end
  end

endmodule
