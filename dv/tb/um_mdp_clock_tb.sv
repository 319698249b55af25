// Clock-only bench of um_mdp

module um_mdp_clock_tb;
  import um_pkg::*;

  logic clk;
  logic rst_n;
  int unsigned cycles;

  um_mdp dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .m_axi_awid_o    (),
      .m_axi_awaddr_o  (),
      .m_axi_awlen_o   (),
      .m_axi_awsize_o  (),
      .m_axi_awburst_o (),
      .m_axi_awcache_o (),
      .m_axi_awprot_o  (),
      .m_axi_awvalid_o (),
      .m_axi_awready_i (1'b1),
      .m_axi_wdata_o   (),
      .m_axi_wstrb_o   (),
      .m_axi_wlast_o   (),
      .m_axi_wvalid_o  (),
      .m_axi_wready_i  (1'b1),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   ('0),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (),
      .m_axi_arid_o    (),
      .m_axi_araddr_o  (),
      .m_axi_arlen_o   (),
      .m_axi_arsize_o  (),
      .m_axi_arburst_o (),
      .m_axi_arcache_o (),
      .m_axi_arprot_o  (),
      .m_axi_arvalid_o (),
      .m_axi_arready_i (1'b1),
      .m_axi_rid_i     ('0),
      .m_axi_rdata_i   ('0),
      .m_axi_rresp_i   ('0),
      .m_axi_rlast_i   (1'b0),
      .m_axi_rvalid_i  (1'b0),
      .m_axi_rready_o  (),
      .s_axil_awaddr_i ('0),
      .s_axil_awprot_i ('0),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(),
      .s_axil_wdata_i  ('0),
      .s_axil_wstrb_i  ('0),
      .s_axil_wvalid_i (1'b0),
      .s_axil_wready_o (),
      .s_axil_bresp_o  (),
      .s_axil_bvalid_o (),
      .s_axil_bready_i (1'b1),
      .s_axil_araddr_i ('0),
      .s_axil_arprot_i ('0),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(),
      .s_axil_rdata_o  (),
      .s_axil_rresp_o  (),
      .s_axil_rvalid_o (),
      .s_axil_rready_i (1'b1),
      .irq_o           ()
  );

  // Clock the idle design for +cycles=N edges after reset
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 10_000;
    clk   = 1'b0;
    rst_n = 1'b1;
    #0.5ns rst_n = 1'b0;
    repeat (16) #1ns clk = ~clk;
    rst_n = 1'b1;
    repeat (2 * cycles) #1ns clk = ~clk;
    $display("clock bench: %0d cycles", cycles);
    $finish;
  end
endmodule
