// Register file testbench

module um_regs_tb;
  import um_pkg::*;
  import um_regs_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic                            clk;
  logic                            clk_run = 1'b0;
  logic                            rst_n;
  int                              commit_seen;
  logic [AXIL_ADDR_W-1:0]          awaddr;
  logic                            awvalid;
  logic                            awready;
  logic [AXIL_DATA_W-1:0]          wdata;
  logic [AXIL_DATA_W/8-1:0]        wstrb;
  logic                            wvalid;
  logic                            wready;
  logic [1:0]                      bresp;
  logic                            bvalid;
  logic                            bready;
  logic [AXIL_ADDR_W-1:0]          araddr;
  logic                            arvalid;
  logic                            arready;
  logic [AXIL_DATA_W-1:0]          rdata;
  logic [1:0]                      rresp;
  logic                            rvalid;
  logic                            rready;
  um_ring_cfg_t    [NUM_RINGS-1:0] ring_cfg;
  logic            [NUM_RINGS-1:0] ring_start;
  logic            [NUM_RINGS-1:0] ring_abort;
  um_ring_status_t [NUM_RINGS-1:0] ring_status;
  um_glob_cfg_t                    glob_cfg;
  logic                            cpl_event_valid;
  um_cpl_event_t                   cpl_event;
  logic            [NUM_RINGS-1:0] rec_error;
  logic            [NUM_RINGS-1:0] irq;
  logic                            core_rst_n;

  int unsigned cycle;
  int unsigned errors;
  int unsigned start_count [NUM_RINGS];
  int unsigned abort_count [NUM_RINGS];

  um_regs dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .s_axil_awaddr_i   (awaddr),
    .s_axil_awprot_i   (3'b000),
    .s_axil_awvalid_i  (awvalid),
    .s_axil_awready_o  (awready),
    .s_axil_wdata_i    (wdata),
    .s_axil_wstrb_i    (wstrb),
    .s_axil_wvalid_i   (wvalid),
    .s_axil_wready_o   (wready),
    .s_axil_bresp_o    (bresp),
    .s_axil_bvalid_o   (bvalid),
    .s_axil_bready_i   (bready),
    .s_axil_araddr_i   (araddr),
    .s_axil_arprot_i   (3'b000),
    .s_axil_arvalid_i  (arvalid),
    .s_axil_arready_o  (arready),
    .s_axil_rdata_o    (rdata),
    .s_axil_rresp_o    (rresp),
    .s_axil_rvalid_o   (rvalid),
    .s_axil_rready_i   (rready),
    .ring_cfg_o        (ring_cfg),
    .ring_start_o      (ring_start),
    .ring_abort_o      (ring_abort),
    .ring_status_i     (ring_status),
    .glob_cfg_o        (glob_cfg),
    .cpl_event_valid_i (cpl_event_valid),
    .cpl_event_i       (cpl_event),
    .rec_error_i       (rec_error),
    .irq_o             (irq),
    .core_rst_no       (core_rst_n)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever begin
      #5;
      clk = clk_run ? ~clk : 1'b0;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "um_regs_tb: watchdog after %0d cycles", cycle);
    end
  end

  // Count start and abort pulses
  always @(posedge clk) begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (rst_n && ring_start[ring]) start_count[ring]++;
      if (rst_n && ring_abort[ring]) abort_count[ring]++;
    end
  end

  // Check at the ports that CQ_CONS moves only over published records, or to 0 with a start
  um_ring_idx_t cons_seen[NUM_RINGS];
  um_ring_idx_t prod_seen[NUM_RINGS];

  always @(posedge clk or negedge rst_n) begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (!rst_n) begin
        cons_seen[ring] <= '0;
        prod_seen[ring] <= '0;
      end else if (ring_cfg[ring].cq_cons != cons_seen[ring] &&
          !(ring_start[ring] && ring_cfg[ring].cq_cons == '0) &&
          um_ring_idx_t'(ring_cfg[ring].cq_cons - cons_seen[ring]) >
          um_ring_idx_t'(prod_seen[ring] - cons_seen[ring])) begin
        errors++;
        $error("um_regs_tb: cycle %0d: ring %0d CQ_CONS moved from 0x%04h to 0x%04h, %s 0x%04h",
               cycle, ring, cons_seen[ring], ring_cfg[ring].cq_cons, "CQ_PROD", prod_seen[ring]);
      end
      if (rst_n) begin
        cons_seen[ring] <= ring_cfg[ring].cq_cons;
        prod_seen[ring] <= ring_status[ring].cq_prod;
      end
    end
  end

  function automatic um_reg_addr_t ring_reg(int ring, um_ring_offset_t offset);
    return REG_RING_BASE + um_reg_addr_t'(ring * REG_RING_STRIDE) + um_reg_addr_t'(offset);
  endfunction

  task automatic check(string what, logic [31:0] seen, logic [31:0] expected);
    if (seen !== expected) begin
      errors++;
      $error("um_regs_tb: cycle %0d: %s: seen 0x%08h, expected 0x%08h", cycle, what, seen,
             expected);
    end
  endtask

  // Write up to the handshakes, returning in the commit cycle
  task automatic write_start(um_reg_addr_t addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                             int order = 0);
    @(negedge clk);
    if (order == 2) begin
      wvalid = 1'b1;
      wdata = data;
      wstrb = strb;
      while (!wready) @(negedge clk);
      @(negedge clk);
      wvalid = 1'b0;
    end
    awvalid = 1'b1;
    awaddr = addr;
    if (order == 0) begin
      wvalid = 1'b1;
      wdata = data;
      wstrb = strb;
    end
    fork
      begin
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        if (order != 2) begin
          if (order == 1) begin
            @(negedge clk);
            @(negedge clk);
            wvalid = 1'b1;
            wdata = data;
            wstrb = strb;
          end
          while (!wready) @(negedge clk);
          @(negedge clk);
          wvalid = 1'b0;
        end
      end
    join
  endtask

  task automatic write_end(output logic [1:0] resp);
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(negedge clk);
  endtask

  task automatic write(um_reg_addr_t addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                       logic [1:0] expected_resp = AXI_RESP_OKAY, int order = 0);
    logic [1:0] resp;
    write_start(addr, data, strb, order);
    write_end(resp);
    check($sformatf("bresp of write 0x%03h", addr), 32'(resp), 32'(expected_resp));
  endtask

  task automatic read(um_reg_addr_t addr, output logic [31:0] data,
                      input logic [1:0] expected_resp = AXI_RESP_OKAY);
    @(negedge clk);
    arvalid = 1'b1;
    araddr = addr;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    data = rdata;
    check($sformatf("rresp of read 0x%03h", addr), 32'(rresp), 32'(expected_resp));
    @(negedge clk);
  endtask

  task automatic expect_reg(um_reg_addr_t addr, logic [31:0] expected);
    logic [31:0] data;
    read(addr, data);
    check($sformatf("read 0x%03h", addr), data, expected);
  endtask

  // Publish k records on a ring, returning in the cycle the index moves
  task automatic publish(int ring, int count);
    @(negedge clk);
    ring_status[ring].cq_prod = ring_status[ring].cq_prod + um_ring_idx_t'(count);
  endtask

  // Pulse the reset at power-up with the clock stopped low, then start the clock
  task automatic test_reset_no_clock;
    $display("um_regs_tb: reset at power-up with the clock stopped");
    #2;
    rst_n = 1'b0;
    #3;
    check("awready in a reset without a clock", 32'(awready), 0);
    check("irq in a reset without a clock", 32'(irq), 0);
    check("core reset in a reset without a clock", 32'(core_rst_n), 0);
    rst_n = 1'b1;
    #1;
    clk_run = 1'b1;
    repeat (4) @(negedge clk);
    check("irq after a reset without a clock", 32'(irq), 0);
    expect_reg(REG_ID, ID_VALUE);
  endtask

  task automatic test_reset;
    $display("um_regs_tb: reset and first access");
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check("awready in reset", 32'(awready), 0);
    check("wready in reset", 32'(wready), 0);
    check("arready in reset", 32'(arready), 0);
    check("irq in reset", 32'(irq), 0);
    check("core reset in reset", 32'(core_rst_n), 0);

    // Drive a write from the first edge after reset
    // The reset of the other units rises at that edge, so their first edge out
    // of reset comes one cycle after that of this unit.
    rst_n = 1'b1;
    #1;
    check("core reset before the first edge", 32'(core_rst_n), 0);
    @(posedge clk);
    #1;
    check("core reset after the first edge", 32'(core_rst_n), 1);
    awvalid = 1'b1;
    awaddr = REG_TOL;
    wvalid = 1'b1;
    wdata = 32'h0003_0201;
    wstrb = 4'hF;
    arvalid = 1'b1;
    araddr = REG_ID;
    check("awready first cycle", 32'(awready), 1);
    check("wready first cycle", 32'(wready), 1);
    check("arready first cycle", 32'(arready), 1);
    @(posedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    check("ID in first read", rdata, ID_VALUE);
    while (!bvalid) @(negedge clk);
    check("first write bresp", 32'(bresp), 32'(AXI_RESP_OKAY));
    @(negedge clk);
    expect_reg(REG_TOL, 32'h0003_0201);
    check("glob_cfg herm", 32'(glob_cfg.herm_shift), 1);
    write(REG_TOL, 32'h000D_120C);
  endtask

  task automatic test_reset_values;
    $display("um_regs_tb: reset values");
    expect_reg(REG_ID, 32'h554D_0100);
    expect_reg(REG_GSTATUS, 32'h0000_0001);
    expect_reg(REG_TOL, 32'h000D_120C);
    expect_reg(REG_QUOTA_SUM, 0);
    expect_reg(REG_CNT_CLEAR, 0);
    for (int k = CNT_FIRST; k <= CNT_LAST; k++) begin
      expect_reg(REG_CNT_BASE + um_reg_addr_t'(4 * k), 0);
    end
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      expect_reg(ring_reg(ring, RING_SQ_SIZE), 1);
      expect_reg(ring_reg(ring, RING_CQ_SIZE), 1);
      expect_reg(ring_reg(ring, RING_WEIGHT), 1);
      expect_reg(ring_reg(ring, RING_QUOTA), 0);
      expect_reg(ring_reg(ring, RING_CTRL), 0);
      expect_reg(ring_reg(ring, RING_STATUS), 0);
      expect_reg(ring_reg(ring, RING_COAL_COUNT), 1);
      expect_reg(ring_reg(ring, RING_COAL_TIMER), 0);
      expect_reg(ring_reg(ring, RING_WIN_LIMIT_LO), 0);
    end
  endtask

  task automatic test_decode;
    logic [31:0] data;
    $display("um_regs_tb: unmapped, unaligned and strobes");
    read(12'h010, data, AXI_RESP_SLVERR);
    check("unmapped read data", data, 0);
    read(12'h080, data, AXI_RESP_SLVERR);
    read(12'h302, data, AXI_RESP_SLVERR);
    read(ring_reg(1, 7'h5C), data, AXI_RESP_SLVERR);
    read(12'h009, data, AXI_RESP_SLVERR);
    write(12'h300, 32'hFFFF_FFFF, 4'hF, AXI_RESP_SLVERR);
    write(12'h00A, 32'hFFFF_FFFF, 4'hF, AXI_RESP_SLVERR);
    write(REG_ID, 32'h0, 4'hF, AXI_RESP_OKAY);
    expect_reg(REG_ID, ID_VALUE);

    // Address first, data first, strobes
    write(ring_reg(2, RING_WIN_BASE_LO), 32'h1234_5678, 4'hF, AXI_RESP_OKAY, 1);
    write(ring_reg(2, RING_WIN_LIMIT_LO), 32'h9ABC_DEF0, 4'hF, AXI_RESP_OKAY, 2);
    write(ring_reg(2, RING_WIN_BASE_LO), 32'hAAAA_BBBB, 4'b0101);
    expect_reg(ring_reg(2, RING_WIN_BASE_LO), 32'h12AA_56BB);
    expect_reg(ring_reg(2, RING_WIN_LIMIT_LO), 32'h9ABC_DEF0);
    write(ring_reg(2, RING_SQ_BASE_LO), 32'hFFFF_FFFF);
    expect_reg(ring_reg(2, RING_SQ_BASE_LO), 32'hFFFF_FFE0);
    write(ring_reg(2, RING_SQ_BASE_HI), 32'hFFFF_FF5A);
    check("sq_base", 32'(ring_cfg[2].sq_base >> 8), 32'h5AFF_FFFF);
  endtask

  task automatic test_quota;
    $display("um_regs_tb: quota sum check");
    write(ring_reg(0, RING_QUOTA), 64);
    write(ring_reg(1, RING_QUOTA), 60);
    write(ring_reg(2, RING_QUOTA), 5);
    expect_reg(ring_reg(2, RING_QUOTA), 0);
    expect_reg(ring_reg(2, RING_STATUS), 32'h10);
    expect_reg(REG_CNT_BASE + 4 * CNT_REFUSED, 1);
    write(ring_reg(2, RING_QUOTA), 4);
    expect_reg(REG_QUOTA_SUM, 128);
    write(ring_reg(1, RING_QUOTA), 56);
    write(ring_reg(3, RING_QUOTA), 4);
    expect_reg(REG_QUOTA_SUM, 128);
    write(ring_reg(0, RING_QUOTA), 200, 4'h2);
    expect_reg(ring_reg(0, RING_QUOTA), 64);
    write(ring_reg(2, RING_STATUS), 32'h10);
    expect_reg(ring_reg(2, RING_STATUS), 0);
    expect_reg(REG_CNT_BASE + 4 * CNT_REFUSED, 1);
  endtask

  task automatic test_enable;
    int unsigned starts;
    $display("um_regs_tb: enable refused while busy, locks, abort");
    write(ring_reg(1, RING_SQ_PROD), 7);
    write(ring_reg(1, RING_CQ_CONS), 5);
    expect_reg(ring_reg(1, RING_CQ_CONS), 0);
    ring_status[1].busy = 1'b1;
    starts = start_count[1];
    write(ring_reg(1, RING_CTRL), 1);
    expect_reg(ring_reg(1, RING_CTRL), 0);
    expect_reg(ring_reg(1, RING_STATUS), 32'h12);
    check("no start while busy", start_count[1], starts);
    expect_reg(ring_reg(1, RING_SQ_PROD), 7);

    // Locked while busy
    write(ring_reg(1, RING_CQ_SIZE), 4);
    expect_reg(ring_reg(1, RING_CQ_SIZE), 1);
    ring_status[1].busy = 1'b0;
    write(ring_reg(1, RING_CQ_SIZE), 0);
    expect_reg(ring_reg(1, RING_CQ_SIZE), 1);
    write(ring_reg(1, RING_CQ_SIZE), 4);
    expect_reg(ring_reg(1, RING_CQ_SIZE), 4);
    write(ring_reg(1, RING_STATUS), 32'h10);

    // Accepted enable clears the indices
    write(ring_reg(1, RING_CTRL), 1);
    check("one start", start_count[1], starts + 1);
    check("cfg enable", 32'(ring_cfg[1].enable), 1);
    expect_reg(ring_reg(1, RING_STATUS), 32'h01);
    expect_reg(ring_reg(1, RING_SQ_PROD), 0);
    expect_reg(ring_reg(1, RING_CQ_CONS), 0);
    write(ring_reg(1, RING_CTRL), 1);
    check("no start when enabled", start_count[1], starts + 1);
    write(ring_reg(1, RING_SQ_BASE_LO), 32'h100);
    expect_reg(ring_reg(1, RING_SQ_BASE_LO), 0);
    expect_reg(ring_reg(1, RING_STATUS), 32'h11);
    expect_reg(REG_CNT_BASE + 4 * CNT_REFUSED, 5);
    write(ring_reg(1, RING_STATUS), 32'h10);

    // Abort clears enable and raises ABORT_DONE at the fall
    write(ring_reg(1, RING_INT_ENABLE), 32'h4);
    write_start(ring_reg(1, RING_CTRL), 32'h3);
    @(negedge clk);
    check("abort pulse", 32'(ring_abort[1]), 1);
    ring_status[1].aborting = 1'b1;
    ring_status[1].busy = 1'b1;
    @(negedge clk);
    check("abort pulse ends", 32'(ring_abort[1]), 0);
    expect_reg(ring_reg(1, RING_STATUS), 32'h06);
    expect_reg(ring_reg(1, RING_INT_STATUS), 0);
    ring_status[1].aborting = 1'b0;
    ring_status[1].busy = 1'b0;
    repeat (2) @(negedge clk);
    check("irq after abort", 32'(irq[1]), 1);
    expect_reg(ring_reg(1, RING_INT_STATUS), 32'h4);
    write(ring_reg(1, RING_INT_STATUS), 32'h4);
    @(negedge clk);
    check("irq cleared", 32'(irq[1]), 0);

    // Abort of an idle ring
    write(ring_reg(1, RING_CTRL), 32'h2);
    repeat (3) @(negedge clk);
    expect_reg(ring_reg(1, RING_INT_STATUS), 32'h4);
    write(ring_reg(1, RING_INT_STATUS), 32'h7);
  endtask

  task automatic test_error;
    logic [1:0] resp;
    $display("um_regs_tb: record error, W1C against a new cause, counters");
    write(ring_reg(3, RING_CTRL), 1);
    check("ring 3 enabled", 32'(ring_cfg[3].enable), 1);

    // Record error clears enable, sets ERR and counts
    @(negedge clk);
    rec_error[3] = 1'b1;
    ring_status[3].error = 1'b1;
    ring_status[3].busy = 1'b1;
    ring_status[3].error_index = 16'd9;
    @(negedge clk);
    rec_error[3] = 1'b0;
    expect_reg(ring_reg(3, RING_CTRL), 0);
    expect_reg(ring_reg(3, RING_STATUS), 32'h0A);
    expect_reg(ring_reg(3, RING_ERR_INDEX), 9);
    expect_reg(ring_reg(3, RING_INT_STATUS), 32'h2);
    expect_reg(REG_CNT_BASE + 4 * CNT_REC_ERROR, 1);

    // W1C of ERR in the commit cycle of a new record error
    write_start(ring_reg(3, RING_INT_STATUS), 32'h2);
    rec_error[3] = 1'b1;
    @(negedge clk);
    rec_error[3] = 1'b0;
    write_end(resp);
    expect_reg(ring_reg(3, RING_INT_STATUS), 32'h2);
    expect_reg(REG_CNT_BASE + 4 * CNT_REC_ERROR, 2);
    write(ring_reg(3, RING_INT_STATUS), 32'h2);
    expect_reg(ring_reg(3, RING_INT_STATUS), 0);

    // Enable in the commit cycle of a record error is refused
    ring_status[3].busy = 1'b0;
    write_start(ring_reg(3, RING_CTRL), 1);
    rec_error[3] = 1'b1;
    @(negedge clk);
    rec_error[3] = 1'b0;
    write_end(resp);
    expect_reg(ring_reg(3, RING_CTRL), 0);
    expect_reg(ring_reg(3, RING_STATUS), 32'h18);
    write(ring_reg(3, RING_STATUS), 32'h10);
    write(ring_reg(3, RING_INT_STATUS), 32'h7);

    // Status counters, and a clear meeting an increment
    for (int k = 0; k < NUM_STATUS; k++) begin
      @(negedge clk);
      cpl_event_valid = 1'b1;
      cpl_event.status = um_status_e'(k);
      cpl_event.ring = um_ring_t'(k);
    end
    @(negedge clk);
    cpl_event_valid = 1'b0;
    for (int k = CNT_FIRST; k <= CNT_STATUS_LAST; k++) begin
      expect_reg(REG_CNT_BASE + um_reg_addr_t'(4 * k), 1);
    end
    write_start(REG_CNT_CLEAR, 32'h0000_0060);
    cpl_event_valid = 1'b1;
    cpl_event.status = ST_NONFINITE;
    @(negedge clk);
    cpl_event_valid = 1'b0;
    write_end(resp);
    expect_reg(REG_CNT_BASE + 4 * 5, 0);
    expect_reg(REG_CNT_BASE + 4 * 6, 1);
    expect_reg(REG_CNT_BASE + 4 * 7, 1);

    // Clears with an event one cycle before the commit and in the commit cycle
    begin
      int commit;
      clear_with_event(32'h0000_0100, ST_OK, -1);
      commit = commit_seen;
      $display("um_regs_tb: CNT_CLEAR commits at clock edge %0d of the write", commit);
      expect_reg(REG_CNT_BASE + 4 * 8, 0);
      for (int lead = 1; lead >= 0; lead--) begin
        clear_with_event(32'h0000_0100, ST_READ_ERROR, commit - 2 - lead);
        check($sformatf("clear commit seen with an event %0d cycles ahead", lead),
              32'(commit_seen), 32'(commit));
        expect_reg(REG_CNT_BASE + 4 * ST_READ_ERROR, (lead == 0) ? 1 : 0);
      end
    end
  endtask

  // Count clock edges from the start of a CNT_CLEAR write to its commit
  task automatic watch_commit();
    commit_seen = 0;
    for (int edge_count = 1; edge_count < 64; edge_count++) begin
      @(posedge clk);
      if (dut.write_cnt_clear) begin
        commit_seen = edge_count;
        break;
      end
    end
  endtask

  // Drive the event from the falling edge that precedes clock edge event_edge + 2
  task automatic clear_with_event(logic [31:0] mask, um_status_e status, int event_edge);
    fork
      write(REG_CNT_CLEAR, mask);
      watch_commit();
      begin
        for (int edge_count = 0; edge_count <= event_edge; edge_count++) begin
          @(negedge clk);
        end
        if (event_edge >= 0) begin
          cpl_event_valid = 1'b1;
          cpl_event.status = status;
          @(negedge clk);
          cpl_event_valid = 1'b0;
        end
      end
    join
  endtask

  // Clear a counter with events placed around the commit cycle
  // Inputs set at the j-th falling edge of the loop are sampled in cycle j. The commit cycle
  // is taken from the AW and W handshakes at the ports, not from inside the design.
  task automatic clear_around_events(int counter, int ring, int aw_cycle, int w_cycle,
                                     int offsets[$]);
    int commit;
    int bvalid_cycle;
    int expected;
    bit event_now;
    logic [31:0] count;
    string placed;

    // Load a count for the clear to remove
    write(REG_CNT_CLEAR, 32'(1) << counter);
    for (int k = 0; k < 3; k++) begin
      drive_counter_event(counter, ring, 1'b1);
      @(negedge clk);
      drive_counter_event(counter, ring, 1'b0);
    end
    expect_reg(REG_CNT_BASE + um_reg_addr_t'(4 * counter), 3);

    // Drive AW, W and the events cycle by cycle, and note the rise of BVALID
    commit = ((aw_cycle > w_cycle) ? aw_cycle : w_cycle) + 1;
    bvalid_cycle = -1;
    expected = 0;
    foreach (offsets[i]) begin
      if (offsets[i] >= 0) expected++;
    end
    for (int j = 0; j <= commit + 4; j++) begin
      @(negedge clk);
      awvalid = (j == aw_cycle);
      awaddr = REG_CNT_CLEAR;
      wvalid = (j == w_cycle);
      wdata = 32'(1) << counter;
      wstrb = 4'hF;
      event_now = 1'b0;
      foreach (offsets[i]) begin
        if (j == commit + offsets[i]) event_now = 1'b1;
      end
      drive_counter_event(counter, ring, event_now);
      #1;
      if (j == aw_cycle && !awready) begin
        errors++;
        $error("um_regs_tb: cycle %0d of the clear: AWREADY low on an idle port", j);
      end
      if (j == w_cycle && !wready) begin
        errors++;
        $error("um_regs_tb: cycle %0d of the clear: WREADY low on an idle port", j);
      end
      if (bvalid && bvalid_cycle < 0) bvalid_cycle = j;
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    drive_counter_event(counter, ring, 1'b0);

    // Check BVALID and the count left by the clear
    check($sformatf("BVALID cycle of a clear with AW in %0d and W in %0d", aw_cycle, w_cycle),
          32'(bvalid_cycle), 32'(commit + 1));
    placed = "";
    foreach (offsets[i]) placed = {placed, $sformatf(" %0d", offsets[i])};
    read(REG_CNT_BASE + um_reg_addr_t'(4 * counter), count);
    check($sformatf("counter %0d after a clear with events at%s cycles from its commit cycle",
                    counter, placed), count, 32'(expected));
  endtask

  task automatic drive_counter_event(int counter, int ring, bit active);
    if (counter == CNT_REC_ERROR) begin
      rec_error[ring] = active;
    end else begin
      cpl_event_valid = active;
      cpl_event.status = um_status_e'(counter);
      cpl_event.ring = um_ring_t'(ring);
    end
  endtask

  task automatic test_clear_alignment;
    int orders[3][2] = '{'{3, 3}, '{3, 5}, '{5, 3}};
    int counters[2] = '{int'(ST_WINDOW), CNT_REC_ERROR};
    $display("um_regs_tb: counter clear against events before, in and after its commit cycle");
    foreach (orders[i]) begin
      foreach (counters[c]) begin
        clear_around_events(counters[c], 2, orders[i][0], orders[i][1], '{-2});
        clear_around_events(counters[c], 2, orders[i][0], orders[i][1], '{-1});
        clear_around_events(counters[c], 2, orders[i][0], orders[i][1], '{0});
        clear_around_events(counters[c], 2, orders[i][0], orders[i][1], '{1});
        clear_around_events(counters[c], 2, orders[i][0], orders[i][1], '{2});
        clear_around_events(counters[c], 2, orders[i][0], orders[i][1], '{-1, 0});
        clear_around_events(counters[c], 2, orders[i][0], orders[i][1], '{0, 1});
        clear_around_events(counters[c], 2, orders[i][0], orders[i][1], '{-2, -1, 0, 1, 2});
      end
    end
    write(ring_reg(2, RING_INT_STATUS), 32'h7);
    expect_reg(ring_reg(2, RING_INT_STATUS), 0);
  endtask

  // Write CQ_CONS and check the job queue's copy in the commit cycle and the next, then the
  // readback and the index-error count. publish_now adds records in the commit cycle.
  int unsigned index_errors;

  task automatic write_cons(int ring, logic [15:0] data, bit accepted, logic [3:0] strb = 4'hF,
                            int publish_now = 0);
    um_ring_idx_t old_value;
    um_ring_idx_t new_value;
    logic [1:0] resp;
    string what;
    old_value = ring_cfg[ring].cq_cons;
    new_value = accepted ? um_ring_idx_t'(strb_merge(32'(old_value), 32'(data), strb)) : old_value;
    what = $sformatf("ring %0d CQ_CONS 0x%04h over 0x%04h with CQ_PROD 0x%04h", ring, data,
                     old_value, ring_status[ring].cq_prod + um_ring_idx_t'(publish_now));
    write_start(ring_reg(ring, RING_CQ_CONS), 32'(data), strb);
    ring_status[ring].cq_prod = ring_status[ring].cq_prod + um_ring_idx_t'(publish_now);
    check({what, ": commit cycle"}, 32'(dut.ring_wr_valid[ring]), 1);
    check({what, ": job queue copy in the commit cycle"}, 32'(ring_cfg[ring].cq_cons),
          32'(old_value));
    @(negedge clk);
    check({what, ": job queue copy after the commit cycle"}, 32'(ring_cfg[ring].cq_cons),
          32'(new_value));
    write_end(resp);
    if (!accepted) index_errors++;
    check({what, ": job queue copy at the response"}, 32'(ring_cfg[ring].cq_cons), 32'(new_value));
    expect_reg(ring_reg(ring, RING_CQ_CONS), 32'(new_value));
    expect_reg(REG_CNT_BASE + 4 * CNT_INDEX_ERROR, index_errors);
  endtask

  task automatic test_index_error;
    $display("um_regs_tb: completion consumer index writes");

    // The CQ_CONS of 5 written before any record was published was refused and counted once
    expect_reg(REG_CNT_BASE + 4 * CNT_INDEX_ERROR, 1);
    write(REG_CNT_CLEAR, 32'h0000_8000);
    index_errors = 0;
    write(ring_reg(1, RING_CQ_SIZE), 4);
    write(ring_reg(1, RING_CTRL), 1);
    repeat (5) publish(1, 8);

    // Consume published records, up to and including CQ_PROD
    write_cons(1, 30, 1'b1);
    write_cons(1, 30, 1'b1);
    write_cons(1, 40, 1'b1);
    write_cons(1, 40, 1'b1);

    // Refuse a value behind the register and one past CQ_PROD
    publish(1, 8);
    write_cons(1, 39, 1'b0);
    write_cons(1, 24, 1'b0);
    write_cons(1, 49, 1'b0);
    write_cons(1, 16'hFFFF, 1'b0);
    write_cons(1, 48, 1'b1);

    // Merge strobed bytes with the register before the check
    publish(1, 8);
    write_cons(1, 16'hAA36, 1'b1, 4'b0001);
    write_cons(1, 16'h0030, 1'b0, 4'b0001);
    write_cons(1, 16'h0100, 1'b0, 4'b0010);

    // Check against CQ_PROD as it reads in the commit cycle
    write_cons(1, 59, 1'b1, 4'hF, 3);
    fork
      write_cons(1, 62, 1'b0);
      begin
        repeat (3) @(negedge clk);
        ring_status[1].cq_prod = ring_status[1].cq_prod + 16'd3;
      end
    join
    write_cons(1, 62, 1'b1);
    expect_reg(REG_CNT_BASE + 4 * CNT_REFUSED, 6);

    // Move CQ_PROD near the wrap with force, because publishing 2^16 records takes too long
    write(ring_reg(1, RING_CTRL), 0);
    @(negedge clk);
    ring_status[1].cq_prod = 16'hFFF0;
    force dut.g_ring[1].u_ring.cq_prod_seen_q = 16'hFFF0;
    @(negedge clk);
    release dut.g_ring[1].u_ring.cq_prod_seen_q;
    write_cons(1, 16'hFFF0, 1'b1);
    publish(1, 8);
    publish(1, 8);
    publish(1, 4);

    // Writes across the 16-bit wrap, with CQ_CONS 0xFFF0 and CQ_PROD 0x0004
    write_cons(1, 16'hFFFC, 1'b1);
    write_cons(1, 16'hFFF8, 1'b0);
    write_cons(1, 16'h8000, 1'b0);
    write_cons(1, 16'h0005, 1'b0);
    write_cons(1, 16'hFFFF, 1'b1);
    write_cons(1, 16'h0004, 1'b1);
    write_cons(1, 16'hFFFF, 1'b0);
    publish(1, 8);
    write_cons(1, 16'h0000, 1'b0);
    write_cons(1, 16'h0008, 1'b1);

    // A late value from before a re-enable is refused and the ring runs on
    repeat (31) publish(1, 8);
    write_cons(1, 16'h0100, 1'b1);
    fork
      write(ring_reg(1, RING_CTRL), 1);
      begin
        while (!ring_start[1]) @(negedge clk);
        ring_status[1].cq_prod = '0;
      end
    join
    check("ring 1 enabled again", 32'(ring_cfg[1].enable), 1);
    expect_reg(ring_reg(1, RING_CQ_CONS), 0);
    publish(1, 3);
    write_cons(1, 16'h0100, 1'b0);
    write_cons(1, 16'h0003, 1'b1);

    // CNT_CLEAR bit 15 clears the count, and no refused index counts in CNT_REFUSED
    write(REG_CNT_CLEAR, 32'h0000_8000);
    expect_reg(REG_CNT_BASE + 4 * CNT_INDEX_ERROR, 0);
    expect_reg(REG_CNT_BASE + 4 * CNT_REFUSED, 6);
    expect_reg(ring_reg(1, RING_STATUS), 32'h01);
    write(ring_reg(1, RING_CTRL), 0);
  endtask

  task automatic test_coalescing;
    int unsigned start;
    $display("um_regs_tb: interrupt coalescing by count and timer");
    write(ring_reg(0, RING_CTRL), 1);
    write(ring_reg(0, RING_INT_ENABLE), 32'h1);

    // Default count of 1
    publish(0, 1);
    @(negedge clk);
    check("cpl not yet", 32'(dut.g_ring[0].u_ring.int_status_q[INT_CPL_BIT]), 0);
    @(negedge clk);
    check("cpl at p + 2", 32'(dut.g_ring[0].u_ring.int_status_q[INT_CPL_BIT]), 1);
    @(negedge clk);
    check("irq at p + 3", 32'(irq[0]), 1);
    write(ring_reg(0, RING_INT_STATUS), 32'h1);

    // Count of 5 with bursts of 2
    write(ring_reg(0, RING_COAL_COUNT), 5);
    publish(0, 2);
    publish(0, 2);
    repeat (4) @(negedge clk);
    check("cpl below count", 32'(dut.g_ring[0].u_ring.int_status_q[INT_CPL_BIT]), 0);
    publish(0, 2);
    repeat (2) @(negedge clk);
    check("cpl at count", 32'(dut.g_ring[0].u_ring.int_status_q[INT_CPL_BIT]), 1);
    write(ring_reg(0, RING_INT_STATUS), 32'h1);

    // Timer of 20 with the count path off
    write(ring_reg(0, RING_COAL_COUNT), 0);
    write(ring_reg(0, RING_COAL_TIMER), 20);
    publish(0, 1);
    start = cycle;
    while (!dut.g_ring[0].u_ring.int_status_q[INT_CPL_BIT]) @(negedge clk);
    check("timer delay", cycle - start, 22);
    write(ring_reg(0, RING_INT_STATUS), 32'h1);

    // Lowering the count below pending raises CPL at once
    write(ring_reg(0, RING_COAL_TIMER), 0);
    publish(0, 3);
    repeat (5) @(negedge clk);
    check("cpl held off", 32'(dut.g_ring[0].u_ring.int_status_q[INT_CPL_BIT]), 0);
    write(ring_reg(0, RING_COAL_COUNT), 2);
    @(negedge clk);
    check("cpl on lower count", 32'(dut.g_ring[0].u_ring.int_status_q[INT_CPL_BIT]), 1);
    write(ring_reg(0, RING_INT_STATUS), 32'h1);
  endtask

  // Counter and coalescing limits
  // The counters and the coalescing registers are preloaded near their limits
  // with force and release, because counting up to them takes 2^16 to 2^32 events.
  logic [CNT_W-1:0] preload;

  task automatic preload_counters(logic [CNT_W-1:0] value);
    @(negedge clk);
    preload = value;
    force dut.count_q = {(CNT_LAST - CNT_FIRST + 1) {preload}};
    @(negedge clk);
    release dut.count_q;
  endtask

  task automatic count_events(um_status_e status, int count);
    for (int k = 0; k < count; k++) begin
      @(negedge clk);
      cpl_event_valid = 1'b1;
      cpl_event.status = status;
    end
    @(negedge clk);
    cpl_event_valid = 1'b0;
  endtask

  task automatic test_limits;
    $display("um_regs_tb: counter carry and saturation, coalescing limits");

    // Carry from the low half of a counter into the high half
    preload_counters(32'h0000_FFFF);
    count_events(ST_BAD_MODE, 1);
    expect_reg(REG_CNT_BASE + 4 * ST_BAD_MODE, 32'h0001_0000);
    expect_reg(REG_CNT_BASE + 4 * ST_BAD_ORDER, 32'h0000_FFFF);

    // Saturate at all ones and stay there
    preload_counters(32'hFFFF_FFFE);
    count_events(ST_BAD_MODE, 3);
    expect_reg(REG_CNT_BASE + 4 * ST_BAD_MODE, 32'hFFFF_FFFF);
    expect_reg(REG_CNT_BASE + 4 * ST_BAD_ORDER, 32'hFFFF_FFFE);
    write(REG_CNT_CLEAR, 32'h0000_FFFE);
    expect_reg(REG_CNT_BASE + 4 * ST_BAD_MODE, 0);

    // Saturate the pending count with both coalescing paths off
    write(ring_reg(0, RING_COAL_COUNT), 0);
    write(ring_reg(0, RING_COAL_TIMER), 0);
    @(negedge clk);
    force dut.g_ring[0].u_ring.pending_q = 16'hFFF8;
    @(negedge clk);
    release dut.g_ring[0].u_ring.pending_q;
    publish(0, 15);
    repeat (3) @(negedge clk);
    check("pending saturated", 32'(dut.g_ring[0].u_ring.pending_q), 32'h0000_FFFF);
    check("no cpl with coalescing off", 32'(dut.g_ring[0].u_ring.int_status_q[INT_CPL_BIT]), 0);
    write(ring_reg(0, RING_COAL_COUNT), 1);
    @(negedge clk);
    check("cpl from the saturated count", 32'(dut.g_ring[0].u_ring.int_status_q[INT_CPL_BIT]),
          1);
    write(ring_reg(0, RING_INT_STATUS), 32'h1);

    // Hold the elapsed time at all ones, then meet a timer of all ones
    write(ring_reg(0, RING_COAL_COUNT), 0);
    publish(0, 1);
    @(negedge clk);
    force dut.g_ring[0].u_ring.elapsed_q = 24'hFF_FFFD;
    @(negedge clk);
    release dut.g_ring[0].u_ring.elapsed_q;
    repeat (4) @(negedge clk);
    check("elapsed held at all ones", 32'(dut.g_ring[0].u_ring.elapsed_q), 32'h00FF_FFFF);
    check("no cpl with the timer off", 32'(dut.g_ring[0].u_ring.int_status_q[INT_CPL_BIT]), 0);
    write(ring_reg(0, RING_COAL_TIMER), 32'h00FF_FFFF);
    repeat (2) @(negedge clk);
    check("cpl at the longest timer", 32'(dut.g_ring[0].u_ring.int_status_q[INT_CPL_BIT]), 1);
    write(ring_reg(0, RING_INT_STATUS), 32'h1);
  endtask

  // Pulse the reset inside a low phase of the clock while the interrupt is raised
  // and a write and a read are in flight
  task automatic test_reset_in_traffic;
    $display("um_regs_tb: reset without a clock edge in mid-traffic");
    write(ring_reg(0, RING_CTRL), 1);
    write(ring_reg(0, RING_COAL_TIMER), 0);
    write(ring_reg(0, RING_COAL_COUNT), 1);
    write(ring_reg(0, RING_INT_ENABLE), 32'h1);
    publish(0, 1);
    repeat (3) @(negedge clk);
    check("irq before the reset", 32'(irq[0]), 1);

    // Hand over a write and a read, then reset before the answers
    @(negedge clk);
    awvalid = 1'b1;
    awaddr = REG_TOL;
    wvalid = 1'b1;
    wdata = 32'h0003_0201;
    wstrb = 4'hF;
    arvalid = 1'b1;
    araddr = REG_ID;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    #1;
    rst_n = 1'b0;
    ring_status = '0;
    #3;
    check("irq in a reset without a clock edge", 32'(irq), 0);
    check("core reset in a reset without a clock edge", 32'(core_rst_n), 0);
    rst_n = 1'b1;

    // Run on from the reset values
    repeat (8) @(negedge clk);
    check("irq after the reset", 32'(irq), 0);
    check("core reset after the reset", 32'(core_rst_n), 1);
    check("bvalid after the reset", 32'(bvalid), 0);
    check("rvalid after the reset", 32'(rvalid), 0);
    expect_reg(REG_ID, ID_VALUE);
    expect_reg(ring_reg(0, RING_CTRL), 0);
  endtask

  // Run
  initial begin
    cycle = 0;
    errors = 0;
    awvalid = 1'b0;
    awaddr = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b1;
    arvalid = 1'b0;
    araddr = '0;
    rready = 1'b1;
    ring_status = '0;
    cpl_event_valid = 1'b0;
    cpl_event = '0;
    rec_error = '0;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      start_count[ring] = 0;
      abort_count[ring] = 0;
    end

    rst_n = 1'b1;
    test_reset_no_clock();
    test_reset();
    test_reset_values();
    test_decode();
    test_quota();
    test_enable();
    test_error();
    test_clear_alignment();
    test_index_error();
    test_coalescing();
    test_limits();
    test_reset_in_traffic();

    if (errors == 0) begin
      $display("um_regs_tb: 1 passed, 0 failed");
    end else begin
      $display("um_regs_tb: 0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

endmodule
