// Value processing element

module um_pe_value
  import um_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  um_vpe_in_t              in_i,
    input  um_dir_t                 lock_dir_i,
    output um_pe_idx_t  [DIR_W-1:0] lock_sel_o,
    output um_dir_t                 src_dir_o,
    output um_dir_t                 dir_o,
    output um_vpe_out_t             out_o
);

  localparam int unsigned SIG_W = FLT_FRAC_W + 1;
  localparam int unsigned EXP_ROWS = FLT_EXP_W + 1;
  localparam logic [DIR_W-1:0] MIRROR_MASK = DIR_W'((1 << CORDIC_ITERS) - 1);
  localparam logic [1:0] KIND_PASS = 2'd0;
  localparam logic [1:0] KIND_CIRC = 2'd1;
  localparam logic [1:0] KIND_HYP = 2'd2;
  localparam logic [1:0] KIND_SUM = 2'd3;

  typedef struct packed {
    um_pe_op_e  op;
    logic       lock;
    logic       mirror;
    um_pe_idx_t dir_pe;
    logic       half;
  } ctrl_t;

  // Check the fixed stage layout
  // Alignment applies the quadrant bit in its third stage, and the gain and
  // normalization lanes take five stages after the last micro-rotation.
  if (PE_QUAD_STAGE != 2 || PE_ROT_STAGE != 5 || L_PE != PE_ROT_STAGE + CORDIC_ITERS + 5)
  begin : g_layout_error
    $error("PE stage constants do not match the PE pipeline");
  end

  // Pipeline valid and control
  logic  [L_PE:0] valid;
  ctrl_t          ctrl  [L_PE+1];

  assign valid[0] = in_i.ctrl.valid;
  assign ctrl[0] = '{
          op: in_i.ctrl.op,
          lock: in_i.ctrl.op == PE_CROT && in_i.ctrl.dsrc == DSRC_LOCK,
          mirror: in_i.ctrl.mirror,
          dir_pe: in_i.ctrl.dir_pe,
          half: in_i.ctrl.half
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

  um_pe_hexp u_hexp (
      .clk_i (clk_i),
      .x_i   (in_i.x),
      .rest_o(hexp_rest),
      .ref_o (hexp_ref)
  );

  // Set up quadrant, stored word, log and mean
  logic                               cvec_quad;
  logic    [   DIR_W-1:0]             stored_word;
  logic    [   SIG_W-1:0]             sig_x;
  logic    [   SIG_W-1:0]             sig_y;
  logic                               positive_x;
  logic                               positive_y;
  logic    [         8:0]             exp_sum;
  logic    [EXP_ROWS-1:0][WIDE_W-1:0] log_rows;
  logic    [  WIDE_W-1:0]             log_sum;
  logic    [  WIDE_W-1:0]             log_carry;
  um_fix_t                            hyp_x;
  um_fix_t                            hyp_y;

  assign cvec_quad = in_i.x.sign && in_i.x.exponent != '0;
  assign stored_word = (in_i.ctrl.op == PE_CROT && in_i.ctrl.dsrc == DSRC_STORE)
                       ? (in_i.dir ^ (in_i.ctrl.mirror ? MIRROR_MASK : '0)) : '0;
  assign sig_x = {1'b1, in_i.x.fraction};
  assign sig_y = {1'b1, in_i.y.fraction};
  assign positive_x = !in_i.x.sign && in_i.x.exponent != '0;
  assign positive_y = !in_i.y.sign && in_i.y.exponent != '0;
  assign exp_sum = {1'b0, in_i.x.exponent} + {1'b0, in_i.y.exponent};

  // Form rows of (e - 127) x LN2
  always_comb begin
    for (int j = 0; j < FLT_EXP_W; j++) begin
      log_rows[j] = in_i.x.exponent[j] ? (WIDE_W'(FIX_LN2) << j) : '0;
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

  logic    [       2:1] cvec_quad_q;
  logic    [ DIR_W-1:0] word_q        [1:4];
  logic    [WIDE_W-1:0] log_sum_q1;
  logic    [WIDE_W-1:0] log_carry_q1;
  um_fix_t              hyp_x_q       [1:4];
  um_fix_t              hyp_y_q       [1:4];
  logic    [       4:1] positive_q;
  logic    [       7:0] mean_ref_q    [1:4];
  logic    [       4:1] copy_sign_x_q;
  logic    [       4:1] copy_sign_y_q;

  always_ff @(posedge clk_i) begin
    cvec_quad_q[1]   <= cvec_quad;
    word_q[1]        <= stored_word;
    log_sum_q1       <= log_sum;
    log_carry_q1     <= log_carry;
    hyp_x_q[1]       <= hyp_x;
    hyp_y_q[1]       <= hyp_y;
    positive_q[1]    <= (in_i.ctrl.op == PE_HLOG) ? positive_x : positive_x && positive_y;
    mean_ref_q[1]    <= exp_sum[8:1];
    copy_sign_x_q[1] <= in_i.x.sign;
    copy_sign_y_q[1] <= in_i.y.sign;
  end

  // Add log offset and mean operands
  logic [WIDE_W-1:0] log_offset_q2;

  always_ff @(posedge clk_i) begin
    cvec_quad_q[2] <= cvec_quad_q[1];
    word_q[2]      <= word_q[1];
    log_offset_q2  <= log_sum_q1 + log_carry_q1;
    if (ctrl[1].op == PE_HGM) begin
      hyp_x_q[2] <= hyp_x_q[1] + hyp_y_q[1];
      hyp_y_q[2] <= hyp_x_q[1] - hyp_y_q[1];
    end else begin
      hyp_x_q[2] <= hyp_x_q[1];
      hyp_y_q[2] <= hyp_y_q[1];
    end
  end

  // Resolve quadrant bit
  logic quad_own;

  always_comb begin
    quad_own = 1'b0;
    if (valid[PE_QUAD_STAGE]) begin
      unique case (ctrl[PE_QUAD_STAGE].op)
        PE_CVEC:  quad_own = cvec_quad_q[2];
        PE_CROTA: quad_own = angle_quad;
        PE_CROT:  quad_own = !ctrl[PE_QUAD_STAGE].lock && word_q[2][DIR_QUAD_BIT];
        default:  quad_own = 1'b0;
      endcase
    end
  end

  assign quad = (valid[PE_QUAD_STAGE] && ctrl[PE_QUAD_STAGE].lock) ? lock_dir_i[DIR_QUAD_BIT] : quad_own;
  assign src_dir_o[DIR_QUAD_BIT] = quad_own;
  assign dir_o[DIR_QUAD_BIT] = quad;
  assign lock_sel_o[DIR_QUAD_BIT] = ctrl[PE_QUAD_STAGE].dir_pe;

  logic [WIDE_W-1:0] log_offset_q[3:4];

  always_ff @(posedge clk_i) begin
    word_q[3]       <= {quad, word_q[2][CORDIC_ITERS-1:0]};
    log_offset_q[3] <= log_offset_q2;
  end

  // Pre-add aligned operands
  um_fix_t       pre_sum_q4;
  um_fix_t       pre_diff_q4;
  um_fix_t       align_x_q4;
  um_fix_t       align_y_q4;
  logic    [7:0] align_ref_x_q4;
  logic    [7:0] align_ref_y_q4;
  logic          align_zero_q4;
  um_fix_t       angle_q4;

  always_ff @(posedge clk_i) begin
    word_q[4]       <= word_q[3];
    log_offset_q[4] <= log_offset_q[3];
    pre_sum_q4      <= align_x + align_y;
    pre_diff_q4     <= align_x - align_y;
    align_x_q4      <= align_x;
    align_y_q4      <= align_y;
    align_ref_x_q4  <= align_ref_x;
    align_ref_y_q4  <= align_ref_y;
    align_zero_q4   <= align_zero;
    angle_q4        <= angle;
  end

  for (genvar s = 3; s <= 4; s++) begin : g_hyp_delay
    always_ff @(posedge clk_i) begin
      hyp_x_q[s] <= hyp_x_q[s-1];
      hyp_y_q[s] <= hyp_y_q[s-1];
    end
  end

  for (genvar s = 2; s <= 4; s++) begin : g_side_delay
    always_ff @(posedge clk_i) begin
      positive_q[s]    <= positive_q[s-1];
      mean_ref_q[s]    <= mean_ref_q[s-1];
      copy_sign_x_q[s] <= copy_sign_x_q[s-1];
      copy_sign_y_q[s] <= copy_sign_y_q[s-1];
    end
  end

  // Halve and pick start values
  um_fix_t                  start_x;
  um_fix_t                  start_y;
  logic signed [WIDE_W-1:0] start_z;
  logic signed [      11:0] start_ref;
  logic                     zero_x;
  logic                     zero_y;
  logic                     zero_z;

  always_comb begin
    start_x   = align_x_q4;
    start_y   = align_y_q4;
    start_z   = '0;
    start_ref = 12'(align_ref_x_q4);
    unique case (ctrl[4].op)
      PE_CVEC:  start_z = word_q[4][DIR_QUAD_BIT] ? WIDE_W'(FIX_PI) : '0;
      PE_CROTA: start_z = WIDE_W'(angle_q4);
      PE_HLOG: begin
        start_x = hyp_x_q[4];
        start_y = hyp_y_q[4];
        start_z = log_offset_q[4];
      end
      PE_HGM: begin
        start_x   = hyp_x_q[4];
        start_y   = hyp_y_q[4];
        start_ref = 12'(mean_ref_q[4]);
      end
      PE_HEXP: begin
        start_x = HYP_INV;
        start_y = '0;
      end
      PE_PRE: begin
        start_x = ctrl[4].half ? ((pre_sum_q4 + FIX_W'(1)) >>> 1) : pre_sum_q4;
        start_y = ctrl[4].half ? ((pre_diff_q4 + FIX_W'(1)) >>> 1) : pre_diff_q4;
      end
      default:  ;
    endcase
    zero_x = ctrl[4].op inside {PE_NOP, PE_HLOG} || (ctrl[4].op == PE_HGM && !positive_q[4]);
    zero_y = !(ctrl[4].op inside {PE_CVEC, PE_CROT, PE_CROTA, PE_PRE, PE_COPY});
    zero_z = !((ctrl[4].op == PE_CVEC && !align_zero_q4) || (ctrl[4].op == PE_HLOG && positive_q[4]));
  end

  // Decode rotation control once
  typedef struct packed {
    logic       by_y;
    logic       by_z;
    logic       stored;
    logic       locked;
    logic       hold;
    logic [1:0] hyp;
    logic       doubled;
    logic       mirror;
    um_pe_idx_t dir_pe;
    logic [1:0] kind_x;
    logic [1:0] kind_y;
  } rot_ctrl_t;

  logic [1:0] start_kind_x;
  logic [1:0] start_kind_y;

  always_comb begin
    unique case (ctrl[4].op)
      PE_CVEC, PE_CROT, PE_CROTA: start_kind_x = KIND_CIRC;
      PE_HGM:                     start_kind_x = KIND_HYP;
      PE_HEXP:                    start_kind_x = KIND_SUM;
      default:                    start_kind_x = KIND_PASS;
    endcase
    start_kind_y = (ctrl[4].op inside {PE_CVEC, PE_CROT, PE_CROTA}) ? KIND_CIRC : KIND_PASS;
  end

  rot_ctrl_t rot_start;

  assign rot_start = '{
          by_y: ctrl[4].op inside {PE_CVEC, PE_HLOG, PE_HGM},
          by_z: ctrl[4].op inside {PE_CROTA, PE_HEXP},
          stored: ctrl[4].op == PE_CROT && !ctrl[4].lock,
          locked: ctrl[4].op == PE_CROT && ctrl[4].lock,
          hold: !(ctrl[4].op inside {PE_CVEC, PE_CROT, PE_CROTA, PE_HLOG, PE_HGM, PE_HEXP}),
          hyp: {2{ctrl[4].op inside {PE_HLOG, PE_HGM, PE_HEXP}}},
          doubled: ctrl[4].op == PE_HLOG,
          mirror: ctrl[4].mirror,
          dir_pe: ctrl[4].dir_pe,
          kind_x: start_kind_x,
          kind_y: start_kind_y
      };

  // Hold rotation chain state
  um_fix_t                  rot_x         [CORDIC_ITERS+1];
  um_fix_t                  rot_y         [CORDIC_ITERS+1];
  logic signed [WIDE_W-1:0] rot_z         [CORDIC_ITERS+1];
  logic        [ DIR_W-1:0] rot_word      [CORDIC_ITERS+1];
  logic signed [      11:0] rot_ref_x     [CORDIC_ITERS+1];
  logic        [       7:0] rot_ref_y     [CORDIC_ITERS+1];
  logic        [       4:0] rot_flags     [CORDIC_ITERS+1];
  rot_ctrl_t                rot_ctrl      [CORDIC_ITERS+1];
  um_fix_t                  term_x_q5;
  um_fix_t                  term_y_q5;
  logic        [       1:0] term_round_q5;
  um_fix_t                  start_x_q5;
  logic signed [WIDE_W-1:0] start_z_q5;
  logic signed [      11:0] start_ref_q5;

  always_ff @(posedge clk_i) begin
    start_x_q5   <= start_x;
    rot_y[0]     <= start_y;
    start_z_q5   <= start_z;
    start_ref_q5 <= start_ref;
    rot_word[0]  <= word_q[4];
    rot_ref_y[0] <= align_ref_y_q4;
    rot_flags[0] <= {copy_sign_y_q[4], copy_sign_x_q[4], zero_z, zero_y, zero_x};
    rot_ctrl[0]  <= rot_start;
  end

  // Shift the first terms a stage early
  // Micro-rotation 0 shifts by 0 in circular and by 1 in hyperbolic mode.
  // Choosing here keeps the mode select out of its adders.
  always_ff @(posedge clk_i) begin
    if (rot_start.hyp[0]) begin
      term_x_q5     <= start_x >>> 1;
      term_y_q5     <= start_y >>> 1;
      term_round_q5 <= {start_y[0], start_x[0]};
    end else begin
      term_x_q5     <= start_x;
      term_y_q5     <= start_y;
      term_round_q5 <= 2'b00;
    end
  end

  // Take exponential start from its unit
  assign rot_x[0] = start_x_q5;
  assign rot_z[0] = (ctrl[5].op == PE_HEXP) ? hexp_rest : start_z_q5;
  assign rot_ref_x[0] = (ctrl[5].op == PE_HEXP) ? hexp_ref : start_ref_q5;

  // Run micro-rotations
  for (genvar i = 0; i < CORDIC_ITERS; i++) begin : g_rot
    localparam int unsigned S = PE_ROT_STAGE + i;

    logic dir;

    // Pick the direction of this stage
    // The own direction never depends on the lockstep input, so the source
    // bus stays free of paths between PEs.
    logic own_dir;

    always_comb begin
      own_dir = 1'b0;
      if (valid[S]) begin
        if (rot_ctrl[i].by_y) own_dir = !rot_y[i][FIX_W-1];
        else if (rot_ctrl[i].by_z) own_dir = rot_z[i][WIDE_W-1];
        else if (rot_ctrl[i].stored) own_dir = rot_word[i][i];
      end
    end

    assign dir = (valid[S] && rot_ctrl[i].locked) ? (lock_dir_i[i] ^ rot_ctrl[i].mirror) : own_dir;
    assign dir_o[i] = dir;
    assign src_dir_o[i] = own_dir;
    assign lock_sel_o[i] = rot_ctrl[i].dir_pe;

    um_pe_rot_stage #(
        .STAGE     (i),
        .HYPERBOLIC(1'b1),
        .ANGLE_W   (WIDE_W),
        .PRESHIFTED(i == 0)
    ) u_stage (
        .clk_i       (clk_i),
        .x_i         (rot_x[i]),
        .y_i         (rot_y[i]),
        .z_i         (rot_z[i]),
        .dir_i       (dir),
        .angle_dir_i (own_dir),
        .hyp_i       (rot_ctrl[i].hyp),
        .double_i    (rot_ctrl[i].doubled),
        .hold_i      (rot_ctrl[i].hold),
        .term_x_i    (term_x_q5),
        .term_y_i    (term_y_q5),
        .term_round_i(term_round_q5),
        .x_o         (rot_x[i+1]),
        .y_o         (rot_y[i+1]),
        .z_o         (rot_z[i+1])
    );

    always_ff @(posedge clk_i) begin
      rot_word[i+1] <= rot_word[i];
      rot_word[i+1][i] <= dir;
      rot_ref_x[i+1] <= rot_ref_x[i];
      rot_ref_y[i+1] <= rot_ref_y[i];
      rot_flags[i+1] <= rot_flags[i];
      rot_ctrl[i+1] <= rot_ctrl[i];
    end
  end

  // Compensate gain and normalize
  localparam int unsigned POST = PE_ROT_STAGE + CORDIC_ITERS;

  logic        is_copy;
  logic [24:0] coef_x_q;
  logic [24:0] coef_y_q;
  logic        sum_x_q;

  assign is_copy = ctrl[POST].op == PE_COPY;

  // Register the gain coefficients beside the last micro-rotation
  // The coefficient bits gate every partial-product row, so they leave a
  // register of their own rather than a decoder.
  function automatic logic [24:0] gain_coef(logic [1:0] kind);
    unique case (kind)
      KIND_CIRC: return CORDIC_KINV;
      KIND_HYP:  return HYP_GAIN;
      default:   return 25'(1) << 24;
    endcase
  endfunction

  always_ff @(posedge clk_i) begin
    coef_x_q <= gain_coef(rot_ctrl[CORDIC_ITERS-1].kind_x);
    coef_y_q <= gain_coef(rot_ctrl[CORDIC_ITERS-1].kind_y);
    sum_x_q  <= rot_ctrl[CORDIC_ITERS-1].kind_x == KIND_SUM;
  end

  um_flt_t result_x;
  um_flt_t result_y;
  um_flt_t result_z;

  um_pe_post #(
      .WIDTH(FIX_W),
      .GAIN (1'b1)
  ) u_post_x (
      .clk_i      (clk_i),
      .value_i    (rot_x[CORDIC_ITERS]),
      .extra_i    (rot_y[CORDIC_ITERS]),
      .coef_i     (coef_x_q),
      .sum_i      (sum_x_q),
      .ref_i      (rot_ref_x[CORDIC_ITERS]),
      .zero_i     (rot_flags[CORDIC_ITERS][0]),
      .copy_i     (is_copy),
      .copy_sign_i(rot_flags[CORDIC_ITERS][3]),
      .result_o   (result_x)
  );

  um_pe_post #(
      .WIDTH(FIX_W),
      .GAIN (1'b1)
  ) u_post_y (
      .clk_i      (clk_i),
      .value_i    (rot_y[CORDIC_ITERS]),
      .extra_i    ('0),
      .coef_i     (coef_y_q),
      .sum_i      (1'b0),
      .ref_i      (is_copy ? 12'(rot_ref_y[CORDIC_ITERS]) : rot_ref_x[CORDIC_ITERS]),
      .zero_i     (rot_flags[CORDIC_ITERS][1]),
      .copy_i     (is_copy),
      .copy_sign_i(rot_flags[CORDIC_ITERS][4]),
      .result_o   (result_y)
  );

  um_pe_post #(
      .WIDTH(WIDE_W),
      .GAIN (1'b0)
  ) u_post_z (
      .clk_i      (clk_i),
      .value_i    (rot_z[CORDIC_ITERS]),
      .extra_i    ('0),
      .coef_i     ('0),
      .sum_i      (1'b0),
      .ref_i      (12'(FLT_BIAS)),
      .zero_i     (rot_flags[CORDIC_ITERS][2]),
      .copy_i     (1'b0),
      .copy_sign_i(1'b0),
      .result_o   (result_z)
  );

  // Emit direction word
  um_dir_t out_word_q[POST+1:L_PE];

  always_ff @(posedge clk_i) begin
    out_word_q[POST+1] <= (ctrl[POST].op inside {PE_CVEC, PE_CROTA}) ? rot_word[CORDIC_ITERS] : '0;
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
