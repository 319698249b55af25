// Value processing elements

module um_pev
  import um_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  um_vpe_in_t  [NUM_VPE-1:0] in_i,
    output um_vpe_out_t [NUM_VPE-1:0] out_o,
    output um_dir_t     [NUM_VPE-1:0] dir_o,
    output logic        [NUM_VPE-1:0] zero_o
);

  `include "um_assert.svh"

  um_dir_t                             src_dir   [NUM_VPE];
  um_dir_t                             lock_dir  [NUM_VPE];
  logic       [NUM_VPE-1:0]            src_zero;
  logic       [NUM_VPE-1:0]            lock_zero;
  um_pe_idx_t [NUM_VPE-1:0][DIR_W-1:0] lock_sel;

  // Tell direction sources apart
  // A source decides its own directions, so a follower can take them from
  // its registers PE_LOCK_LAG cycles later.
  function automatic logic is_source(logic valid, um_pe_op_e op, um_dsrc_e dsrc);
    return valid && (op inside {PE_CVEC, PE_CROTA}
                     || (op inside {PE_CROT, PE_CROTZ} && dsrc == DSRC_STORE));
  endfunction

  function automatic logic is_follower(logic valid, um_pe_op_e op, um_dsrc_e dsrc);
    return valid && op inside {PE_CROT, PE_CROTZ} && dsrc == DSRC_LOCK;
  endfunction

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(L_PE)

  for (genvar p = 0; p < NUM_VPE; p++) begin : g_pe
    um_pe_value u_pe (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_i       (in_i[p]),
        .lock_dir_i (lock_dir[p]),
        .lock_zero_i(lock_zero[p]),
        .lock_sel_o (lock_sel[p]),
        .src_dir_o  (src_dir[p]),
        .src_zero_o (src_zero[p]),
        .out_o      (out_o[p])
    );

    // Select lockstep source bits
    for (genvar i = 0; i < DIR_W; i++) begin : g_bit
      assign lock_dir[p][i] = src_dir[lock_sel[p][i]][i];
    end

    assign lock_zero[p] = src_zero[lock_sel[p][DIR_QUAD_BIT]];
    assign dir_o[p]     = src_dir[p];
    assign zero_o[p]    = src_zero[p];

    // Check ops, sources and latency
    // A follower of a follower would read bits that are themselves a stage
    // late, so every follower must name a source of the same step.
    `UM_ASSERT(a_op_legal,
               in_i[p].ctrl.valid |-> in_i[p].ctrl.op inside {PE_NOP, PE_CVEC, PE_CROT, PE_CROTA,
                                                               PE_HLOG, PE_HGM, PE_HEXP, PE_PRE,
                                                               PE_COPY, PE_SCALE3, PE_SCALE5,
                                                               PE_SCALE7, PE_CROTZ})
    `UM_ASSERT(a_lock_index,
               is_follower(
                   in_i[p].ctrl.valid, in_i[p].ctrl.op, in_i[p].ctrl.dsrc
               ) |-> 32'(in_i[p].ctrl.dir_pe) < NUM_VPE && in_i[p].ctrl.dir_pe != um_pe_idx_t'(p))
    `UM_ASSERT(a_lock_source,
               is_follower(
                   in_i[p].ctrl.valid, in_i[p].ctrl.op, in_i[p].ctrl.dsrc
               ) |-> is_source(
                   in_i[in_i[p].ctrl.dir_pe].ctrl.valid,
                   in_i[in_i[p].ctrl.dir_pe].ctrl.op,
                   in_i[in_i[p].ctrl.dir_pe].ctrl.dsrc
               ))
    `UM_ASSERT(a_latency_out, in_i[p].ctrl.valid |-> ##L_PE !since_reset_q[L_PE] || out_o[p].valid)
    /* verilator lint_off TICKCOUNT */
    `UM_ASSERT(a_latency_in,
               since_reset_q[L_PE] && out_o[p].valid |-> $past(in_i[p].ctrl.valid, L_PE))
    /* verilator lint_on TICKCOUNT */
  end

endmodule
