// Processing-element testbench top

module um_pe
  import um_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic [NUM_VPE*$bits(um_vpe_in_t)-1:0]  vpe_in_i,
  output logic [NUM_VPE*$bits(um_vpe_out_t)-1:0] vpe_out_o,
  output logic [NUM_VPE*DIR_W-1:0]              vpe_dir_o,
  output logic [NUM_VPE-1:0]                    vpe_zero_o,
  input  logic [NUM_BPE*$bits(um_bpe_in_t)-1:0]  bpe_in_i,
  output logic [NUM_BPE*$bits(um_bpe_out_t)-1:0] bpe_out_o
);

  um_vpe_in_t  [NUM_VPE-1:0] vpe_in;
  um_vpe_out_t [NUM_VPE-1:0] vpe_out;
  um_dir_t     [NUM_VPE-1:0] vpe_dir;
  um_bpe_in_t  [NUM_BPE-1:0] bpe_in;
  um_bpe_out_t [NUM_BPE-1:0] bpe_out;

  assign vpe_in = vpe_in_i;
  assign bpe_in = bpe_in_i;
  assign vpe_out_o = vpe_out;
  assign vpe_dir_o = vpe_dir;
  assign bpe_out_o = bpe_out;

  um_pev u_pev (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .in_i   (vpe_in),
    .out_o  (vpe_out),
    .dir_o  (vpe_dir),
    .zero_o (vpe_zero_o)
  );

  um_peb u_peb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .in_i   (bpe_in),
    .vdir_i (vpe_dir),
    .vzero_i(vpe_zero_o),
    .out_o  (bpe_out)
  );

  um_pe_lock_check u_lock_check (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .vpe_in_i(vpe_in),
    .bpe_in_i(bpe_in)
  );

endmodule
