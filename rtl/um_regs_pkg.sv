// Register map definitions

package um_regs_pkg;

  typedef logic [11:0] um_reg_addr_t;
  typedef logic [6:0] um_ring_offset_t;
  typedef logic [31:0] um_reg_data_t;
  typedef logic [3:0] um_reg_strb_t;

  // Global offsets
  localparam um_reg_addr_t REG_ID = 12'h000;
  localparam um_reg_addr_t REG_GSTATUS = 12'h004;
  localparam um_reg_addr_t REG_TOL = 12'h008;
  localparam um_reg_addr_t REG_QUOTA_SUM = 12'h00C;
  localparam um_reg_addr_t REG_CNT_CLEAR = 12'h040;
  localparam um_reg_addr_t REG_CNT_BASE = 12'h080;

  // Ring blocks
  localparam um_reg_addr_t REG_RING_BASE = 12'h100;
  localparam int unsigned REG_RING_STRIDE = 'h80;

  // Ring offsets
  localparam um_ring_offset_t RING_SQ_BASE_LO = 7'h00;
  localparam um_ring_offset_t RING_SQ_BASE_HI = 7'h04;
  localparam um_ring_offset_t RING_SQ_SIZE = 7'h08;
  localparam um_ring_offset_t RING_SQ_PROD = 7'h0C;
  localparam um_ring_offset_t RING_SQ_CONS = 7'h10;
  localparam um_ring_offset_t RING_CQ_BASE_LO = 7'h14;
  localparam um_ring_offset_t RING_CQ_BASE_HI = 7'h18;
  localparam um_ring_offset_t RING_CQ_SIZE = 7'h1C;
  localparam um_ring_offset_t RING_CQ_PROD = 7'h20;
  localparam um_ring_offset_t RING_CQ_CONS = 7'h24;
  localparam um_ring_offset_t RING_WIN_BASE_LO = 7'h28;
  localparam um_ring_offset_t RING_WIN_BASE_HI = 7'h2C;
  localparam um_ring_offset_t RING_WIN_LIMIT_LO = 7'h30;
  localparam um_ring_offset_t RING_WIN_LIMIT_HI = 7'h34;
  localparam um_ring_offset_t RING_WEIGHT = 7'h38;
  localparam um_ring_offset_t RING_QUOTA = 7'h3C;
  localparam um_ring_offset_t RING_CTRL = 7'h40;
  localparam um_ring_offset_t RING_STATUS = 7'h44;
  localparam um_ring_offset_t RING_ERR_INDEX = 7'h48;
  localparam um_ring_offset_t RING_INT_STATUS = 7'h4C;
  localparam um_ring_offset_t RING_INT_ENABLE = 7'h50;
  localparam um_ring_offset_t RING_COAL_COUNT = 7'h54;
  localparam um_ring_offset_t RING_COAL_TIMER = 7'h58;
  localparam um_ring_offset_t RING_LAST = RING_COAL_TIMER;

  // ID value
  localparam logic [15:0] ID_MAGIC = 16'h554D;
  localparam logic [7:0] ID_MAJOR = 8'h01;
  localparam logic [7:0] ID_MINOR = 8'h00;
  localparam um_reg_data_t ID_VALUE = {ID_MAGIC, ID_MAJOR, ID_MINOR};

  // GSTATUS fields
  localparam int unsigned GSTATUS_IDLE_BIT = 0;
  localparam int unsigned GSTATUS_BUSY_LSB = 4;
  localparam int unsigned GSTATUS_IRQ_LSB = 8;

  // TOL fields
  localparam int unsigned TOL_SHIFT_W = 6;
  localparam int unsigned TOL_HERM_LSB = 0;
  localparam int unsigned TOL_DEFL_LSB = 8;
  localparam int unsigned TOL_RANK_LSB = 16;
  localparam logic [TOL_SHIFT_W-1:0] TOL_HERM_RESET = 6'd12;
  localparam logic [TOL_SHIFT_W-1:0] TOL_DEFL_RESET = 6'd18;
  localparam logic [TOL_SHIFT_W-1:0] TOL_RANK_RESET = 6'd13;

  // Counters, index k at REG_CNT_BASE + 4k
  localparam int unsigned CNT_FIRST = 1;
  localparam int unsigned CNT_STATUS_LAST = 12;
  localparam int unsigned CNT_REC_ERROR = 13;
  localparam int unsigned CNT_REFUSED = 14;
  localparam int unsigned CNT_INDEX_ERROR = 15;
  localparam int unsigned CNT_LAST = CNT_INDEX_ERROR;
  localparam int unsigned CNT_W = 32;

  // Address fields
  localparam int unsigned BASE_ALIGN_BITS = 5;
  localparam int unsigned ADDR_HI_W = 8;

  // Ring sizes
  localparam int unsigned LOG2_SIZE_W = 4;
  localparam logic [LOG2_SIZE_W-1:0] LOG2_SIZE_RESET = 4'd1;

  // Arbitration
  localparam int unsigned WEIGHT_W = 4;
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = 4'd1;
  localparam int unsigned QUOTA_W = 8;
  localparam int unsigned QUOTA_LIMIT = um_pkg::JOB_ENTRIES;

  // CTRL fields
  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_ABORT_BIT = 1;

  // STATUS fields
  localparam int unsigned STATUS_ENABLED_BIT = 0;
  localparam int unsigned STATUS_BUSY_BIT = 1;
  localparam int unsigned STATUS_ABORTING_BIT = 2;
  localparam int unsigned STATUS_ERROR_BIT = 3;
  localparam int unsigned STATUS_REFUSED_BIT = 4;

  // Interrupt causes
  localparam int unsigned INT_CPL_BIT = 0;
  localparam int unsigned INT_ERR_BIT = 1;
  localparam int unsigned INT_ABORT_DONE_BIT = 2;
  localparam int unsigned INT_W = 3;

  typedef logic [INT_W-1:0] um_int_t;

  // Coalescing
  localparam int unsigned COAL_COUNT_W = 8;
  localparam int unsigned COAL_TIMER_W = 24;
  localparam logic [COAL_COUNT_W-1:0] COAL_COUNT_RESET = 8'd1;
  localparam int unsigned COAL_PENDING_W = 16;

  // Mapped ring offsets
  function automatic logic ring_offset_mapped(um_ring_offset_t offset);
    return (offset[1:0] == 2'b00) && (offset <= RING_LAST);
  endfunction

  // Byte-strobe merge
  function automatic um_reg_data_t strb_mask(um_reg_strb_t strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic um_reg_data_t strb_merge(um_reg_data_t old_value, um_reg_data_t new_value,
                                              um_reg_strb_t strb);
    return (old_value & ~strb_mask(strb)) | (new_value & strb_mask(strb));
  endfunction

endpackage
