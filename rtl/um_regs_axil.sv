// Register port AXI4-Lite subordinate

module um_regs_axil
  import um_pkg::*;
  import um_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite subordinate
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic                     s_axil_awvalid_i,
    output logic                     s_axil_awready_o,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb_i,
    input  logic                     s_axil_wvalid_i,
    output logic                     s_axil_wready_o,
    output logic [              1:0] s_axil_bresp_o,
    output logic                     s_axil_bvalid_o,
    input  logic                     s_axil_bready_i,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic                     s_axil_arvalid_i,
    output logic                     s_axil_arready_o,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,

    // Register file side
    output logic         wr_valid_o,
    output um_reg_addr_t wr_addr_o,
    output um_reg_data_t wr_data_o,
    output um_reg_strb_t wr_strb_o,
    input  logic         wr_error_i,
    output logic         rd_valid_o,
    output um_reg_addr_t rd_addr_o,
    input  um_reg_data_t rd_data_i,
    input  logic         rd_error_i
);

  `include "um_assert.svh"

  logic               ready_q;
  logic               aw_held_q;
  um_reg_addr_t       aw_addr_q;
  logic               w_held_q;
  um_reg_data_t       w_data_q;
  um_reg_strb_t       w_strb_q;
  logic               b_valid_q;
  logic         [1:0] b_resp_q;
  logic               ar_held_q;
  um_reg_addr_t       ar_addr_q;
  logic               r_valid_q;
  logic         [1:0] r_resp_q;
  um_reg_data_t       r_data_q;
  logic               aw_fire;
  logic               w_fire;
  logic               b_fire;
  logic               ar_fire;
  logic               r_fire;
  logic               commit;

  // Raise ready after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign s_axil_awready_o = ready_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready_o = ready_q && !w_held_q && !b_valid_q;
  assign s_axil_arready_o = ready_q && !ar_held_q && !r_valid_q;

  assign aw_fire = s_axil_awvalid_i && s_axil_awready_o;
  assign w_fire = s_axil_wvalid_i && s_axil_wready_o;
  assign b_fire = b_valid_q && s_axil_bready_i;
  assign ar_fire = s_axil_arvalid_i && s_axil_arready_o;
  assign r_fire = r_valid_q && s_axil_rready_i;

  // Commit once address and data are held
  assign commit = aw_held_q && w_held_q;

  assign wr_valid_o = commit;
  assign wr_addr_o = aw_addr_q;
  assign wr_data_o = w_data_q;
  assign wr_strb_o = w_strb_q;

  // Hold write address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
    end else if (aw_fire) begin
      aw_held_q <= 1'b1;
      aw_addr_q <= s_axil_awaddr_i;
    end else if (commit) begin
      aw_held_q <= 1'b0;
    end
  end

  // Hold write data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_held_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
    end else if (w_fire) begin
      w_held_q <= 1'b1;
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end else if (commit) begin
      w_held_q <= 1'b0;
    end
  end

  // Answer the write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= AXI_RESP_OKAY;
    end else if (commit) begin
      b_valid_q <= 1'b1;
      b_resp_q  <= wr_error_i ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (b_fire) begin
      b_valid_q <= 1'b0;
    end
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o  = b_resp_q;

  // Hold read address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
    end else if (ar_fire) begin
      ar_held_q <= 1'b1;
      ar_addr_q <= s_axil_araddr_i;
    end else if (ar_held_q) begin
      ar_held_q <= 1'b0;
    end
  end

  assign rd_valid_o = ar_held_q;
  assign rd_addr_o  = ar_addr_q;

  // Answer the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_resp_q  <= AXI_RESP_OKAY;
      r_data_q  <= '0;
    end else if (ar_held_q) begin
      r_valid_q <= 1'b1;
      r_resp_q  <= rd_error_i ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      r_data_q  <= rd_error_i ? '0 : rd_data_i;
    end else if (r_fire) begin
      r_valid_q <= 1'b0;
    end
  end

  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rresp_o  = r_resp_q;
  assign s_axil_rdata_o  = r_data_q;

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(2)

  // Check that the manager holds requests
  `UM_ASSERT(
      AwValidHeld,
      s_axil_awvalid_i && !s_axil_awready_o |=> !since_reset_q[1] || s_axil_awvalid_i && $stable
      (s_axil_awaddr_i))
  `UM_ASSERT(WValidHeld,
             s_axil_wvalid_i && !s_axil_wready_o |=> !since_reset_q[1] || s_axil_wvalid_i && $stable
             (s_axil_wdata_i) && $stable(s_axil_wstrb_i))
  `UM_ASSERT(
      ArValidHeld,
      s_axil_arvalid_i && !s_axil_arready_o |=> !since_reset_q[1] || s_axil_arvalid_i && $stable
      (s_axil_araddr_i))

  // Check that responses wait to be taken
  `UM_ASSERT(BValidHeld,
             s_axil_bvalid_o && !s_axil_bready_i |=> !since_reset_q[1] || s_axil_bvalid_o && $stable
             (s_axil_bresp_o))
  `UM_ASSERT(RValidHeld,
             s_axil_rvalid_o && !s_axil_rready_i |=> !since_reset_q[1] || s_axil_rvalid_o && $stable
             (s_axil_rresp_o) && $stable(s_axil_rdata_o))

  // Check one write and one read at a time
  `UM_ASSERT(OneWrite, s_axil_bvalid_o |-> !s_axil_awready_o && !s_axil_wready_o)
  `UM_ASSERT(OneRead, (ar_held_q || s_axil_rvalid_o) |-> !s_axil_arready_o)
  `UM_ASSERT(CommitOnce, commit |=> !since_reset_q[1] || !commit)
  `UM_ASSERT(CommitAnswered, commit |=> !since_reset_q[1] || s_axil_bvalid_o)
  `UM_ASSERT(ReadAnswered, ar_fire |=> ##1 !since_reset_q[2] || s_axil_rvalid_o)

  // Check outputs are known
  `UM_ASSERT_KNOWN(AwReadyKnown, s_axil_awready_o)
  `UM_ASSERT_KNOWN(WReadyKnown, s_axil_wready_o)
  `UM_ASSERT_KNOWN(ArReadyKnown, s_axil_arready_o)
  `UM_ASSERT_KNOWN(BValidKnown, s_axil_bvalid_o)
  `UM_ASSERT_KNOWN(RValidKnown, s_axil_rvalid_o)

  `UM_COVER(WriteSameCycle, aw_fire && w_fire)
  `UM_COVER(WriteAddressFirst, aw_fire && !w_fire && !w_held_q)
  `UM_COVER(WriteDataFirst, w_fire && !aw_fire && !aw_held_q)

endmodule
