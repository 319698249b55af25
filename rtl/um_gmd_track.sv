// GMD write tracking

module um_gmd_track
  import um_pkg::*;
  import um_step_pkg::*;
  import um_gmd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Context starts
    input logic       start_valid_i,
    input um_ctx_id_t start_ctx_i,
    input logic       start_wide_i,

    // Scalar writes with their sources
    input um_gmd_snoop_t snoop_i,

    // Copy reads, data in the next cycle
    input  logic                          rd_en_i,
    input  um_ctx_id_t                    rd_ctx_i,
    output um_flt_t    [SCALAR_BANKS-1:0] node_word_o,
    output um_flt_t    [   GMD_SLOTS-1:0] s1_word_o,
    output um_flt_t    [   GMD_SLOTS-1:0] s2_word_o,
    output um_gmd_super_t                 super_re_o,
    output um_gmd_super_t                 super_im_o,

    // Writes that have reached the copies, and V_k writes with their tolerance
    output logic            copied_valid_o,
    output um_gmd_copied_t  copied_o,
    output logic            settled_valid_o,
    output um_gmd_settled_t settled_o,

    // Superdiagonal writes that have reached the copies
    output logic       super_valid_o,
    output um_ctx_id_t super_ctx_o
);

  `include "um_assert.svh"

  localparam int unsigned DIFF_W = WIDE_W + 2;
  localparam logic [SCALAR_HI_W-1:0] HI_NODE = SCALAR_HI_W'(1);

  typedef logic [NUM_CTX-1:0] ctx_vec_t;
  typedef logic [SCALAR_BANKS-1:0] bank_vec_t;

  // Register the scalar writes
  um_gmd_snoop_t snoop_q;
  logic          snoop_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_valid_q <= 1'b0;
    end else begin
      snoop_valid_q <= snoop_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    snoop_q <= snoop_i;
  end

  // Sort the writes by source and entry
  bank_vec_t     g_take;
  bank_vec_t     t0_take;
  bank_vec_t     v_take;
  logic          mean_take;
  um_gmd_slots_t s1_take;
  um_gmd_slots_t s2_take;

  always_comb begin
    for (int unsigned b = 0; b < SCALAR_BANKS; b++) begin
      g_take[b] = snoop_valid_q && snoop_q.scalar[b].src == GMD_SRC_G &&
          snoop_q.scalar[b].hi == HI_NODE;
      t0_take[b] = snoop_valid_q && b != 0 && snoop_q.scalar[b].src == GMD_SRC_EQT &&
          snoop_q.scalar[b].hi == HI_NODE;
      v_take[b] = snoop_valid_q && b != 0 && snoop_q.scalar[b].hi == '0 &&
          (snoop_q.scalar[b].src == GMD_SRC_GMP || snoop_q.scalar[b].src == GMD_SRC_EQU1);
    end
    mean_take = snoop_valid_q && snoop_q.scalar[0].src == GMD_SRC_MEAN &&
        snoop_q.scalar[0].hi == '0;
    for (int unsigned j = 0; j < GMD_SLOTS; j++) begin
      s1_take[j] = snoop_valid_q && snoop_q.scalar[GMD_SLOT_T0[j][2:0]].src == GMD_SRC_EQC &&
          snoop_q.scalar[GMD_SLOT_T0[j][2:0]].hi == GMD_SLOT_T0[j][4:3];
      s2_take[j] = snoop_valid_q && snoop_q.scalar[GMD_SLOT_T1[j][2:0]].src == GMD_SRC_EQC &&
          snoop_q.scalar[GMD_SLOT_T1[j][2:0]].hi == GMD_SLOT_T1[j][4:3];
    end
  end

  // Keep entries 8 to 15 (G_i, then t0 of node k)

  for (genvar b = 0; b < SCALAR_BANKS; b++) begin : g_node_copy
    um_ram_1r1w #(
        .WIDTH(FLT_W),
        .DEPTH(NUM_CTX)
    ) u_copy (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_ctx_i),
        .rd_data_o(node_word_o[b]),
        .wr_en_i  (g_take[b] || t0_take[b]),
        .wr_addr_i(snoop_q.ctx),
        .wr_data_i(snoop_q.scalar[b].data)
    );
  end

  // Keep s1 and s2 of every slot

  for (genvar j = 0; j < GMD_SLOTS; j++) begin : g_slot_copy
    um_ram_1r1w #(
        .WIDTH(FLT_W),
        .DEPTH(NUM_CTX)
    ) u_s1 (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_ctx_i),
        .rd_data_o(s1_word_o[j]),
        .wr_en_i  (s1_take[j]),
        .wr_addr_i(snoop_q.ctx),
        .wr_data_i(snoop_q.scalar[GMD_SLOT_T0[j][2:0]].data)
    );

    um_ram_1r1w #(
        .WIDTH(FLT_W),
        .DEPTH(NUM_CTX)
    ) u_s2 (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_ctx_i),
        .rd_data_o(s2_word_o[j]),
        .wr_en_i  (s2_take[j]),
        .wr_addr_i(snoop_q.ctx),
        .wr_data_i(snoop_q.scalar[GMD_SLOT_T1[j][2:0]].data)
    );
  end

  // Keep the layout of every context
  logic [NUM_CTX-1:0] wide_q;
  logic               wide;

  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      if (start_valid_i && start_ctx_i == CTX_W'(x)) begin
        wide_q[x] <= start_wide_i;
      end
    end
  end

  assign wide = wide_q[snoop_q.ctx];

  // Keep the exponents of both parts of element (k, k + 1)
  // Every value write of the element is taken, so the copy holds its last
  // value. Rows 4 to 7 exist only in the wide layout, where the row pair is
  // the low bits of the word.
  logic [ORDER_MAX-2:0] super_re_take;
  logic [ORDER_MAX-2:0] super_im_take;

  for (genvar k = 0; k < ORDER_MAX - 1; k++) begin : g_super_copy
    localparam um_bank_t NARROW_BANK = elem_bank(3'(k), 3'(k + 1), 1'b0);
    localparam um_bank_t WIDE_BANK = elem_bank(3'(k), 3'(k + 1), 1'b1);
    localparam logic [1:0] ROW_PAIR = 2'(k / 2);

    um_wb_value_t write;
    logic         hit;

    assign write = wide ? snoop_q.value[WIDE_BANK] : snoop_q.value[NARROW_BANK];
    assign hit = snoop_valid_q && (wide ? write.word[1:0] == ROW_PAIR : k + 1 < 4);
    assign super_re_take[k] = hit && write.re;
    assign super_im_take[k] = hit && write.im;

    um_ram_1r1w #(
        .WIDTH(FLT_EXP_W),
        .DEPTH(NUM_CTX)
    ) u_re (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_ctx_i),
        .rd_data_o(super_re_o[k]),
        .wr_en_i  (super_re_take[k]),
        .wr_addr_i(snoop_q.ctx),
        .wr_data_i(write.data.re.exponent)
    );

    um_ram_1r1w #(
        .WIDTH(FLT_EXP_W),
        .DEPTH(NUM_CTX)
    ) u_im (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_ctx_i),
        .rd_data_o(super_im_o[k]),
        .wr_en_i  (super_im_take[k]),
        .wr_addr_i(snoop_q.ctx),
        .wr_data_i(write.data.im.exponent)
    );
  end

  assign super_valid_o = (super_re_take | super_im_take) != '0;
  assign super_ctx_o   = snoop_q.ctx;

  // Convert m and V_k like the HEXP argument
  logic [SCALAR_BANKS-1:0][WIDE_W-1:0] fix_magnitude;
  logic [SCALAR_BANKS-1:0][WIDE_W-1:0] fix_operand;
  logic [SCALAR_BANKS-1:0]             fix_sign;

  for (genvar b = 0; b < SCALAR_BANKS; b++) begin : g_fix
    um_gmd_fix u_fix (
        .clk_i      (clk_i),
        .x_i        (snoop_q.scalar[b].data),
        .magnitude_o(fix_magnitude[b]),
        .operand_o  (fix_operand[b]),
        .sign_o     (fix_sign[b])
    );
  end

  // Carry each V_k write along the conversion
  typedef struct packed {
    um_ctx_id_t ctx;
    logic       mean;
    bank_vec_t  v;
  } tol_stage_t;

  tol_stage_t       tol_0;
  tol_stage_t       tol_q1;
  tol_stage_t       tol_q2;
  tol_stage_t       tol_q3;
  logic       [3:1] tol_valid_q;

  assign tol_0 = '{ctx: snoop_q.ctx, mean: mean_take, v: v_take};

  // A start drops the writes of the context's previous job
  function automatic logic killed(logic valid, um_ctx_id_t ctx, logic kill, um_ctx_id_t kill_ctx);
    return valid && kill && kill_ctx == ctx;
  endfunction

  // Report the copied writes at once
  // The copies take them at the end of this cycle, so a read after the
  // report sees them. A start of the same context in this cycle is left to
  // um_gmd, whose start clears the state that the report would change.
  assign copied_valid_o = snoop_valid_q && ({g_take, t0_take, s1_take, s2_take} != '0);
  assign copied_o = '{ctx: snoop_q.ctx, g: g_take, t0: t0_take, s1: s1_take, s2: s2_take};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tol_valid_q <= '0;
    end else begin
      tol_valid_q[1] <= snoop_valid_q && !killed(
          snoop_valid_q, snoop_q.ctx, start_valid_i, start_ctx_i
      );
      tol_valid_q[2] <= tol_valid_q[1] && !killed(
          tol_valid_q[1], tol_q1.ctx, start_valid_i, start_ctx_i
      );
      tol_valid_q[3] <= tol_valid_q[2] && !killed(
          tol_valid_q[2], tol_q2.ctx, start_valid_i, start_ctx_i
      );
    end
  end

  always_ff @(posedge clk_i) begin
    tol_q1 <= tol_0;
    tol_q2 <= tol_q1;
    tol_q3 <= tol_q2;
  end

  // Keep m in fixed point
  logic        [WIDE_W-1:0] mean_fix;
  logic signed [WIDE_W-1:0] mean_value;

  assign mean_value = fix_sign[0] ? -fix_magnitude[0] : fix_magnitude[0];

  um_ram_1r1w #(
      .WIDTH(WIDE_W),
      .DEPTH(NUM_CTX)
  ) u_mean (
      .clk_i    (clk_i),
      .rd_en_i  (tol_valid_q[1]),
      .rd_addr_i(tol_q1.ctx),
      .rd_data_o(mean_fix),
      .wr_en_i  (tol_valid_q[2] && tol_q2.mean),
      .wr_addr_i(tol_q2.ctx),
      .wr_data_i(mean_value)
  );

  // Form m - V_k
  // The add is split into three kept parts, the upper two formed for both
  // carries, because one ripple chain of 34 bits misses the clock and the
  // carry out of a half word drives too many selects.
  localparam int unsigned LOW_W = 12;
  localparam int unsigned MID_W = 11;
  localparam int unsigned HIGH_W = DIFF_W - LOW_W - MID_W;

  logic [DIFF_W-1:0] diff   [1:SCALAR_BANKS-1];
  logic [DIFF_W-1:0] diff_q3[1:SCALAR_BANKS-1];

  for (genvar b = 1; b < SCALAR_BANKS; b++) begin : g_diff
    logic [DIFF_W-1:0] minuend;
    logic [DIFF_W-1:0] operand;
    logic              mid_carry;
    (* keep *) logic [LOW_W:0] diff_low;
    (* keep *) logic [MID_W:0] diff_mid_0;
    (* keep *) logic [MID_W:0] diff_mid_1;
    (* keep *) logic [HIGH_W-1:0] diff_high_0;
    (* keep *) logic [HIGH_W-1:0] diff_high_1;

    // Add V_k, or subtract it as its complement plus one
    assign minuend = DIFF_W'($signed(mean_fix));
    assign operand = {{(DIFF_W - WIDE_W) {!fix_sign[b]}}, fix_operand[b]};
    assign diff_low = {1'b0, minuend[LOW_W-1:0]} + {1'b0, operand[LOW_W-1:0]} +
        (LOW_W + 1)'(!fix_sign[b]);
    assign diff_mid_0 = {1'b0, minuend[LOW_W+:MID_W]} + {1'b0, operand[LOW_W+:MID_W]};
    assign diff_mid_1 = {1'b0, minuend[LOW_W+:MID_W]} + {1'b0, operand[LOW_W+:MID_W]} + 1'b1;
    assign diff_high_0 = minuend[DIFF_W-1-:HIGH_W] + operand[DIFF_W-1-:HIGH_W];
    assign diff_high_1 = minuend[DIFF_W-1-:HIGH_W] + operand[DIFF_W-1-:HIGH_W] + 1'b1;
    assign mid_carry = diff_low[LOW_W] ? diff_mid_1[MID_W] : diff_mid_0[MID_W];
    assign diff[b] = {
      mid_carry ? diff_high_1 : diff_high_0,
      diff_low[LOW_W] ? diff_mid_1[MID_W-1:0] : diff_mid_0[MID_W-1:0],
      diff_low[LOW_W-1:0]
    };
  end

  always_ff @(posedge clk_i) begin
    diff_q3 <= diff;
  end

  // Test |m - V_k| < 2^9
  um_gmd_nodes_t settled;

  always_comb begin
    settled = '0;
    for (int unsigned b = 1; b < SCALAR_BANKS; b++) begin
      settled[b] = (diff_q3[b][DIFF_W-1:GMD_TOL_BOUND_W] == '0) ||
          ((diff_q3[b][DIFF_W-1:GMD_TOL_BOUND_W] == '1) &&
           (diff_q3[b][GMD_TOL_BOUND_W-1:0] != '0));
    end
  end

  // Report the V_k writes
  assign settled_valid_o = tol_valid_q[3] && tol_q3.v != '0;
  assign settled_o = '{ctx: tol_q3.ctx, v: tol_q3.v, settled: settled};

  // Track the mean of every context
  ctx_vec_t mean_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_seen_q <= '0;
    end else begin
      for (int unsigned x = 0; x < NUM_CTX; x++) begin
        if (start_valid_i && start_ctx_i == CTX_W'(x)) begin
          mean_seen_q[x] <= 1'b0;
        end else if (tol_valid_q[2] && tol_q2.mean && tol_q2.ctx == CTX_W'(x)) begin
          mean_seen_q[x] <= 1'b1;
        end
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^{snoop_q.valid, snoop_q.value, tol_q3.mean,
                           fix_magnitude[SCALAR_BANKS-1:1], fix_operand[0]};

  // Read m three cycles after its write at the earliest. GMW depends on m, so
  // the first V_k write follows it by a whole dependent step.
  `UM_ASSERT(gmd_mean_first, snoop_valid_q && tol_0.v != '0 |-> mean_seen_q[snoop_q.ctx])

endmodule
