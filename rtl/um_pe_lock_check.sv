// Lockstep source check of both PE arrays

module um_pe_lock_check
  import um_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    // Only the op fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input um_vpe_in_t [NUM_VPE-1:0] vpe_in_i,
    input um_bpe_in_t [NUM_BPE-1:0] bpe_in_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "um_assert.svh"

  // Mark direction sources of the step
  logic [NUM_VPE-1:0] source;

  for (genvar v = 0; v < NUM_VPE; v++) begin : g_source
    assign source[v] = vpe_in_i[v].ctrl.valid
                       && (vpe_in_i[v].ctrl.op inside {PE_CVEC, PE_CROTA}
                           || (vpe_in_i[v].ctrl.op inside {PE_CROT, PE_CROTZ}
                               && vpe_in_i[v].ctrl.dsrc == DSRC_STORE));
  end

  // Check that every basis follower names one
  // A basis PE reads registered source bits at the lockstep lag, and a value
  // follower publishes no such bits.
  for (genvar p = 0; p < NUM_BPE; p++) begin : g_basis
    `UM_ASSERT(a_basis_source,
               bpe_in_i[p].ctrl.valid && bpe_in_i[p].ctrl.dsrc == DSRC_LOCK
               |-> source[bpe_in_i[p].ctrl.dir_pe])
  end

endmodule
