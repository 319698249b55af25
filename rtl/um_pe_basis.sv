// Basis processing element

module um_pe_basis
  import um_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  um_bpe_in_t              in_i,
    input  um_dir_t                 lock_dir_i,
    input  logic                    lock_zero_i,
    output um_pe_idx_t  [DIR_W-1:0] lock_sel_o,
    output um_bpe_out_t             out_o
);

  localparam logic [DIR_W-1:0] MIRROR_MASK = DIR_W'((1 << CORDIC_ITERS) - 1);

  typedef struct packed {
    logic       lock;
    logic       mirror;
    um_pe_idx_t dir_pe;
    logic       pass;
    logic       follow_zero;
  } ctrl_t;

  localparam int unsigned LOCK_QUAD_STAGE = PE_QUAD_STAGE + PE_LOCK_LAG;
  localparam int unsigned LOCK_ROT_STAGE = PE_ROT_STAGE + PE_LOCK_LAG;

  // Check the fixed stage layout
  // Every basis rotation runs at the lockstep lag. Alignment applies a stored
  // quadrant bit in its third stage and a lockstep one a stage later, and the
  // gain and normalization lanes take five stages after the last
  // micro-rotation.
  if (LOCK_QUAD_STAGE != 3 || LOCK_ROT_STAGE != 5 || L_PE != LOCK_ROT_STAGE + CORDIC_ITERS + 5)
  begin : g_layout_error
    $error("PE stage constants do not match the PE pipeline");
  end

  // Pipeline valid and control
  logic  [L_PE:0] valid;
  ctrl_t          ctrl  [L_PE+1];

  assign valid[0] = in_i.ctrl.valid;
  assign ctrl[0] = '{
          lock: in_i.ctrl.dsrc == DSRC_LOCK,
          mirror: in_i.ctrl.mirror,
          dir_pe: in_i.ctrl.dir_pe,
          pass: in_i.ctrl.zpass && in_i.ctrl.dsrc == DSRC_STORE && in_i.dir == DIR_ZERO_WORD,
          follow_zero: in_i.ctrl.zpass && in_i.ctrl.dsrc == DSRC_LOCK
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid[L_PE:1] <= '0;
    end else begin
      valid[L_PE:1] <= valid[L_PE-1:0];
    end
  end

  // Pass on the zero bit of a lockstep source
  // The bit arrives with the quadrant bit, a stage before the first
  // micro-rotation loads its terms.
  logic zero_follow;

  always_ff @(posedge clk_i) begin
    for (int s = 1; s <= L_PE; s++) ctrl[s] <= ctrl[s-1];
    ctrl[LOCK_QUAD_STAGE+1].pass <= ctrl[LOCK_QUAD_STAGE].pass || zero_follow;
  end

  // Mirror stored word on entry
  logic [DIR_W-1:0] word_q[1:4];

  always_ff @(posedge clk_i) begin
    word_q[1] <= (in_i.ctrl.dsrc == DSRC_STORE)
                 ? (in_i.dir ^ (in_i.ctrl.mirror ? MIRROR_MASK : '0)) : '0;
    word_q[2] <= word_q[1];
  end

  // Apply stored quadrant bit in alignment
  logic quad;

  assign quad = valid[PE_QUAD_STAGE] && word_q[2][DIR_QUAD_BIT];

  // Align operands
  um_fix_t       align_x;
  um_fix_t       align_y;
  um_fix_t       align_neg_x;
  um_fix_t       align_neg_y;
  logic    [7:0] align_ref;
  logic    [7:0] align_ref_y;
  logic          align_zero;

  um_pe_align u_align (
      .clk_i  (clk_i),
      .x_i    (in_i.x),
      .y_i    (in_i.y),
      .copy_i (1'b0),
      .quad_i (quad),
      .x_o    (align_x),
      .y_o    (align_y),
      .neg_x_o(align_neg_x),
      .neg_y_o(align_neg_y),
      .ref_x_o(align_ref),
      .ref_y_o(align_ref_y),
      .zero_o (align_zero)
  );

  // Leave unused alignment outputs
  logic [8:0] unused_align;

  assign unused_align = {align_ref_y, align_zero};

  // Take lockstep quadrant bit a stage after alignment
  // The source's bit comes from its register, and a set bit picks the
  // negated pair.
  logic lock_quad;

  assign lock_quad = valid[LOCK_QUAD_STAGE] && ctrl[LOCK_QUAD_STAGE].lock
                     && lock_dir_i[DIR_QUAD_BIT];
  assign zero_follow = valid[LOCK_QUAD_STAGE] && ctrl[LOCK_QUAD_STAGE].follow_zero && lock_zero_i;
  assign lock_sel_o[DIR_QUAD_BIT] = ctrl[LOCK_QUAD_STAGE].dir_pe;

  // Delay to the rotation stage
  um_fix_t             rot_x        [CORDIC_ITERS+1];
  um_fix_t             rot_y        [CORDIC_ITERS+1];
  logic    [      7:0] rot_ref      [CORDIC_ITERS+1];
  logic    [DIR_W-1:0] rot_word     [CORDIC_ITERS+1];
  um_fix_t             align_x_q4;
  um_fix_t             align_y_q4;
  logic    [      7:0] align_ref_q4;

  always_ff @(posedge clk_i) begin
    word_q[3]    <= {quad, word_q[2][CORDIC_ITERS-1:0]};
    word_q[4]    <= word_q[3];
    align_x_q4   <= lock_quad ? align_neg_x : align_x;
    align_y_q4   <= lock_quad ? align_neg_y : align_y;
    align_ref_q4 <= align_ref;
    rot_x[0]     <= align_x_q4;
    rot_y[0]     <= align_y_q4;
    rot_ref[0]   <= align_ref_q4;
    rot_word[0]  <= word_q[4];
  end

  // Decode direction terms a stage ahead
  // Each half lane adds or subtracts by lp & lock bit | ln & !lock bit | c,
  // from registers of its own. The x lane subtracts where y adds. A zero
  // pass clears the terms and the shift select, so every stage adds zero.
  typedef struct packed {
    logic shift;
    logic c;
    logic ln;
    logic lp;
  } sub_terms_t;

  // Only the lock, mirror and pass fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sub_terms_t sub_terms(logic v, ctrl_t control, logic w, logic q);
    sub_terms_t t;
    logic       rotate;
    rotate  = v && !control.pass;
    t.shift = !(v && control.pass);
    t.lp    = rotate && control.lock && !(control.mirror ^ q);
    t.ln    = rotate && control.lock && (control.mirror ^ q);
    t.c     = v ? (rotate && !control.lock && (w ^ q)) : q;
    return t;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Run micro-rotations
  sub_terms_t [3:0] terms_q[CORDIC_ITERS];

  for (genvar i = 0; i < CORDIC_ITERS; i++) begin : g_rot
    localparam int unsigned S = LOCK_ROT_STAGE + i;

    // Load the lane terms
    // Synthesis joins equal registers, so the lane copies are kept apart.
    if (i == 0) begin : g_terms_first
      (* keep *)
      always_ff @(posedge clk_i) begin
        terms_q[i] <= {
          {2{sub_terms(valid[S-1], ctrl[S-1], word_q[4][0], 1'b0)}},
          {2{sub_terms(valid[S-1], ctrl[S-1], word_q[4][0], 1'b1)}}
        };
      end
    end else begin : g_terms
      (* keep *)
      always_ff @(posedge clk_i) begin
        terms_q[i] <= {
          {2{sub_terms(valid[S-1], ctrl[S-1], rot_word[i-1][i], 1'b0)}},
          {2{sub_terms(valid[S-1], ctrl[S-1], rot_word[i-1][i], 1'b1)}}
        };
      end
    end

    logic [3:0] sub;
    logic       unused_z;

    for (genvar h = 0; h < 4; h++) begin : g_lane
      assign sub[h] = (terms_q[i][h].lp && lock_dir_i[i]) || (terms_q[i][h].ln && !lock_dir_i[i])
                      || terms_q[i][h].c;
    end

    assign lock_sel_o[i] = ctrl[S].dir_pe;

    // Form the sum and the difference of each lane
    // The lockstep bit comes through the source select of the whole array,
    // so it only picks one of the two.
    um_pe_rot_stage #(
        .CIRC_SHIFT(i),
        .ANGLE_W   (1),
        .BOTH_SUMS (1'b1)
    ) u_stage (
        .clk_i        (clk_i),
        .x_i          (rot_x[i]),
        .y_i          (rot_y[i]),
        .z_i          (1'b0),
        .sub_i        (sub),
        .angle_dir_i  (1'b0),
        .shift_x_sel_i({{2'b00, terms_q[i][3].shift}, {2'b00, terms_q[i][2].shift}}),
        .shift_y_sel_i({{2'b00, terms_q[i][1].shift}, {2'b00, terms_q[i][0].shift}}),
        .step_sel_i   ({2{3'b001}}),
        .hold_i       (5'b00000),
        .x_o          (rot_x[i+1]),
        .y_o          (rot_y[i+1]),
        .z_o          (unused_z)
    );

    always_ff @(posedge clk_i) begin
      rot_ref[i+1]  <= rot_ref[i];
      rot_word[i+1] <= rot_word[i];
    end
  end

  // Compensate gain and normalize
  // A zero pass multiplies by one. The coefficient registers of the two
  // lanes and of each half row are kept apart, since each bit gates a
  // partial-product row.
  localparam int unsigned POST = LOCK_ROT_STAGE + CORDIC_ITERS;

  logic [1:0][24:0] coef_x_q;
  logic [1:0][24:0] coef_y_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    coef_x_q <= {2{ctrl[POST-1].pass ? 25'(1) << 24 : CORDIC_KINV}};
    coef_y_q <= {2{ctrl[POST-1].pass ? 25'(1) << 24 : CORDIC_KINV}};
  end

  um_flt_t result_x;
  um_flt_t result_y;

  um_pe_post #(
      .WIDTH(FIX_W),
      .GAIN (1'b1)
  ) u_post_x (
      .clk_i      (clk_i),
      .value_i    (rot_x[CORDIC_ITERS]),
      .extra_i    ('0),
      .coef_i     (coef_x_q),
      .sum_i      (1'b0),
      .ref_i      (12'(rot_ref[CORDIC_ITERS])),
      .zero_i     (1'b0),
      .copy_i     (1'b0),
      .copy_sign_i(1'b0),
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
      .ref_i      (12'(rot_ref[CORDIC_ITERS])),
      .zero_i     (1'b0),
      .copy_i     (1'b0),
      .copy_sign_i(1'b0),
      .result_o   (result_y)
  );

  assign out_o = '{valid: valid[L_PE], x: result_x, y: result_y};

endmodule
