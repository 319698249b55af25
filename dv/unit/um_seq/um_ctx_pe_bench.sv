// Context memory with its PE arrays

module um_ctx_pe_bench
  import um_pkg::*;
  import um_step_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Steps
    input  logic        step_valid_i,
    input  um_step_t    step_i,
    output um_wb_t      wb_o,
    output um_wb_data_t wb_data_o,

    // Load data
    input um_cpx_t [NUM_BANKS-1:0] load_data_i,

    // Store data
    output logic                          store_valid_o,
    output um_store_tag_t                 store_tag_o,
    output um_cpx_t       [NUM_BANKS-1:0] store_v_o,
    output um_cpx_t       [NUM_BANKS-1:0] store_l_o,
    output um_cpx_t       [NUM_BANKS-1:0] store_p_o
);

  um_vpe_in_t  [NUM_VPE-1:0] vpe_in;
  um_vpe_out_t [NUM_VPE-1:0] vpe_out;
  um_dir_t     [NUM_VPE-1:0] vpe_dir;
  logic        [NUM_VPE-1:0] vpe_zero;
  um_bpe_in_t  [NUM_BPE-1:0] bpe_in;
  um_bpe_out_t [NUM_BPE-1:0] bpe_out;

  um_ctx u_ctx (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .step_valid_i  (step_valid_i),
    .step_i        (step_i),
    .wb_o          (wb_o),
    .wb_data_o     (wb_data_o),
    .load_data_i   (load_data_i),
    .vpe_in_o      (vpe_in),
    .vpe_out_i     (vpe_out),
    .bpe_in_o      (bpe_in),
    .bpe_out_i     (bpe_out),
    .store_valid_o (store_valid_o),
    .store_tag_o   (store_tag_o),
    .store_v_o     (store_v_o),
    .store_l_o     (store_l_o),
    .store_p_o     (store_p_o)
  );

  um_pev u_pev (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .in_i   (vpe_in),
    .out_o  (vpe_out),
    .dir_o  (vpe_dir),
    .zero_o (vpe_zero)
  );

  um_peb u_peb (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .in_i    (bpe_in),
    .vdir_i  (vpe_dir),
    .vzero_i (vpe_zero),
    .out_o   (bpe_out)
  );

  um_pe_lock_check u_pe_lock_check (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .vpe_in_i (vpe_in),
    .bpe_in_i (bpe_in)
  );

endmodule
