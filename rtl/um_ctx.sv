// Context memory and crossbars

module um_ctx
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

    // Processing elements
    output um_vpe_in_t  [NUM_VPE-1:0] vpe_in_o,
    input  um_vpe_out_t [NUM_VPE-1:0] vpe_out_i,
    output um_bpe_in_t  [NUM_BPE-1:0] bpe_in_o,
    input  um_bpe_out_t [NUM_BPE-1:0] bpe_out_i,

    // Store data
    output logic                          store_valid_o,
    output um_store_tag_t                 store_tag_o,
    output um_cpx_t       [NUM_BANKS-1:0] store_v_o,
    output um_cpx_t       [NUM_BANKS-1:0] store_l_o,
    output um_cpx_t       [NUM_BANKS-1:0] store_p_o
);

  `include "um_assert.svh"

  localparam int unsigned SCALAR_WORDS = NUM_CTX * SCALARS_PER_CTX / SCALAR_BANKS;
  localparam int unsigned DIR_WORDS = NUM_CTX * DIRS_PER_CTX / DIR_BANKS;
  localparam int unsigned SCALAR_ADDR_W = CTX_W + SCALAR_HI_W;
  localparam int unsigned DIR_ADDR_W = CTX_W + DIR_HI_W;

  // Stop on unequal PE arrays
  // pick_result reads the basis PE results with the value PE index.
  if (NUM_BPE != NUM_VPE) begin : g_pe_count_check
    $fatal(1, "um_ctx: NUM_BPE (%0d) must equal NUM_VPE (%0d)", NUM_BPE, NUM_VPE);
  end

  um_step_issue_t issue;
  um_step_write_t write;

  assign issue = step_i.issue;
  assign write = step_i.write;

  // Read ports
  logic    [    NUM_MEMS-1:0][    NUM_BANKS-1:0]             rd_en;
  logic    [    NUM_MEMS-1:0][    NUM_BANKS-1:0][WORD_W-1:0] rd_word;
  um_cpx_t [    NUM_MEMS-1:0][    NUM_BANKS-1:0]             rd_data;
  logic    [SCALAR_BANKS-1:0]                                scalar_rd_en;
  logic    [SCALAR_BANKS-1:0][SCALAR_ADDR_W-1:0]             scalar_rd_addr;
  um_flt_t [SCALAR_BANKS-1:0]                                scalar_rd_data;
  logic    [   DIR_BANKS-1:0]                                dir_rd_en;
  logic    [   DIR_BANKS-1:0][   DIR_ADDR_W-1:0]             dir_rd_addr;
  um_dir_t [   DIR_BANKS-1:0]                                dir_rd_data;

  // Read data after forwarding
  um_cpx_t [    NUM_MEMS-1:0][    NUM_BANKS-1:0]             fwd_data;
  um_flt_t [SCALAR_BANKS-1:0]                                scalar_fwd_data;
  um_dir_t [   DIR_BANKS-1:0]                                dir_fwd_data;
  logic                                                      next_ctx_hit;
  logic                                                      wr_ctx_hit;

  // Write ports
  logic [NUM_MEMS-1:0][NUM_BANKS-1:0] wr_re_d, wr_re_q;
  logic [NUM_MEMS-1:0][NUM_BANKS-1:0] wr_im_d, wr_im_q;
  logic [NUM_MEMS-1:0][NUM_BANKS-1:0][WORD_W-1:0] wr_word_d, wr_word_q;
  um_cpx_t [NUM_MEMS-1:0][NUM_BANKS-1:0] wr_data_d, wr_data_q;
  logic [SCALAR_BANKS-1:0] scalar_wr_d, scalar_wr_q;
  logic [SCALAR_BANKS-1:0][SCALAR_ADDR_W-1:0] scalar_addr_d, scalar_addr_q;
  um_flt_t [SCALAR_BANKS-1:0] scalar_data_d, scalar_data_q;
  um_gmd_src_e [SCALAR_BANKS-1:0] scalar_tag_d, scalar_tag_q;
  logic [DIR_BANKS-1:0] dir_wr_d, dir_wr_q;
  logic [DIR_BANKS-1:0][DIR_ADDR_W-1:0] dir_addr_d, dir_addr_q;
  um_dir_t [DIR_BANKS-1:0] dir_data_d, dir_data_q;

  // Operand stage
  logic                       op_valid_q;
  um_vpe_step_t [NUM_VPE-1:0] vpe_step_q;
  um_bpe_step_t [NUM_BPE-1:0] bpe_step_q;
  um_vpe_in_t [NUM_VPE-1:0] vpe_in_d, vpe_in_q;
  um_bpe_in_t [NUM_BPE-1:0] bpe_in_d, bpe_in_q;
  logic          [  NUM_VPE-1:0] vpe_valid_q;
  logic          [  NUM_BPE-1:0] bpe_valid_q;

  // Store stage
  logic                          store_read_q;
  um_store_tag_t                 store_read_tag_q;
  logic                          store_valid_q;
  um_store_tag_t                 store_tag_q;
  um_cpx_t       [NUM_BANKS-1:0] store_v_q;
  um_cpx_t       [NUM_BANKS-1:0] store_l_q;
  um_cpx_t       [NUM_BANKS-1:0] store_p_q;

  um_wb_t                        wb_q;
  logic                          wb_decide_q;

  // Sources of the crossbar inputs
  // Each input is built only for the sources that the sequencer gives it. A
  // source outside the set reads as zero, which the assertions below rule out.
  typedef struct packed {
    logic value;
    logic left;
    logic right_re;
    logic right_im;
    logic scalar;
  } operand_set_t;

  typedef struct packed {
    logic value_x;
    logic value_y;
    logic value_z;
    logic basis_x;
    logic basis_y;
    logic one;
    logic load;
  } result_set_t;

  localparam operand_set_t VALUE_X_OPERANDS = '{
      value: 1'b1,
      right_re: 1'b1,
      scalar: 1'b1,
      default: 1'b0
  };
  localparam operand_set_t VALUE_Y_OPERANDS = '{
      value: 1'b1,
      right_re: 1'b1,
      right_im: 1'b1,
      scalar: 1'b1,
      default: 1'b0
  };
  localparam operand_set_t VALUE_Z_OPERANDS = '{scalar: 1'b1, default: 1'b0};
  localparam operand_set_t BASIS_OPERANDS = '{
      left: 1'b1,
      right_re: 1'b1,
      right_im: 1'b1,
      default: 1'b0
  };

  // Result sets of the real and imaginary parts of each memory
  localparam result_set_t VALUE_RESULTS = '{
      value_x: 1'b1,
      value_y: 1'b1,
      load: 1'b1,
      default: 1'b0
  };
  localparam result_set_t LEFT_RE_RESULTS = '{
      basis_x: 1'b1,
      basis_y: 1'b1,
      one: 1'b1,
      default: 1'b0
  };
  localparam result_set_t LEFT_IM_RESULTS = '{basis_x: 1'b1, basis_y: 1'b1, default: 1'b0};
  localparam result_set_t RIGHT_RE_RESULTS = '{
      value_x: 1'b1,
      basis_x: 1'b1,
      basis_y: 1'b1,
      one: 1'b1,
      default: 1'b0
  };
  localparam result_set_t RIGHT_IM_RESULTS = '{
      value_y: 1'b1,
      basis_x: 1'b1,
      basis_y: 1'b1,
      default: 1'b0
  };
  localparam result_set_t SCALAR_RESULTS = '{
      value_x: 1'b1,
      value_y: 1'b1,
      value_z: 1'b1,
      default: 1'b0
  };
  localparam result_set_t [NUM_MEMS-1:0][1:0] MEM_RESULTS = '{
      '{RIGHT_IM_RESULTS, RIGHT_RE_RESULTS},
      '{LEFT_IM_RESULTS, LEFT_RE_RESULTS},
      '{VALUE_RESULTS, VALUE_RESULTS}
  };

  // Operand of one PE input
  function automatic um_flt_t pick_operand(um_src_t src, operand_set_t allowed,
                                           um_cpx_t [NUM_MEMS-1:0][NUM_BANKS-1:0] data,
                                           um_flt_t [SCALAR_BANKS-1:0] scalars);
    logic re;
    logic im;
    re = !src.im;
    im = src.im;
    return ({FLT_W{allowed.value && src.kind == SRC_V && re}} & data[MEM_V][src.bank].re)
         | ({FLT_W{allowed.value && src.kind == SRC_V && im}} & data[MEM_V][src.bank].im)
         | ({FLT_W{allowed.left && src.kind == SRC_L && re}} & data[MEM_L][src.bank].re)
         | ({FLT_W{allowed.left && src.kind == SRC_L && im}} & data[MEM_L][src.bank].im)
         | ({FLT_W{allowed.right_re && src.kind == SRC_P && re}} & data[MEM_P][src.bank].re)
         | ({FLT_W{allowed.right_im && src.kind == SRC_P && im}} & data[MEM_P][src.bank].im)
         | ({FLT_W{allowed.scalar && src.kind == SRC_SCALAR}}
            & scalars[src.bank[SCALAR_BANK_W-1:0]]);
  endfunction

  // Source in an operand set
  function automatic logic operand_allowed(um_src_kind_e kind, logic im, operand_set_t allowed);
    return kind == SRC_ZERO || (kind == SRC_V && allowed.value) || (kind == SRC_L && allowed.left)
        || (kind == SRC_P && !im && allowed.right_re) || (kind == SRC_P && im && allowed.right_im)
        || (kind == SRC_SCALAR && allowed.scalar);
  endfunction

  // Result for one part of a word
  // The select is decoded into one line per source and PE, and the lines
  // gate an OR of the results, so the select passes two gates before the
  // wide lines. The select comes through an input port with little time left.
  function automatic um_flt_t pick_result(um_wsrc_e source, logic basis, um_pe_idx_t pe,
                                          result_set_t allowed, um_vpe_out_t [NUM_VPE-1:0] vpe_out,
                                          um_bpe_out_t [NUM_BPE-1:0] bpe_out, um_flt_t load);
    logic [NUM_VPE-1:0] pe_hot;
    logic               value_x;
    logic               value_y;
    logic               value_z;
    logic               basis_x;
    logic               basis_y;
    logic [  FLT_W-1:0] picked;
    pe_hot = NUM_VPE'(1) << pe;
    value_x = allowed.value_x && source == WS_X && !basis;
    value_y = allowed.value_y && source == WS_Y && !basis;
    value_z = allowed.value_z && source == WS_Z;
    basis_x = allowed.basis_x && source == WS_X && basis;
    basis_y = allowed.basis_y && source == WS_Y && basis;
    picked  = ({FLT_W{allowed.one && source == WS_ONE}} & FLT_ONE)
            | ({FLT_W{allowed.load && source == WS_LOAD}} & load);
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      picked |= {FLT_W{value_x && pe_hot[p]}} & vpe_out[p].x;
      picked |= {FLT_W{value_y && pe_hot[p]}} & vpe_out[p].y;
      picked |= {FLT_W{value_z && pe_hot[p]}} & vpe_out[p].z;
      picked |= {FLT_W{basis_x && pe_hot[p]}} & bpe_out[p].x;
      picked |= {FLT_W{basis_y && pe_hot[p]}} & bpe_out[p].y;
    end
    return um_flt_t'(picked);
  endfunction

  // Result select in a result set
  function automatic logic result_allowed(um_wsrc_e source, logic basis, result_set_t allowed);
    return source == WS_ZERO || (source == WS_X && !basis && allowed.value_x)
        || (source == WS_Y && !basis && allowed.value_y) || (source == WS_Z && allowed.value_z)
        || (source == WS_X && basis && allowed.basis_x) || (source == WS_Y && basis && allowed.basis_y)
        || (source == WS_ONE && allowed.one) || (source == WS_LOAD && allowed.load);
  endfunction

  // Read addresses of the issued step
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        rd_en[m][b]   = step_valid_i && issue.bank[m][b].en;
        rd_word[m][b] = issue.bank[m][b].word;
      end
    end
    for (int unsigned k = 0; k < SCALAR_BANKS; k++) begin
      scalar_rd_en[k]   = step_valid_i && issue.scalar[k].en;
      scalar_rd_addr[k] = {issue.ctx, issue.scalar[k].hi};
    end
    for (int unsigned k = 0; k < DIR_BANKS; k++) begin
      dir_rd_en[k]   = step_valid_i && issue.dir[k].en;
      dir_rd_addr[k] = {issue.ctx, issue.dir[k].hi};
    end
  end

  // Compare the context of the reads with both writes once for all banks
  assign next_ctx_hit = (issue.ctx == write.ctx);
  assign wr_ctx_hit   = (issue.ctx == wb_q.ctx);

  // Memories
  // A read forwards the writes that land at the end of its own cycle and of
  // the next, so a dependent step can issue STEP_FWD_DEPTH cycles before the
  // write of its operands has landed.
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    um_ctx_mem u_mem (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en[m]),
        .rd_word_i(rd_word[m]),
        .rd_data_o(rd_data[m]),
        .wr_re_i  (wr_re_q[m]),
        .wr_im_i  (wr_im_q[m]),
        .wr_word_i(wr_word_q[m]),
        .wr_data_i(wr_data_q[m])
    );

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      um_ctx_fwd #(
          .WIDTH  (CPX_W),
          .PARTS  (2),
          .DEPTH  (BANK_WORDS),
          .UPPER_W(0)
      ) u_fwd (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .rd_en_i     (rd_en[m][b]),
          .rd_addr_i   (rd_word[m][b]),
          .next_en_i   ({wr_im_d[m][b], wr_re_d[m][b]}),
          .next_addr_i (write.bank[m][b].word),
          .next_upper_i(1'b1),
          .wr_en_i     ({wr_im_q[m][b], wr_re_q[m][b]}),
          .wr_addr_i   (wr_word_q[m][b]),
          .wr_data_i   (wr_data_q[m][b]),
          .wr_upper_i  (1'b1),
          .mem_data_i  (rd_data[m][b]),
          .rd_data_o   (fwd_data[m][b])
      );
    end
  end

  // Scalar file
  for (genvar k = 0; k < SCALAR_BANKS; k++) begin : g_scalar
    um_ram_1r1w #(
        .WIDTH(FLT_W),
        .DEPTH(SCALAR_WORDS)
    ) u_bank (
        .clk_i    (clk_i),
        .rd_en_i  (scalar_rd_en[k]),
        .rd_addr_i(scalar_rd_addr[k]),
        .rd_data_o(scalar_rd_data[k]),
        .wr_en_i  (scalar_wr_q[k]),
        .wr_addr_i(scalar_addr_q[k]),
        .wr_data_i(scalar_data_q[k])
    );

    um_ctx_fwd #(
        .WIDTH  (FLT_W),
        .PARTS  (1),
        .DEPTH  (SCALAR_WORDS),
        .UPPER_W(CTX_W)
    ) u_fwd (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rd_en_i     (scalar_rd_en[k]),
        .rd_addr_i   (scalar_rd_addr[k]),
        .next_en_i   (scalar_wr_d[k]),
        .next_addr_i (scalar_addr_d[k]),
        .next_upper_i(next_ctx_hit),
        .wr_en_i     (scalar_wr_q[k]),
        .wr_addr_i   (scalar_addr_q[k]),
        .wr_data_i   (scalar_data_q[k]),
        .wr_upper_i  (wr_ctx_hit),
        .mem_data_i  (scalar_rd_data[k]),
        .rd_data_o   (scalar_fwd_data[k])
    );
  end

  // Direction store
  for (genvar k = 0; k < DIR_BANKS; k++) begin : g_dir
    um_ram_1r1w #(
        .WIDTH(DIR_W),
        .DEPTH(DIR_WORDS)
    ) u_bank (
        .clk_i    (clk_i),
        .rd_en_i  (dir_rd_en[k]),
        .rd_addr_i(dir_rd_addr[k]),
        .rd_data_o(dir_rd_data[k]),
        .wr_en_i  (dir_wr_q[k]),
        .wr_addr_i(dir_addr_q[k]),
        .wr_data_i(dir_data_q[k])
    );

    um_ctx_fwd #(
        .WIDTH  (DIR_W),
        .PARTS  (1),
        .DEPTH  (DIR_WORDS),
        .UPPER_W(CTX_W)
    ) u_fwd (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rd_en_i     (dir_rd_en[k]),
        .rd_addr_i   (dir_rd_addr[k]),
        .next_en_i   (dir_wr_d[k]),
        .next_addr_i (dir_addr_d[k]),
        .next_upper_i(next_ctx_hit),
        .wr_en_i     (dir_wr_q[k]),
        .wr_addr_i   (dir_addr_q[k]),
        .wr_data_i   (dir_data_q[k]),
        .wr_upper_i  (wr_ctx_hit),
        .mem_data_i  (dir_rd_data[k]),
        .rd_data_o   (dir_fwd_data[k])
    );
  end

  // Hold PE controls while the banks are read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q   <= 1'b0;
      store_read_q <= 1'b0;
    end else begin
      op_valid_q   <= step_valid_i && (issue.kind == STEP_COMPUTE);
      store_read_q <= step_valid_i && (issue.kind == STEP_STORE);
    end
  end

  always_ff @(posedge clk_i) begin
    vpe_step_q <= issue.vpe;
    bpe_step_q <= issue.bpe;
    store_read_tag_q <= '{ctx: issue.ctx, step: issue.index, last: issue.last};
  end

  // Route operands to the PEs
  always_comb begin
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      vpe_in_d[p].ctrl = vpe_step_q[p].ctrl;
      vpe_in_d[p].ctrl.valid = op_valid_q && vpe_step_q[p].ctrl.valid;
      vpe_in_d[p].x = pick_operand(vpe_step_q[p].x, VALUE_X_OPERANDS, fwd_data, scalar_fwd_data);
      vpe_in_d[p].y = pick_operand(vpe_step_q[p].y, VALUE_Y_OPERANDS, fwd_data, scalar_fwd_data);
      vpe_in_d[p].z = pick_operand(vpe_step_q[p].z, VALUE_Z_OPERANDS, fwd_data, scalar_fwd_data);
      vpe_in_d[p].dir = dir_fwd_data[vpe_step_q[p].dir_bank];
    end
    for (int unsigned p = 0; p < NUM_BPE; p++) begin
      bpe_in_d[p].ctrl = bpe_step_q[p].ctrl;
      bpe_in_d[p].ctrl.valid = op_valid_q && bpe_step_q[p].ctrl.valid;
      bpe_in_d[p].x = pick_operand(bpe_step_q[p].x, BASIS_OPERANDS, fwd_data, scalar_fwd_data);
      bpe_in_d[p].y = pick_operand(bpe_step_q[p].y, BASIS_OPERANDS, fwd_data, scalar_fwd_data);
      bpe_in_d[p].dir = dir_fwd_data[bpe_step_q[p].dir_bank];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vpe_valid_q <= '0;
      bpe_valid_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_VPE; p++) begin
        vpe_valid_q[p] <= vpe_in_d[p].ctrl.valid;
      end
      for (int unsigned p = 0; p < NUM_BPE; p++) begin
        bpe_valid_q[p] <= bpe_in_d[p].ctrl.valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    vpe_in_q <= vpe_in_d;
    bpe_in_q <= bpe_in_d;
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      vpe_in_o[p] = vpe_in_q[p];
      vpe_in_o[p].ctrl.valid = vpe_valid_q[p];
    end
    for (int unsigned p = 0; p < NUM_BPE; p++) begin
      bpe_in_o[p] = bpe_in_q[p];
      bpe_in_o[p].ctrl.valid = bpe_valid_q[p];
    end
  end

  // Deliver store steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_valid_q <= 1'b0;
    end else begin
      store_valid_q <= store_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    store_tag_q <= store_read_tag_q;
    store_v_q   <= fwd_data[MEM_V];
    store_l_q   <= fwd_data[MEM_L];
    store_p_q   <= fwd_data[MEM_P];
  end

  assign store_valid_o = store_valid_q;
  assign store_tag_o = store_tag_q;
  assign store_v_o = store_v_q;
  assign store_l_o = store_l_q;
  assign store_p_o = store_p_q;

  // Route results to the write ports
  // A bank's write word is zero when the bank is not written. The sequencer
  // gives every bank the same upper word bits, and without the enable in it
  // synthesis of the whole design merges those registers of all 48 banks into
  // one, which then drives every macro and the EVD copy through one net.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        wr_re_d[m][b] = write.valid && write.bank[m][b].re.en;
        wr_im_d[m][b] = write.valid && write.bank[m][b].im.en;
        wr_word_d[m][b] = (wr_re_d[m][b] || wr_im_d[m][b]) ? write.bank[m][b].word : '0;
        wr_data_d[m][b].re = pick_result(
          write.bank[m][b].re.src,
          write.bank[m][b].re.basis,
          write.bank[m][b].re.pe,
          MEM_RESULTS[m][0],
          vpe_out_i,
          bpe_out_i,
          load_data_i[b].re
        );
        wr_data_d[m][b].im = pick_result(
          write.bank[m][b].im.src,
          write.bank[m][b].im.basis,
          write.bank[m][b].im.pe,
          MEM_RESULTS[m][1],
          vpe_out_i,
          bpe_out_i,
          load_data_i[b].im
        );
      end
    end
    for (int unsigned k = 0; k < SCALAR_BANKS; k++) begin
      scalar_wr_d[k] = write.valid && write.scalar[k].sel.en;
      scalar_addr_d[k] = {write.ctx, write.scalar[k].hi};
      scalar_tag_d[k] = scalar_wr_d[k] ? write.scalar[k].tag : GMD_SRC_NONE;
      scalar_data_d[k] = pick_result(
        write.scalar[k].sel.src,
        write.scalar[k].sel.basis,
        write.scalar[k].sel.pe,
        SCALAR_RESULTS,
        vpe_out_i,
        bpe_out_i,
        FLT_ZERO
      );
    end
    for (int unsigned k = 0; k < DIR_BANKS; k++) begin
      dir_wr_d[k]   = write.valid && write.dir[k].en;
      dir_addr_d[k] = {write.ctx, write.dir[k].hi};
      dir_data_d[k] = vpe_out_i[write.dir[k].pe].dir;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_re_q <= '0;
      wr_im_q <= '0;
      scalar_wr_q <= '0;
      dir_wr_q <= '0;
      wb_q <= '0;
      wb_decide_q <= 1'b0;
    end else begin
      wr_re_q <= wr_re_d;
      wr_im_q <= wr_im_d;
      scalar_wr_q <= scalar_wr_d;
      dir_wr_q <= dir_wr_d;
      wb_q.valid <= write.valid;
      wb_q.ctx <= write.ctx;
      wb_q.kind <= write.kind;
      wb_decide_q <= write.valid && write.decide;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_word_q <= wr_word_d;
    wr_data_q <= wr_data_d;
    scalar_addr_q <= scalar_addr_d;
    scalar_data_q <= scalar_data_d;
    scalar_tag_q <= scalar_tag_d;
    dir_addr_q <= dir_addr_d;
    dir_data_q <= dir_data_d;
  end

  assign wb_o = wb_q;

  // Write data of the step, for the deciding units
  always_comb begin
    wb_data_o.valid = wb_q.valid;
    wb_data_o.ctx = wb_q.ctx;
    wb_data_o.kind = wb_q.kind;
    wb_data_o.decide = wb_decide_q;
    for (int unsigned k = 0; k < SCALAR_BANKS; k++) begin
      wb_data_o.scalar[k].en   = scalar_wr_q[k];
      wb_data_o.scalar[k].hi   = scalar_addr_q[k][SCALAR_HI_W-1:0];
      wb_data_o.scalar[k].tag  = scalar_tag_q[k];
      wb_data_o.scalar[k].data = scalar_data_q[k];
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      wb_data_o.value[b].re   = wr_re_q[MEM_V][b];
      wb_data_o.value[b].im   = wr_im_q[MEM_V][b];
      wb_data_o.value[b].word = wr_word_q[MEM_V][b];
      wb_data_o.value[b].data = wr_data_q[MEM_V][b];
    end
  end

`ifndef SYNTHESIS
  // No operand reads a part left alone by a write that lands with the read
  // Forwarding replaces only the parts that a write carries. When the write
  // registers hold one part of a word that is read in the same cycle, and
  // the write half of that cycle does not carry the other part, that part
  // comes from the macro in mid-write, whose data the macro does not
  // promise, so no PE and no store step may use it.
  logic [NUM_MEMS-1:0][NUM_BANKS-1:0][1:0] torn_d;
  logic [NUM_MEMS-1:0][NUM_BANKS-1:0][1:0] torn_q;
  logic                                    torn_read;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        logic collide;
        logic newer;
        collide = rd_en[m][b] && (wr_re_q[m][b] || wr_im_q[m][b])
               && (wr_word_q[m][b] == rd_word[m][b]);
        newer = write.bank[m][b].word == rd_word[m][b];
        torn_d[m][b][0] = collide && !wr_re_q[m][b] && !(newer && wr_re_d[m][b]);
        torn_d[m][b][1] = collide && !wr_im_q[m][b] && !(newer && wr_im_d[m][b]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      torn_q <= '0;
    end else begin
      torn_q <= torn_d;
    end
  end

  function automatic logic reads_torn(um_src_t source,
                                      logic [NUM_MEMS-1:0][NUM_BANKS-1:0][1:0] torn);
    if (!(source.kind inside {SRC_V, SRC_L, SRC_P})) begin
      return 1'b0;
    end
    return torn[source.kind-SRC_V][source.bank][source.im];
  endfunction

  always_comb begin
    torn_read = 1'b0;
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      if (vpe_in_d[p].ctrl.valid) begin
        torn_read |= reads_torn(vpe_step_q[p].x, torn_q) || reads_torn(vpe_step_q[p].y, torn_q) ||
            reads_torn(vpe_step_q[p].z, torn_q);
      end
    end
    for (int unsigned p = 0; p < NUM_BPE; p++) begin
      if (bpe_in_d[p].ctrl.valid) begin
        torn_read |= reads_torn(bpe_step_q[p].x, torn_q) || reads_torn(bpe_step_q[p].y, torn_q);
      end
    end
    if (store_read_q) begin
      torn_read |= torn_q != '0;
    end
  end

  `UM_ASSERT(ctx_part_collision, !torn_read)

  // Operands come only from banks the step reads, and from their own sets
  // The step carries one word per bank, so a bank cannot be read at two words
  // in one step. What can go wrong is an operand that names a bank the step
  // left disabled, or a source that the crossbar does not build for the PE
  // input. Idle PEs are not checked, because their results are never written.
  logic operand_bank_off;
  logic operand_dropped;

  always_comb begin
    operand_bank_off = 1'b0;
    operand_dropped  = 1'b0;
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      for (int unsigned o = 0; o < 3; o++) begin
        um_src_t      source;
        um_src_kind_e kind;
        um_bank_t     bank;
        source = (o == 0) ? issue.vpe[p].x : (o == 1) ? issue.vpe[p].y : issue.vpe[p].z;
        kind   = source.kind;
        bank   = source.bank;
        if (issue.vpe[p].ctrl.valid && kind inside {SRC_V, SRC_L, SRC_P}) begin
          operand_bank_off |= !issue.bank[kind-SRC_V][bank].en;
        end
        if (issue.vpe[p].ctrl.valid && kind == SRC_SCALAR) begin
          operand_bank_off |= !issue.scalar[bank[SCALAR_BANK_W-1:0]].en;
        end
        if (issue.vpe[p].ctrl.valid) begin
          operand_dropped |= !operand_allowed(
              kind,
              source.im,
              (o == 0) ? VALUE_X_OPERANDS : (o == 1) ? VALUE_Y_OPERANDS : VALUE_Z_OPERANDS
          );
        end
      end
    end
    for (int unsigned p = 0; p < NUM_BPE; p++) begin
      for (int unsigned o = 0; o < 2; o++) begin
        um_src_t      source;
        um_src_kind_e kind;
        um_bank_t     bank;
        source = (o == 0) ? issue.bpe[p].x : issue.bpe[p].y;
        kind   = source.kind;
        bank   = source.bank;
        if (issue.bpe[p].ctrl.valid && kind inside {SRC_V, SRC_L, SRC_P}) begin
          operand_bank_off |= !issue.bank[kind-SRC_V][bank].en;
        end
        if (issue.bpe[p].ctrl.valid && kind == SRC_SCALAR) begin
          operand_bank_off |= !issue.scalar[bank[SCALAR_BANK_W-1:0]].en;
        end
        if (issue.bpe[p].ctrl.valid) begin
          operand_dropped |= !operand_allowed(kind, source.im, BASIS_OPERANDS);
        end
      end
    end
  end

  `UM_ASSERT(ctx_operand_bank_read,
             step_valid_i && issue.kind == STEP_COMPUTE |-> !operand_bank_off)
  `UM_ASSERT(ctx_operand_source, step_valid_i && issue.kind == STEP_COMPUTE |-> !operand_dropped)

  // Every word read was written since reset
  // The banks have no reset. A load step writes every word of its context's
  // quarters before any other step of the context reads them. A part that
  // lands at the end of the read cycle or of the next is forwarded, so it
  // counts as written.
  logic [NUM_MEMS-1:0][NUM_BANKS-1:0][BANK_WORDS-1:0][1:0] written_q;
  logic                                                    unwritten_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          if (wr_re_q[m][b]) begin
            written_q[m][b][wr_word_q[m][b]][0] <= 1'b1;
          end
          if (wr_im_q[m][b]) begin
            written_q[m][b][wr_word_q[m][b]][1] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    unwritten_read = 1'b0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        logic [1:0] landed;
        landed = written_q[m][b][rd_word[m][b]];
        if (wr_word_q[m][b] == rd_word[m][b]) begin
          landed |= {wr_im_q[m][b], wr_re_q[m][b]};
        end
        if (write.bank[m][b].word == rd_word[m][b]) begin
          landed |= {wr_im_d[m][b], wr_re_d[m][b]};
        end
        if (rd_en[m][b] && landed != 2'b11) begin
          unwritten_read = 1'b1;
        end
      end
    end
  end

  `UM_ASSERT(ctx_read_written, !unwritten_read)
`endif

  // PE results are present when the write half selects them
  logic result_missing;
  logic result_dropped;

  always_comb begin
    result_missing = 1'b0;
    result_dropped = 1'b0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          um_wsel_t sel;
          sel = (part == 0) ? write.bank[m][b].re : write.bank[m][b].im;
          if (sel.en && sel.src inside {WS_X, WS_Y, WS_Z}) begin
            result_missing |= sel.basis ? !bpe_out_i[sel.pe].valid : !vpe_out_i[sel.pe].valid;
          end
          if (sel.en) begin
            result_dropped |= !result_allowed(sel.src, sel.basis, MEM_RESULTS[m][part]);
          end
        end
      end
    end
    for (int unsigned k = 0; k < SCALAR_BANKS; k++) begin
      if (write.scalar[k].sel.en) begin
        result_dropped |=
            !result_allowed(write.scalar[k].sel.src, write.scalar[k].sel.basis, SCALAR_RESULTS);
      end
    end
  end

  `UM_ASSERT(ctx_result_present, write.valid |-> !result_missing)
  `UM_ASSERT(ctx_result_source, write.valid |-> !result_dropped)

endmodule
