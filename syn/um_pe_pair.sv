// Value and basis PE pair

module um_pe_pair
  import um_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  um_vpe_in_t              vpe_in_i,
    output um_vpe_out_t             vpe_out_o,
    output um_dir_t                 vpe_dir_o,
    output logic                    vpe_zero_o,
    output um_pe_idx_t  [DIR_W-1:0] vpe_lock_sel_o,
    input  um_bpe_in_t              bpe_in_i,
    output um_bpe_out_t             bpe_out_o,
    output um_pe_idx_t  [DIR_W-1:0] bpe_lock_sel_o
);

  `include "um_assert.svh"

  um_dir_t src_dir;
  logic    src_zero;

  // Value PE, its own lockstep source
  // The array's select over the other value PEs is left out, so the
  // lockstep inputs of both PEs take this PE's directions.
  um_pe_value u_value (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_i       (vpe_in_i),
      .lock_dir_i (src_dir),
      .lock_zero_i(src_zero),
      .lock_sel_o (vpe_lock_sel_o),
      .src_dir_o  (src_dir),
      .src_zero_o (src_zero),
      .out_o      (vpe_out_o)
  );

  // Basis PE in lockstep with it
  um_pe_basis u_basis (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_i       (bpe_in_i),
      .lock_dir_i (src_dir),
      .lock_zero_i(src_zero),
      .lock_sel_o (bpe_lock_sel_o),
      .out_o      (bpe_out_o)
  );

  assign vpe_dir_o  = src_dir;
  assign vpe_zero_o = src_zero;

  `UM_ASSERT(pair_lock_local,
             bpe_in_i.ctrl.valid && bpe_in_i.ctrl.dsrc == DSRC_LOCK |-> bpe_in_i.ctrl.dir_pe == '0)

endmodule
