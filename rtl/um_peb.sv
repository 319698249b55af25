// Basis processing elements

module um_peb
  import um_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  um_bpe_in_t  [NUM_BPE-1:0] in_i,
    input  um_dir_t     [NUM_VPE-1:0] vdir_i,
    input  logic        [NUM_VPE-1:0] vzero_i,
    output um_bpe_out_t [NUM_BPE-1:0] out_o
);

  `include "um_assert.svh"

  um_dir_t                             lock_dir  [NUM_BPE];
  logic       [NUM_BPE-1:0]            lock_zero;
  um_pe_idx_t [NUM_BPE-1:0][DIR_W-1:0] lock_sel;

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(L_PE)

  for (genvar p = 0; p < NUM_BPE; p++) begin : g_pe
    um_pe_basis u_pe (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_i       (in_i[p]),
        .lock_dir_i (lock_dir[p]),
        .lock_zero_i(lock_zero[p]),
        .lock_sel_o (lock_sel[p]),
        .out_o      (out_o[p])
    );

    // Select registered value bits
    for (genvar i = 0; i < DIR_W; i++) begin : g_bit
      assign lock_dir[p][i] = vdir_i[lock_sel[p][i]][i];
    end

    assign lock_zero[p] = vzero_i[lock_sel[p][DIR_QUAD_BIT]];

    // Check sources and latency
    `UM_ASSERT(
        a_lock_index,
        in_i[p].ctrl.valid && in_i[p].ctrl.dsrc == DSRC_LOCK |-> 32'(in_i[p].ctrl.dir_pe) < NUM_VPE)
    `UM_ASSERT(a_latency_out, in_i[p].ctrl.valid |-> ##L_PE !since_reset_q[L_PE] || out_o[p].valid)
    /* verilator lint_off TICKCOUNT */
    `UM_ASSERT(a_latency_in,
               since_reset_q[L_PE] && out_o[p].valid |-> $past(in_i[p].ctrl.valid, L_PE))
    /* verilator lint_on TICKCOUNT */
  end

endmodule
