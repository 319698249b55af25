// Value processing element

module um_pe_value
  import um_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  um_vpe_in_t              in_i,
    input  um_dir_t                 lock_dir_i,
    input  logic                    lock_zero_i,
    output um_pe_idx_t  [DIR_W-1:0] lock_sel_o,
    output um_dir_t                 src_dir_o,
    output logic                    src_zero_o,
    output um_vpe_out_t             out_o
);

  localparam int unsigned SIG_W = FLT_FRAC_W + 1;
  localparam int unsigned EXP_ROWS = FLT_EXP_W + 1;
  localparam logic [DIR_W-1:0] MIRROR_MASK = DIR_W'((1 << CORDIC_ITERS) - 1);
  localparam logic [2:0] KIND_PASS = 3'd0;
  localparam logic [2:0] KIND_CIRC = 3'd1;
  localparam logic [2:0] KIND_HYP = 3'd2;
  localparam logic [2:0] KIND_SUM = 3'd3;
  localparam logic [2:0] KIND_THIRDS = 3'd4;
  localparam logic [2:0] KIND_FIFTHS = 3'd5;
  localparam logic [2:0] KIND_SEVENTHS = 3'd6;
  localparam int unsigned CHAIN = CORDIC_ITERS + PE_LOCK_LAG;
  localparam int unsigned LOCK_QUAD_STAGE = PE_QUAD_STAGE + PE_LOCK_LAG;

  // Define shifts and angle tables
  localparam int HYP_SHIFTS[CORDIC_ITERS] = '{
      1,
      2,
      3,
      4,
      4,
      5,
      6,
      7,
      8,
      9,
      10,
      11,
      12,
      13,
      13,
      14,
      15,
      16,
      17,
      18
  };
  localparam int ATAN[CORDIC_ITERS] = '{
      3294199,
      1944679,
      1027515,
      521583,
      261803,
      131029,
      65531,
      32767,
      16384,
      8192,
      4096,
      2048,
      1024,
      512,
      256,
      128,
      64,
      32,
      16,
      8
  };
  localparam int ATANH[CORDIC_ITERS] = '{
      2303957,
      1071279,
      527045,
      262486,
      262486,
      131115,
      65541,
      32769,
      16384,
      8192,
      4096,
      2048,
      1024,
      512,
      512,
      256,
      128,
      64,
      32,
      16
  };

  typedef struct packed {
    um_pe_op_e  op;
    logic       lock;
    logic       mirror;
    um_pe_idx_t dir_pe;
    logic       half;
    logic       pass;
    logic       follow_zero;
  } ctrl_t;

  // Check the fixed stage layout
  // Alignment applies the own quadrant bit in its third stage and a lockstep
  // one a stage later. The rotation chain is one stage longer than the
  // micro-rotations, and the gain and normalization lanes take five stages.
  if (PE_QUAD_STAGE != 2 || PE_LOCK_LAG != 1 || PE_ROT_STAGE != 4
      || L_PE != PE_ROT_STAGE + CHAIN + 5)
  begin : g_layout_error
    $error("PE stage constants do not match the PE pipeline");
  end

  // Pipeline valid and control
  // CROTZ runs as CROT from here on. A stored word decides the zero pass at
  // once, and a lockstep one when the source's zero bit arrives.
  logic  [L_PE:0] valid;
  ctrl_t          ctrl      [L_PE+1];
  logic           rotate;
  logic           stored;
  logic           zero_pass;

  assign rotate = in_i.ctrl.op inside {PE_CROT, PE_CROTZ};
  assign stored = rotate && in_i.ctrl.dsrc == DSRC_STORE;
  assign zero_pass = in_i.ctrl.op == PE_CROTZ && in_i.dir == DIR_ZERO_WORD;

  assign valid[0] = in_i.ctrl.valid;
  assign ctrl[0] = '{
          op: rotate ? PE_CROT : in_i.ctrl.op,
          lock: rotate && in_i.ctrl.dsrc == DSRC_LOCK,
          mirror: in_i.ctrl.mirror,
          dir_pe: in_i.ctrl.dir_pe,
          half: in_i.ctrl.half,
          pass: stored && zero_pass,
          follow_zero: in_i.ctrl.op == PE_CROTZ && in_i.ctrl.dsrc == DSRC_LOCK
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid[L_PE:1] <= '0;
    end else begin
      valid[L_PE:1] <= valid[L_PE-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 1; s <= L_PE; s++) ctrl[s] <= ctrl[s-1];
  end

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

  // Reduce exponential argument
  logic signed [WIDE_W-1:0] hexp_rest;
  logic signed [      11:0] hexp_ref;
  logic                     hexp_active;

  um_pe_hexp u_hexp (
      .clk_i   (clk_i),
      .x_i     (in_i.x),
      .active_i(hexp_active),
      .rest_o  (hexp_rest),
      .ref_o   (hexp_ref)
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
  assign quad = valid[PE_QUAD_STAGE] && (own_quad_q[2] || (crota_q2 && angle_quad));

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
    zero_q[3]        <= valid[PE_QUAD_STAGE] && zero_q[2];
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

  // Publish quadrant and zero bits
  // The zero bit is set when the published word is DIR_ZERO_WORD, which a
  // CVEC gives only for two zero operands.
  assign src_dir_o[DIR_QUAD_BIT]  = word_q[LOCK_QUAD_STAGE][DIR_QUAD_BIT];
  assign src_zero_o               = zero_q[LOCK_QUAD_STAGE];
  assign lock_sel_o[DIR_QUAD_BIT] = ctrl[LOCK_QUAD_STAGE].dir_pe;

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
  function automatic start_sel_t start_sel(logic v, ctrl_t c);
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
    start_sel_q <= {4{start_sel(valid[2], ctrl[2])}};
    pre_half_q  <= {2{ctrl[2].op == PE_PRE && ctrl[2].half}};
  end

  // Take lockstep quadrant and pre-add
  // A lockstep rotation picks the negated pair when its source's quadrant
  // bit is set. The pre-add halves with the carry-in, (S + 1) >>> 1, and
  // subtracts through the negated y.
  logic    lock_quad;
  um_fix_t pre_sum;
  um_fix_t pre_diff;

  assign lock_quad = lock_dir_i[DIR_QUAD_BIT];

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

  um_fix_t                  start_x;
  um_fix_t                  start_y;
  logic signed [WIDE_W-1:0] start_z;
  logic signed [      11:0] start_ref;
  logic                     zero_x;
  logic                     zero_y;
  logic                     zero_z;

  assign start_x = start_pick(
      start_sel_q[0], start_sel_q[1], lock_quad, align_x, align_neg_x, hyp_x_q[3], HYP_INV, pre_sum
  );
  assign start_y = start_pick(
      start_sel_q[2], start_sel_q[3], lock_quad, align_y, align_neg_y, hyp_y_q[3], '0, pre_diff
  );

  always_comb begin
    start_z   = '0;
    start_ref = 12'(align_ref_x);
    unique case (ctrl[3].op)
      PE_CVEC:  start_z = word_q[3][DIR_QUAD_BIT] ? WIDE_W'(FIX_PI) : '0;
      PE_CROTA: start_z = WIDE_W'(angle);
      PE_HLOG:  start_z = log_offset_q3;
      PE_HGM:   start_ref = 12'(mean_ref_q[3]);
      default:  ;
    endcase
    zero_x = ctrl[3].op inside {PE_NOP, PE_HLOG} || (ctrl[3].op == PE_HGM && !positive_q[3]);
    zero_y = !(ctrl[3].op inside {PE_CVEC, PE_CROT, PE_CROTA, PE_PRE, PE_COPY});
    zero_z = !((ctrl[3].op == PE_CVEC && !align_zero) || (ctrl[3].op == PE_HLOG && positive_q[3]));
  end

  // Decode rotation control once
  // Lagging ops (lockstep and hyperbolic rotations) hold in the first chain
  // stage and run micro-rotation i in chain stage i + 1. The others run it in
  // chain stage i and hold in the last one.
  typedef struct packed {
    logic       by_y;
    logic       by_z;
    logic       stored;
    logic       locked;
    logic       hold;
    logic       lag;
    logic [1:0] hyp;
    logic [1:0] alt;
    logic       doubled;
    logic       hexp;
    logic       mirror;
    um_pe_idx_t dir_pe;
    logic [2:0] kind_x;
    logic [2:0] kind_y;
  } rot_ctrl_t;

  logic [2:0] start_kind_x;
  logic [2:0] start_kind_y;
  logic       start_circ;
  logic       start_locked;
  logic       start_hyp;
  logic       start_hold;

  always_comb begin
    start_circ = ctrl[3].op inside {PE_CVEC, PE_CROT, PE_CROTA} && !ctrl[3].pass;
    unique case (ctrl[3].op)
      PE_HGM:    start_kind_x = KIND_HYP;
      PE_HEXP:   start_kind_x = KIND_SUM;
      PE_SCALE3: start_kind_x = KIND_THIRDS;
      PE_SCALE5: start_kind_x = KIND_FIFTHS;
      PE_SCALE7: start_kind_x = KIND_SEVENTHS;
      default:   start_kind_x = start_circ ? KIND_CIRC : KIND_PASS;
    endcase
    start_kind_y = start_circ ? KIND_CIRC : KIND_PASS;
    start_locked = ctrl[3].op == PE_CROT && ctrl[3].lock;
    start_hyp = ctrl[3].op inside {PE_HLOG, PE_HGM, PE_HEXP};
    start_hold   = !(ctrl[3].op inside {PE_CVEC, PE_CROT, PE_CROTA, PE_HLOG, PE_HGM, PE_HEXP})
                   || ctrl[3].pass;
  end

  rot_ctrl_t rot_start;
  logic      zero_follow;

  // Pass a lockstep CROTZ on its source's zero bit
  // It holds in the first chain stage anyway, so the bit reaches only the
  // registered control of the later stages.
  assign zero_follow = valid[LOCK_QUAD_STAGE] && ctrl[LOCK_QUAD_STAGE].follow_zero && lock_zero_i;

  assign rot_start = '{
          by_y: ctrl[3].op inside {PE_CVEC, PE_HLOG, PE_HGM},
          by_z: ctrl[3].op inside {PE_CROTA, PE_HEXP},
          stored: ctrl[3].op == PE_CROT && !ctrl[3].lock,
          locked: start_locked,
          hold: start_hold,
          lag: start_locked || start_hyp,
          hyp: {2{start_hyp}},
          alt: {2{start_locked}},
          doubled: ctrl[3].op == PE_HLOG,
          hexp: ctrl[3].op == PE_HEXP,
          mirror: ctrl[3].mirror,
          dir_pe: ctrl[3].dir_pe,
          kind_x: start_kind_x,
          kind_y: start_kind_y
      };

  // Decode lane controls of each chain stage
  // A stage takes its add/subtract terms, one-hot shift and angle step
  // selects and holds from registers loaded a cycle ahead, per lane and half
  // lane. The sum of
  // the terms is the direction of the stage, exclusive-or a lane polarity
  // that is set where the x update of a circular rotation subtracts.
  typedef struct packed {
    logic c;
    logic zn;
    logic zp;
    logic yn;
    logic yp;
    logic ln;
    logic lp;
  } sub_terms_t;

  typedef struct packed {
    logic [1:0][2:0]  shift_x;
    logic [1:0][2:0]  shift_y;
    logic [4:0]       hold;
    sub_terms_t [3:0] sub;
    logic [2:0]       angle;
    logic [1:0][2:0]  step;
  } lane_ctrl_t;

  function automatic sub_terms_t sub_terms(int k, logic v, logic [4:0] c, logic w, logic q);
    logic locked;
    logic by_y;
    logic by_z;
    logic by_word;
    logic none;
    sub_terms_t t;
    locked  = k >= int'(PE_LOCK_LAG) && v && c[3];
    by_y    = !locked && v && c[0];
    by_z    = !locked && v && !c[0] && c[1];
    by_word = !locked && v && !c[0] && !c[1] && k < int'(CORDIC_ITERS) && c[2];
    none    = !(locked || by_y || by_z || by_word);
    t.lp    = locked && !(c[4] ^ q);
    t.ln    = locked && (c[4] ^ q);
    t.yp    = by_y && q;
    t.yn    = by_y && !q;
    t.zp    = by_z && !q;
    t.zn    = by_z && q;
    t.c     = (by_word && (w ^ q)) || (none && q);
    return t;
  endfunction

  // Only the mode fields of the control are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lane_ctrl_t lane_ctrl(int k, logic v, rot_ctrl_t c, logic w);
    logic             hyp_for_x;
    logic             hyp_for_y;
    logic       [4:0] modes;
    logic             hold_xy;
    lane_ctrl_t       l;
    hyp_for_x = k >= int'(PE_LOCK_LAG) && c.hyp[0];
    hyp_for_y = k >= int'(PE_LOCK_LAG) && c.hyp[1];
    modes     = {c.mirror, c.locked, c.stored, c.by_z, c.by_y};
    l.shift_y = {2{hyp_for_x, !hyp_for_x && c.alt[0], !hyp_for_x && !c.alt[0]}};
    l.shift_x = {2{hyp_for_y, !hyp_for_y && c.alt[1], !hyp_for_y && !c.alt[1]}};
    if (k < int'(PE_LOCK_LAG)) begin
      hold_xy   = c.hold || c.lag;
      l.hold[4] = c.lag;
    end else if (k >= int'(CORDIC_ITERS)) begin
      hold_xy   = c.hold || !c.lag;
      l.hold[4] = !c.lag;
    end else begin
      hold_xy   = c.hold;
      l.hold[4] = 1'b0;
    end
    l.hold[3:0] = {4{hold_xy}};
    l.sub[1:0] = {2{sub_terms(k, v, modes, w, !hyp_for_x)}};
    l.sub[3:2] = {2{sub_terms(k, v, modes, w, 1'b0)}};
    l.angle = {
      v && !c.by_y && !c.by_z && k < int'(CORDIC_ITERS) && c.stored && w,
      v && !c.by_y && c.by_z,
      v && c.by_y
    };
    l.step = {2{hyp_for_y && c.doubled, hyp_for_y && !c.doubled, !hyp_for_y}};
    return l;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic sub_sum(sub_terms_t t, logic lock_bit, logic y_sign, logic z_sign);
    return (t.lp && lock_bit) || (t.ln && !lock_bit) || (t.yp && y_sign) || (t.yn && !y_sign)
           || (t.zp && z_sign) || (t.zn && !z_sign) || t.c;
  endfunction

  // Hold rotation chain state
  um_fix_t                  rot_x    [CHAIN+1];
  um_fix_t                  rot_y    [CHAIN+1];
  logic signed [WIDE_W-1:0] rot_z    [CHAIN+1];
  logic        [ DIR_W-1:0] rot_word [CHAIN+1];
  logic signed [      11:0] rot_ref_x[CHAIN+1];
  logic        [       7:0] rot_ref_y[CHAIN+1];
  logic        [       4:0] rot_flags[CHAIN+1];
  rot_ctrl_t                rot_ctrl [CHAIN+1];
  lane_ctrl_t               lane_q   [  CHAIN];

  assign hexp_active = rot_ctrl[0].hexp;

  always_ff @(posedge clk_i) begin
    rot_x[0]     <= start_x;
    rot_y[0]     <= start_y;
    rot_z[0]     <= start_z;
    rot_ref_x[0] <= start_ref;
    rot_word[0]  <= word_q[3];
    rot_ref_y[0] <= align_ref_y;
    rot_flags[0] <= {copy_sign_y_q[3], copy_sign_x_q[3], zero_z, zero_y, zero_x};
    rot_ctrl[0]  <= rot_start;
    if (zero_follow) begin
      rot_ctrl[0].hold   <= 1'b1;
      rot_ctrl[0].kind_x <= KIND_PASS;
      rot_ctrl[0].kind_y <= KIND_PASS;
    end
  end

  // Run the rotation chain
  for (genvar k = 0; k < CHAIN; k++) begin : g_rot
    localparam int unsigned S = PE_ROT_STAGE + k;
    localparam bit HAS_OWN = k < CORDIC_ITERS;
    localparam bit HAS_LAG = k >= PE_LOCK_LAG;
    localparam int unsigned OWN = HAS_OWN ? k : 0;
    localparam int unsigned LAGGED = HAS_LAG ? k - PE_LOCK_LAG : 0;

    // Take the exponential argument from its unit
    // Range reduction ends a stage after the chain starts, which the
    // exponential's lag in the first chain stage absorbs. The unit gives zero
    // for other operations, and the exponential holds z at zero until here,
    // so an OR joins the two.
    logic signed [WIDE_W-1:0] z_in;
    logic signed [      11:0] ref_in;
    logic                     z_sign;

    if (k == PE_LOCK_LAG) begin : g_exp_start
      logic hexp_q;

      always_ff @(posedge clk_i) begin
        hexp_q <= rot_ctrl[k-1].hexp;
      end

      assign z_in   = rot_z[k] | hexp_rest;
      assign ref_in = hexp_q ? hexp_ref : rot_ref_x[k];
      assign z_sign = rot_z[k][WIDE_W-1] || hexp_rest[WIDE_W-1];
    end else begin : g_chain_start
      assign z_in   = rot_z[k];
      assign ref_in = rot_ref_x[k];
      assign z_sign = rot_z[k][WIDE_W-1];
    end

    // Load the lane controls a stage ahead
    // Copies of equal bits are kept apart on purpose, since synthesis joins
    // equal registers and the joined bit would drive every lane again. The
    // reset clears the terms with the valid bits, so the source bits read 0.
    lane_ctrl_t lane_next;

    if (k == 0) begin : g_lane_first
      assign lane_next = lane_ctrl(k, valid[S-1], rot_start, word_q[3][0]);
    end else begin : g_lane
      assign lane_next = lane_ctrl(k, valid[S-1], rot_ctrl[k-1], rot_word[k-1][OWN]);
    end

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_q[k] <= '0;
      end else begin
        lane_q[k] <= lane_next;
      end
    end

    // Sum the direction terms
    // A lockstep bit comes from the source's register of the stage before,
    // so only the source select sits ahead of the term gates.
    logic       lock_bit;
    logic       y_sign;
    logic [3:0] sub;
    logic       angle_dir;

    assign y_sign = rot_y[k][FIX_W-1];

    if (HAS_LAG) begin : g_lock
      assign lock_bit = lock_dir_i[LAGGED];
      assign lock_sel_o[LAGGED] = rot_ctrl[k].dir_pe;
    end else begin : g_own
      assign lock_bit = 1'b0;
    end

    for (genvar h = 0; h < 4; h++) begin : g_sub
      assign sub[h] = sub_sum(lane_q[k].sub[h], lock_bit, y_sign, z_sign);
    end
    assign angle_dir = (lane_q[k].angle[0] && !y_sign) || (lane_q[k].angle[1] && z_sign)
                       || lane_q[k].angle[2];

    um_pe_rot_stage #(
        .CIRC_SHIFT(HAS_OWN ? k : -1),
        .ALT_SHIFT (HAS_LAG ? int'(LAGGED) : -1),
        .HYP_SHIFT (HAS_LAG ? HYP_SHIFTS[LAGGED] : -1),
        .CIRC_ANGLE(HAS_OWN ? ATAN[OWN] : 0),
        .HYP_ANGLE (HAS_LAG ? ATANH[LAGGED] : 0),
        .ANGLE_W   (WIDE_W),
        .BOTH_SUMS (1'b1)
    ) u_stage (
        .clk_i        (clk_i),
        .x_i          (rot_x[k]),
        .y_i          (rot_y[k]),
        .z_i          (z_in),
        .sub_i        (sub),
        .angle_dir_i  (angle_dir),
        .shift_x_sel_i(lane_q[k].shift_x),
        .shift_y_sel_i(lane_q[k].shift_y),
        .step_sel_i   (lane_q[k].step),
        .hold_i       (lane_q[k].hold),
        .x_o          (rot_x[k+1]),
        .y_o          (rot_y[k+1]),
        .z_o          (rot_z[k+1])
    );

    // Record directions
    // The source bus carries each bit from the register after its stage.
    always_ff @(posedge clk_i) begin
      rot_word[k+1] <= rot_word[k];
      if (HAS_OWN) rot_word[k+1][OWN] <= sub[2];
      rot_ref_x[k+1] <= ref_in;
      rot_ref_y[k+1] <= rot_ref_y[k];
      rot_flags[k+1] <= rot_flags[k];
      rot_ctrl[k+1]  <= rot_ctrl[k];
    end

    if (HAS_OWN) begin : g_source
      assign src_dir_o[k] = rot_word[k+1][k];
    end
  end

  // Compensate gain and normalize
  localparam int unsigned POST = PE_ROT_STAGE + CHAIN;

  logic             is_copy;
  logic [1:0][24:0] coef_x_q;
  logic [1:0][24:0] coef_y_q;
  logic             sum_x_q;

  assign is_copy = ctrl[POST].op == PE_COPY;

  // Register the gain coefficients beside the last chain stage
  // The coefficient bits gate every partial-product row, so they leave a
  // register of their own rather than a decoder, in one copy for each half
  // row. Synthesis joins equal registers, so the copies are kept apart.
  function automatic logic [24:0] gain_coef(logic [2:0] kind);
    unique case (kind)
      KIND_CIRC:     return CORDIC_KINV;
      KIND_HYP:      return HYP_GAIN;
      KIND_THIRDS:   return SCALE_TWO_THIRDS;
      KIND_FIFTHS:   return SCALE_FOUR_FIFTHS;
      KIND_SEVENTHS: return SCALE_FOUR_SEVENTHS;
      default:       return 25'(1) << 24;
    endcase
  endfunction

  (* keep *)
  always_ff @(posedge clk_i) begin
    coef_x_q <= {2{gain_coef(rot_ctrl[CHAIN-1].kind_x)}};
    coef_y_q <= {2{gain_coef(rot_ctrl[CHAIN-1].kind_y)}};
  end

  always_ff @(posedge clk_i) begin
    sum_x_q <= rot_ctrl[CHAIN-1].kind_x == KIND_SUM;
  end

  um_flt_t result_x;
  um_flt_t result_y;
  um_flt_t result_z;

  um_pe_post #(
      .WIDTH(FIX_W),
      .GAIN (1'b1)
  ) u_post_x (
      .clk_i      (clk_i),
      .value_i    (rot_x[CHAIN]),
      .extra_i    (rot_y[CHAIN]),
      .coef_i     (coef_x_q),
      .sum_i      (sum_x_q),
      .ref_i      (rot_ref_x[CHAIN]),
      .zero_i     (rot_flags[CHAIN][0]),
      .copy_i     (is_copy),
      .copy_sign_i(rot_flags[CHAIN][3]),
      .result_o   (result_x)
  );

  um_pe_post #(
      .WIDTH(FIX_W),
      .GAIN (1'b1)
  ) u_post_y (
      .clk_i      (clk_i),
      .value_i    (rot_y[CHAIN]),
      .extra_i    ('0),
      .coef_i     (coef_y_q),
      .sum_i      (1'b0),
      .ref_i      (is_copy ? 12'(rot_ref_y[CHAIN]) : rot_ref_x[CHAIN]),
      .zero_i     (rot_flags[CHAIN][1]),
      .copy_i     (is_copy),
      .copy_sign_i(rot_flags[CHAIN][4]),
      .result_o   (result_y)
  );

  um_pe_post #(
      .WIDTH(WIDE_W),
      .GAIN (1'b0)
  ) u_post_z (
      .clk_i      (clk_i),
      .value_i    (rot_z[CHAIN]),
      .extra_i    ('0),
      .coef_i     ('0),
      .sum_i      (1'b0),
      .ref_i      (12'(FLT_BIAS)),
      .zero_i     (rot_flags[CHAIN][2]),
      .copy_i     (1'b0),
      .copy_sign_i(1'b0),
      .result_o   (result_z)
  );

  // Emit direction word
  um_dir_t out_word_q[POST+1:L_PE];

  always_ff @(posedge clk_i) begin
    out_word_q[POST+1] <= (ctrl[POST].op inside {PE_CVEC, PE_CROTA}) ? rot_word[CHAIN] : '0;
    for (int s = POST + 2; s <= L_PE; s++) out_word_q[s] <= out_word_q[s-1];
  end

  assign out_o = '{
          valid: valid[L_PE],
          x: result_x,
          y: result_y,
          z: result_z,
          dir: out_word_q[L_PE]
      };

endmodule
