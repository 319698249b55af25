// Register file

module um_regs
  import um_pkg::*;
  import um_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite subordinate
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [              2:0] s_axil_awprot_i,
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
    input  logic [              2:0] s_axil_arprot_i,
    input  logic                     s_axil_arvalid_i,
    output logic                     s_axil_arready_o,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,

    // Rings
    output um_ring_cfg_t    [NUM_RINGS-1:0] ring_cfg_o,
    output logic            [NUM_RINGS-1:0] ring_start_o,
    output logic            [NUM_RINGS-1:0] ring_abort_o,
    input  um_ring_status_t [NUM_RINGS-1:0] ring_status_i,
    output um_glob_cfg_t                    glob_cfg_o,

    // Events
    input  logic                          cpl_event_valid_i,
    input  um_cpl_event_t                 cpl_event_i,
    input  logic          [NUM_RINGS-1:0] rec_error_i,
    output logic          [NUM_RINGS-1:0] irq_o,

    // Reset of the other units
    output logic core_rst_no
);

  `include "um_assert.svh"

  localparam int unsigned QUOTA_SUM_W = QUOTA_W + RING_W;
  localparam int unsigned REC_ERROR_INC_W = $clog2(NUM_RINGS + 1);
  localparam int unsigned CNT_LOW_W = CNT_W / 2;
  localparam int unsigned CNT_HIGH_W = CNT_W - CNT_LOW_W;
  localparam int unsigned RING_OFFSET_W = $clog2(REG_RING_STRIDE);
  localparam um_reg_addr_t RING_END = REG_RING_BASE + um_reg_addr_t'(NUM_RINGS * REG_RING_STRIDE);
  localparam um_reg_addr_t CNT_START = REG_CNT_BASE + um_reg_addr_t'(4 * CNT_FIRST);
  localparam um_reg_addr_t CNT_END = REG_CNT_BASE + um_reg_addr_t'(4 * CNT_LAST);
  localparam int unsigned CNT_VIEW_WORDS = 2 ** $clog2(CNT_LAST + 1);

  typedef struct packed {
    logic            mapped;
    logic            ring_sel;
    um_ring_t        ring;
    um_ring_offset_t offset;
  } um_decode_t;

  // Register port
  logic                                                   wr_valid;
  um_reg_addr_t                                           wr_addr;
  um_reg_data_t                                           wr_data;
  um_reg_strb_t                                           wr_strb;
  logic                                                   rd_valid;
  um_reg_addr_t                                           rd_addr;
  um_reg_data_t                                           rd_data;
  um_decode_t                                             wr_decode;
  um_decode_t                                             rd_decode;

  // Rings
  logic         [     NUM_RINGS-1:0]                      ring_wr_valid;
  logic         [     NUM_RINGS-1:0]                      ring_refused;
  logic         [     NUM_RINGS-1:0]                      ring_index_error;
  logic         [     NUM_RINGS-1:0]                      ring_busy;
  um_reg_data_t [     NUM_RINGS-1:0]                      ring_rd_data;
  logic         [   QUOTA_SUM_W-1:0]                      quota_sum;
  logic         [   QUOTA_SUM_W-1:0]                      quota_others;
  logic         [       QUOTA_W-1:0]                      quota_new;
  logic                                                   quota_accept;

  // Global registers
  logic         [   TOL_SHIFT_W-1:0]                      herm_shift_q;
  logic         [   TOL_SHIFT_W-1:0]                      defl_shift_q;
  logic         [   TOL_SHIFT_W-1:0]                      rank_shift_q;
  um_reg_data_t                                           tol_value;
  um_reg_data_t                                           tol_write;
  logic                                                   write_tol;
  logic                                                   write_cnt_clear;
  logic                                                   core_rst_q;

  // Counters
  logic         [CNT_LAST:CNT_FIRST][          CNT_W-1:0] count_q;
  logic         [CNT_LAST:CNT_FIRST][REC_ERROR_INC_W-1:0] count_event;
  logic         [CNT_LAST:CNT_FIRST][REC_ERROR_INC_W-1:0] count_inc;
  logic         [CNT_LAST:CNT_FIRST]                      count_clear;
  logic         [CNT_LAST:CNT_FIRST]                      clear_meets_increment;
  logic         [CNT_VIEW_WORDS-1:0][          CNT_W-1:0] count_view;

  // Decode an address for reads and writes
  function automatic um_decode_t decode(um_reg_addr_t addr);
    um_decode_t                            result;
    logic       [RING_OFFSET_W+RING_W-1:0] ring_addr;
    result = '0;
    ring_addr = (RING_OFFSET_W + RING_W)'(addr - REG_RING_BASE);
    result.offset = ring_addr[RING_OFFSET_W-1:0];
    result.ring = ring_addr[RING_OFFSET_W+:RING_W];
    if (addr[1:0] == 2'b00) begin
      if (addr >= REG_RING_BASE && addr < RING_END) begin
        result.ring_sel = 1'b1;
        result.mapped   = ring_offset_mapped(result.offset);
      end else begin
        result.mapped = (addr == REG_ID) || (addr == REG_GSTATUS) || (addr == REG_TOL) ||
                        (addr == REG_QUOTA_SUM) || (addr == REG_CNT_CLEAR) ||
                        (addr >= CNT_START && addr <= CNT_END);
      end
    end
    return result;
  endfunction

  um_regs_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .wr_valid_o      (wr_valid),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .wr_strb_o       (wr_strb),
      .wr_error_i      (!wr_decode.mapped),
      .rd_valid_o      (rd_valid),
      .rd_addr_o       (rd_addr),
      .rd_data_i       (rd_data),
      .rd_error_i      (!rd_decode.mapped)
  );

  assign wr_decode = decode(wr_addr);
  assign rd_decode = decode(rd_addr);

  // Check the quota sum with the merged value
  always_comb begin
    quota_sum = '0;
    for (int unsigned ring = 0; ring < NUM_RINGS; ring++) begin
      quota_sum = quota_sum + QUOTA_SUM_W'(ring_cfg_o[ring].quota);
    end
  end

  assign quota_new = wr_strb[0] ? wr_data[QUOTA_W-1:0] : ring_cfg_o[wr_decode.ring].quota;
  assign quota_others = quota_sum - QUOTA_SUM_W'(ring_cfg_o[wr_decode.ring].quota);
  assign quota_accept = (quota_others + QUOTA_SUM_W'(quota_new)) <= QUOTA_SUM_W'(QUOTA_LIMIT);

  // Rings
  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    assign ring_wr_valid[ring] = wr_valid && wr_decode.mapped && wr_decode.ring_sel &&
                                 (wr_decode.ring == um_ring_t'(ring));
    assign ring_busy[ring] = ring_status_i[ring].busy;

    um_regs_ring u_ring (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .wr_valid_i    (ring_wr_valid[ring]),
        .wr_offset_i   (wr_decode.offset),
        .wr_data_i     (wr_data),
        .wr_strb_i     (wr_strb),
        .quota_accept_i(quota_accept),
        .rd_offset_i   (rd_decode.offset),
        .rd_data_o     (ring_rd_data[ring]),
        .status_i      (ring_status_i[ring]),
        .rec_error_i   (rec_error_i[ring]),
        .cfg_o         (ring_cfg_o[ring]),
        .start_o       (ring_start_o[ring]),
        .abort_o       (ring_abort_o[ring]),
        .refused_o     (ring_refused[ring]),
        .index_error_o (ring_index_error[ring]),
        .irq_o         (irq_o[ring])
    );
  end

  // Decode global writes
  assign write_tol = wr_valid && (wr_addr == REG_TOL);
  assign write_cnt_clear = wr_valid && (wr_addr == REG_CNT_CLEAR);

  always_comb begin
    tol_value = '0;
    tol_value[TOL_HERM_LSB+:TOL_SHIFT_W] = herm_shift_q;
    tol_value[TOL_DEFL_LSB+:TOL_SHIFT_W] = defl_shift_q;
    tol_value[TOL_RANK_LSB+:TOL_SHIFT_W] = rank_shift_q;
  end

  assign tol_write = strb_merge(tol_value, wr_data, wr_strb);

  // Stage the reset of the other units
  // Their reset net reaches every register of the core, and its buffer tree
  // needs more than the part of the cycle that rst_ni's input delay leaves.
  // From a register it has the whole cycle. Assertion stays asynchronous,
  // and the release reaches the other units one cycle after this unit, so
  // they are out of reset before the first register write can reach them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_rst_q <= 1'b0;
    end else begin
      core_rst_q <= 1'b1;
    end
  end

  assign core_rst_no = core_rst_q;

  // Hold tolerances
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      herm_shift_q <= TOL_HERM_RESET;
      defl_shift_q <= TOL_DEFL_RESET;
      rank_shift_q <= TOL_RANK_RESET;
    end else if (write_tol) begin
      herm_shift_q <= tol_write[TOL_HERM_LSB+:TOL_SHIFT_W];
      defl_shift_q <= tol_write[TOL_DEFL_LSB+:TOL_SHIFT_W];
      rank_shift_q <= tol_write[TOL_RANK_LSB+:TOL_SHIFT_W];
    end
  end

  assign glob_cfg_o.herm_shift = herm_shift_q;
  assign glob_cfg_o.defl_shift = defl_shift_q;
  assign glob_cfg_o.rank_shift = rank_shift_q;

  // Collect counter events
  always_comb begin
    count_event = '0;
    for (int unsigned index = CNT_FIRST; index <= CNT_STATUS_LAST; index++) begin
      count_event[index] = REC_ERROR_INC_W'(cpl_event_valid_i &&
                                            (cpl_event_i.status == um_status_e'(index)));
    end
    count_event[CNT_REC_ERROR] = REC_ERROR_INC_W'($countones(rec_error_i));
    count_event[CNT_REFUSED] = REC_ERROR_INC_W'(|ring_refused);
    count_event[CNT_INDEX_ERROR] = REC_ERROR_INC_W'($countones(ring_index_error));
  end

  // Register events ahead of the adders
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_inc <= '0;
    end else begin
      count_inc <= count_event;
    end
  end

  // A clear also drops the increment waiting in count_inc, which belongs to the
  // cycle before the commit. An event of the commit cycle is added a cycle later
  // and is kept.
  // The upper half is formed for both carries of the lower half, so that the
  // carry out of the full add does not drive the saturation select.
  for (genvar index = CNT_FIRST; index <= CNT_LAST; index++) begin : g_count
    logic [   CNT_LOW_W:0] low_sum;
    logic [  CNT_HIGH_W:0] high_next;
    logic [CNT_HIGH_W-1:0] high;
    logic                  full;

    assign count_clear[index] = write_cnt_clear && wr_strb[index/8] && wr_data[index];
    assign clear_meets_increment[index] = count_clear[index] && (count_event[index] != '0);

    // Add the increment in two halves
    assign low_sum = {1'b0, count_q[index][CNT_LOW_W-1:0]} + (CNT_LOW_W + 1)'(count_inc[index]);
    assign high_next = {1'b0, count_q[index][CNT_W-1:CNT_LOW_W]} + (CNT_HIGH_W + 1)'(1);
    assign high = low_sum[CNT_LOW_W] ? high_next[CNT_HIGH_W-1:0]
                                     : count_q[index][CNT_W-1:CNT_LOW_W];
    assign full = low_sum[CNT_LOW_W] && high_next[CNT_HIGH_W];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[index] <= '0;
      end else if (count_clear[index]) begin
        count_q[index] <= '0;
      end else if (full) begin
        count_q[index] <= '1;
      end else begin
        count_q[index] <= {high, low_sum[CNT_LOW_W-1:0]};
      end
    end
  end

  // Pad counters to a power of two for the read index
  always_comb begin
    count_view = '0;
    count_view[CNT_LAST:CNT_FIRST] = count_q;
  end

  // Select read data
  always_comb begin
    rd_data = '0;
    if (!rd_decode.mapped) begin
      rd_data = '0;
    end else if (rd_decode.ring_sel) begin
      rd_data = ring_rd_data[rd_decode.ring];
    end else if (rd_addr == REG_ID) begin
      rd_data = ID_VALUE;
    end else if (rd_addr == REG_GSTATUS) begin
      rd_data[GSTATUS_IDLE_BIT] = !(|ring_busy);
      rd_data[GSTATUS_BUSY_LSB+:NUM_RINGS] = ring_busy;
      rd_data[GSTATUS_IRQ_LSB+:NUM_RINGS] = irq_o;
    end else if (rd_addr == REG_TOL) begin
      rd_data = tol_value;
    end else if (rd_addr == REG_QUOTA_SUM) begin
      rd_data = 32'(quota_sum);
    end else if (rd_addr >= CNT_START) begin
      rd_data = count_view[rd_addr[2+:$clog2(CNT_VIEW_WORDS)]];
    end
  end

  // Collect inputs and bits that no logic reads
  logic unused;
  assign unused = ^{s_axil_awprot_i, s_axil_arprot_i, cpl_event_i.ring, rd_valid,
                    tol_write[31:TOL_RANK_LSB + TOL_SHIFT_W],
                    tol_write[TOL_RANK_LSB-1:TOL_DEFL_LSB + TOL_SHIFT_W],
                    tol_write[TOL_DEFL_LSB-1:TOL_HERM_LSB + TOL_SHIFT_W]};

  // Keep reservations within the job table
  `UM_ASSERT(QuotaSumLimit, quota_sum <= QUOTA_SUM_W'(QUOTA_LIMIT))
  `UM_ASSERT(OneRefusalPerWrite, $onehot0(ring_refused))
  `UM_ASSERT(RefusedOnWrite, |ring_refused |-> wr_valid)
  `UM_ASSERT(StatusInRange, cpl_event_valid_i |-> 8'(cpl_event_i.status) < 8'(NUM_STATUS))
  `UM_ASSERT_KNOWN(IrqKnown, irq_o)
  `UM_ASSERT_KNOWN(StartKnown, ring_start_o)
  `UM_ASSERT_KNOWN(AbortKnown, ring_abort_o)

  `UM_COVER(ClearMeetsIncrement, |clear_meets_increment)

endmodule
