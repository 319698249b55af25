// Value PE start stages

module um_pe_start
  import um_pkg::*;
  import um_pe_value_pkg::*;
(
    input  logic                       clk_i,
    input  um_vpe_in_t                 in_i,
    input  logic                       quad_valid_i,
    input  logic                       lock_quad_i,
    output um_vpe_ctrl_t               ctrl_o,
    output um_dir_t                    word_o,
    output logic                       zero_o,
    output um_fix_t                    x_o,
    output um_fix_t                    y_o,
    output logic signed  [ WIDE_W-1:0] z_o,
    output logic signed  [       11:0] ref_x_o,
    output logic         [        7:0] ref_y_o,
    output logic         [FLAGS_W-1:0] flags_o
);

  localparam int unsigned SIG_W = FLT_FRAC_W + 1;
  localparam int unsigned EXP_ROWS = FLT_EXP_W + 1;
  localparam logic [DIR_W-1:0] MIRROR_MASK = DIR_W'((1 << CORDIC_ITERS) - 1);

  // Pipeline control
  // CROTZ runs as CROT from here on. A stored word decides the zero pass at
  // once, and a lockstep one when the source's zero bit arrives.
  um_vpe_ctrl_t ctrl      [PE_ROT_STAGE];
  logic         rotate;
  logic         stored;
  logic         zero_pass;

  assign rotate = in_i.ctrl.op inside {PE_CROT, PE_CROTZ};
  assign stored = rotate && in_i.ctrl.dsrc == DSRC_STORE;
  assign zero_pass = in_i.ctrl.op == PE_CROTZ && in_i.dir == DIR_ZERO_WORD;

  assign ctrl[0] = '{
          op: rotate ? PE_CROT : in_i.ctrl.op,
          lock: rotate && in_i.ctrl.dsrc == DSRC_LOCK,
          mirror: in_i.ctrl.mirror,
          dir_pe: in_i.ctrl.dir_pe,
          half: in_i.ctrl.half,
          pass: stored && zero_pass,
          follow_zero: in_i.ctrl.op == PE_CROTZ && in_i.ctrl.dsrc == DSRC_LOCK
      };

  always_ff @(posedge clk_i) begin
    for (int s = 1; s < PE_ROT_STAGE; s++) ctrl[s] <= ctrl[s-1];
  end

  assign ctrl_o = ctrl[PE_ROT_STAGE-1];

  // Align operands
  logic          quad;
  um_fix_t       align_x;
  um_fix_t       align_y;
  um_fix_t       align_neg_x;
  um_fix_t       align_neg_y;
  logic    [7:0] align_ref_x;
  logic    [7:0] align_ref_y;
  logic          align_zero;

  um_pe_align u_align (
      .clk_i  (clk_i),
      .x_i    (in_i.x),
      .y_i    (in_i.y),
      .copy_i (in_i.ctrl.op == PE_COPY),
      .quad_i (quad),
      .x_o    (align_x),
      .y_o    (align_y),
      .neg_x_o(align_neg_x),
      .neg_y_o(align_neg_y),
      .ref_x_o(align_ref_x),
      .ref_y_o(align_ref_y),
      .zero_o (align_zero)
  );

  // Align and fold angle
  logic    angle_quad;
  um_fix_t angle;

  um_pe_angle u_angle (
      .clk_i  (clk_i),
      .angle_i(in_i.z),
      .quad_o (angle_quad),
      .angle_o(angle)
  );

  // Set up quadrant, stored word, log and mean
  logic                cvec_quad;
  logic    [DIR_W-1:0] stored_word;
  logic                source_zero;
  logic    [SIG_W-1:0] sig_x;
  logic    [SIG_W-1:0] sig_y;
  logic                positive_x;
  logic                positive_y;
  logic    [      8:0] exp_sum;
  um_fix_t             hyp_x;
  um_fix_t             hyp_y;

  assign cvec_quad = in_i.x.sign && in_i.x.exponent != '0;
  assign stored_word = stored ? (in_i.dir ^ (in_i.ctrl.mirror ? MIRROR_MASK : '0)) : '0;
  assign source_zero = (in_i.ctrl.op == PE_CVEC && in_i.x.exponent == '0 && in_i.y.exponent == '0)
                       || stored_word == DIR_ZERO_WORD;
  assign sig_x = {1'b1, in_i.x.fraction};
  assign sig_y = {1'b1, in_i.y.fraction};
  assign positive_x = !in_i.x.sign && in_i.x.exponent != '0;
  assign positive_y = !in_i.y.sign && in_i.y.exponent != '0;
  assign exp_sum = {1'b0, in_i.x.exponent} + {1'b0, in_i.y.exponent};

  // Build hyperbolic start values
  always_comb begin
    if (in_i.ctrl.op == PE_HLOG) begin
      hyp_x = FIX_W'({sig_x, 4'b0}) + (FIX_W'(1) << FIX_FRAC);
      hyp_y = FIX_W'({in_i.x.fraction, 4'b0});
    end else begin
      hyp_x = exp_sum[0] ? FIX_W'({sig_x, 5'b0}) : FIX_W'({sig_x, 4'b0});
      hyp_y = FIX_W'({sig_y, 4'b0});
    end
  end

  logic    [      2:1] own_quad_q;
  logic                crota_q2;
  logic    [DIR_W-1:0] word_q        [1:3];
  logic    [      3:1] zero_q;
  logic    [      7:0] log_exp_q1;
  um_fix_t             hyp_x_q       [1:3];
  um_fix_t             hyp_y_q       [1:3];
  logic    [      3:1] positive_q;
  logic    [      7:0] mean_ref_q    [1:3];
  logic    [      3:1] copy_sign_x_q;
  logic    [      3:1] copy_sign_y_q;

  always_ff @(posedge clk_i) begin
    own_quad_q[1]    <= (in_i.ctrl.op == PE_CVEC && cvec_quad) || stored_word[DIR_QUAD_BIT];
    word_q[1]        <= stored_word;
    zero_q[1]        <= source_zero;
    log_exp_q1       <= in_i.x.exponent;
    hyp_x_q[1]       <= hyp_x;
    hyp_y_q[1]       <= hyp_y;
    positive_q[1]    <= (in_i.ctrl.op == PE_HLOG) ? positive_x : positive_x && positive_y;
    mean_ref_q[1]    <= exp_sum[8:1];
    copy_sign_x_q[1] <= in_i.x.sign;
    copy_sign_y_q[1] <= in_i.y.sign;
  end

  // Form rows of (e - 127) x LN2
  // The rows are built from a registered exponent, which keeps them off the
  // input port.
  logic [EXP_ROWS-1:0][WIDE_W-1:0] log_rows;
  logic [  WIDE_W-1:0]             log_sum;
  logic [  WIDE_W-1:0]             log_carry;

  always_comb begin
    for (int j = 0; j < FLT_EXP_W; j++) begin
      log_rows[j] = log_exp_q1[j] ? (WIDE_W'(FIX_LN2) << j) : '0;
    end
    log_rows[FLT_EXP_W] = WIDE_W'(-127 * int'(FIX_LN2));
  end

  um_pe_csa_tree #(
      .ROWS (EXP_ROWS),
      .WIDTH(WIDE_W)
  ) u_log_rows (
      .rows_i (log_rows),
      .sum_o  (log_sum),
      .carry_o(log_carry)
  );

  // Add mean operands
  logic [WIDE_W-1:0] log_sum_q2;
  logic [WIDE_W-1:0] log_carry_q2;

  always_ff @(posedge clk_i) begin
    own_quad_q[2] <= own_quad_q[1];
    crota_q2      <= ctrl[1].op == PE_CROTA;
    word_q[2]     <= word_q[1];
    zero_q[2]     <= zero_q[1];
    log_sum_q2    <= log_sum;
    log_carry_q2  <= log_carry;
    if (ctrl[1].op == PE_HGM) begin
      hyp_x_q[2] <= hyp_x_q[1] + hyp_y_q[1];
      hyp_y_q[2] <= hyp_x_q[1] - hyp_y_q[1];
    end else begin
      hyp_x_q[2] <= hyp_x_q[1];
      hyp_y_q[2] <= hyp_y_q[1];
    end
  end

  // Resolve own quadrant bit
  // A lockstep rotation aligns without a quadrant and takes its source's
  // bit a stage later, from the source's register. The vectoring and stored
  // bits are known at issue, so only the angle's bit is picked here.
  assign quad = quad_valid_i && (own_quad_q[2] || (crota_q2 && angle_quad));

  // Add log rows in kept half-word parts
  localparam int unsigned LOG_HALF = WIDE_W / 2;

  (* keep *) logic [LOG_HALF:0] log_low;
  (* keep *) logic [WIDE_W-LOG_HALF-1:0] log_high_0;
  (* keep *) logic [WIDE_W-LOG_HALF-1:0] log_high_1;
  logic [WIDE_W-1:0] log_offset;
  logic [WIDE_W-1:0] log_offset_q3;

  assign log_low = {1'b0, log_sum_q2[LOG_HALF-1:0]} + {1'b0, log_carry_q2[LOG_HALF-1:0]};
  assign log_high_0 = log_sum_q2[WIDE_W-1:LOG_HALF] + log_carry_q2[WIDE_W-1:LOG_HALF];
  assign log_high_1 = log_sum_q2[WIDE_W-1:LOG_HALF] + log_carry_q2[WIDE_W-1:LOG_HALF] + 1'b1;
  assign log_offset = {log_low[LOG_HALF] ? log_high_1 : log_high_0, log_low[LOG_HALF-1:0]};

  always_ff @(posedge clk_i) begin
    word_q[3]        <= {quad, word_q[2][CORDIC_ITERS-1:0]};
    zero_q[3]        <= quad_valid_i && zero_q[2];
    log_offset_q3    <= log_offset;
    hyp_x_q[3]       <= hyp_x_q[2];
    hyp_y_q[3]       <= hyp_y_q[2];
    positive_q[3]    <= positive_q[2];
    mean_ref_q[3]    <= mean_ref_q[2];
    copy_sign_x_q[3] <= copy_sign_x_q[2];
    copy_sign_y_q[3] <= copy_sign_y_q[2];
  end

  always_ff @(posedge clk_i) begin
    positive_q[2]    <= positive_q[1];
    mean_ref_q[2]    <= mean_ref_q[1];
    copy_sign_x_q[2] <= copy_sign_x_q[1];
    copy_sign_y_q[2] <= copy_sign_y_q[1];
  end

  // Pass quadrant and zero bits on
  // The zero bit is set when the published word is DIR_ZERO_WORD, which a
  // CVEC gives only for two zero operands.
  assign word_o = word_q[LOCK_QUAD_STAGE];
  assign zero_o = zero_q[LOCK_QUAD_STAGE];

  // Decode start selects a stage ahead
  // Each half lane takes a one-hot select of its own, and each pre-add its
  // own halving bit, so no op decode sits ahead of the start values.
  typedef struct packed {
    logic align;
    logic lock;
    logic hyp;
    logic hexp;
    logic pre_full;
    logic pre_half;
  } start_sel_t;

  // Only the op, lock and halving fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic start_sel_t start_sel(logic v, um_vpe_ctrl_t c);
    start_sel_t t;
    t.lock     = v && c.op == PE_CROT && c.lock;
    t.hyp      = c.op inside {PE_HLOG, PE_HGM};
    t.hexp     = c.op == PE_HEXP;
    t.pre_full = (c.op == PE_PRE && !c.half) || c.op inside {PE_SCALE3, PE_SCALE5, PE_SCALE7};
    t.pre_half = c.op == PE_PRE && c.half;
    t.align    = !(t.lock || t.hyp || t.hexp || t.pre_full || t.pre_half);
    return t;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  start_sel_t [3:0] start_sel_q;
  logic       [1:0] pre_half_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    start_sel_q <= {4{start_sel(quad_valid_i, ctrl[PE_QUAD_STAGE])}};
    pre_half_q  <= {2{ctrl[PE_QUAD_STAGE].op == PE_PRE && ctrl[PE_QUAD_STAGE].half}};
  end

  // Take lockstep quadrant and pre-add
  // A lockstep rotation picks the negated pair when its source's quadrant
  // bit is set. The pre-add halves with the carry-in, (S + 1) >>> 1, and
  // subtracts through the negated y.
  um_fix_t pre_sum;
  um_fix_t pre_diff;

  // Add in kept half-word parts, the upper part formed for both carries
  um_fix_t pre_b    [2];
  logic    pre_carry[2];
  um_fix_t pre_out  [2];

  assign pre_b[0]     = align_y;
  assign pre_carry[0] = pre_half_q[0];
  assign pre_b[1]     = align_neg_y;
  assign pre_carry[1] = pre_half_q[1];

  for (genvar n = 0; n < 2; n++) begin : g_pre
    localparam int unsigned HALF = FIX_W / 2;

    (* keep *) logic [HALF:0] low;
    (* keep *) logic [FIX_W-HALF-1:0] high_0;
    (* keep *) logic [FIX_W-HALF-1:0] high_1;

    assign low = {1'b0, align_x[HALF-1:0]} + {1'b0, pre_b[n][HALF-1:0]} + (HALF + 1)'(pre_carry[n]);
    assign high_0 = align_x[FIX_W-1:HALF] + pre_b[n][FIX_W-1:HALF];
    assign high_1 = align_x[FIX_W-1:HALF] + pre_b[n][FIX_W-1:HALF] + 1'b1;
    assign pre_out[n] = {low[HALF] ? high_1 : high_0, low[HALF-1:0]};
  end

  assign pre_sum  = pre_out[0];
  assign pre_diff = pre_out[1];

  // Pick start values
  function automatic um_fix_t start_pick(start_sel_t lo, start_sel_t hi, logic negate,
                                         um_fix_t plain, um_fix_t neg, um_fix_t hyp, um_fix_t hexp,
                                         um_fix_t pre);
    um_fix_t    result;
    start_sel_t t;
    for (int b = 0; b < FIX_W; b++) begin
      t = (b < FIX_W / 2) ? lo : hi;
      result[b] = (t.align && plain[b]) || (t.lock && (negate ? neg[b] : plain[b]))
                  || (t.hyp && hyp[b]) || (t.hexp && hexp[b]) || (t.pre_full && pre[b])
                  || (t.pre_half && pre[(b < FIX_W - 1) ? b + 1 : b]);
    end
    return result;
  endfunction

  um_pe_op_e op;
  logic      zero_x;
  logic      zero_y;
  logic      zero_z;

  assign op = ctrl[PE_ROT_STAGE-1].op;

  assign x_o = start_pick(
      start_sel_q[0],
      start_sel_q[1],
      lock_quad_i,
      align_x,
      align_neg_x,
      hyp_x_q[3],
      HYP_INV,
      pre_sum
  );
  assign y_o = start_pick(
      start_sel_q[2], start_sel_q[3], lock_quad_i, align_y, align_neg_y, hyp_y_q[3], '0, pre_diff
  );

  always_comb begin
    z_o     = '0;
    ref_x_o = 12'(align_ref_x);
    unique case (op)
      PE_CVEC:  z_o = word_q[3][DIR_QUAD_BIT] ? WIDE_W'(FIX_PI) : '0;
      PE_CROTA: z_o = WIDE_W'(angle);
      PE_HLOG:  z_o = log_offset_q3;
      PE_HGM:   ref_x_o = 12'(mean_ref_q[3]);
      default:  ;
    endcase
    zero_x = op inside {PE_NOP, PE_HLOG} || (op == PE_HGM && !positive_q[3]);
    zero_y = !(op inside {PE_CVEC, PE_CROT, PE_CROTA, PE_PRE, PE_COPY});
    zero_z = !((op == PE_CVEC && !align_zero) || (op == PE_HLOG && positive_q[3]));
  end

  assign ref_y_o = align_ref_y;

  assign flags_o[FLAG_ZERO_X] = zero_x;
  assign flags_o[FLAG_ZERO_Y] = zero_y;
  assign flags_o[FLAG_ZERO_Z] = zero_z;
  assign flags_o[FLAG_SIGN_X] = copy_sign_x_q[3];
  assign flags_o[FLAG_SIGN_Y] = copy_sign_y_q[3];

endmodule
