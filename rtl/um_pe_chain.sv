// Value PE rotation chain

module um_pe_chain
  import um_pkg::*;
  import um_pe_value_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic         [       CHAIN-1:0] valid_i,
    // The halving bit is read only by the start stages
    /* verilator lint_off UNUSEDSIGNAL */
    input  um_vpe_ctrl_t                    ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  um_fix_t                         x_i,
    input  um_fix_t                         y_i,
    input  logic signed  [      WIDE_W-1:0] z_i,
    input  logic signed  [            11:0] ref_x_i,
    input  logic         [             7:0] ref_y_i,
    input  logic         [     FLAGS_W-1:0] flags_i,
    input  um_dir_t                         word_i,
    input  logic         [CORDIC_ITERS-1:0] lock_dir_i,
    input  logic                            lock_zero_i,
    input  logic signed  [      WIDE_W-1:0] hexp_rest_i,
    input  logic signed  [            11:0] hexp_ref_i,
    output logic                            hexp_active_o,
    output um_pe_idx_t   [CORDIC_ITERS-1:0] lock_sel_o,
    output logic         [CORDIC_ITERS-1:0] src_dir_o,
    output logic         [      KIND_W-1:0] kind_x_o,
    output logic         [      KIND_W-1:0] kind_y_o,
    output um_fix_t                         x_o,
    output um_fix_t                         y_o,
    output logic signed  [      WIDE_W-1:0] z_o,
    output logic signed  [            11:0] ref_x_o,
    output logic         [             7:0] ref_y_o,
    output logic         [     FLAGS_W-1:0] flags_o,
    output um_dir_t                         word_o
);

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

  // Decode rotation control once
  // Lagging ops (lockstep and hyperbolic rotations) hold in the first chain
  // stage and run micro-rotation i in chain stage i + 1. The others run it in
  // chain stage i and hold in the last one.
  typedef struct packed {
    logic              by_y;
    logic              by_z;
    logic              stored;
    logic              locked;
    logic              hold;
    logic              lag;
    logic [1:0]        hyp;
    logic [1:0]        alt;
    logic              doubled;
    logic              hexp;
    logic              mirror;
    um_pe_idx_t        dir_pe;
    logic [KIND_W-1:0] kind_x;
    logic [KIND_W-1:0] kind_y;
  } rot_ctrl_t;

  logic [KIND_W-1:0] start_kind_x;
  logic [KIND_W-1:0] start_kind_y;
  logic              start_circ;
  logic              start_locked;
  logic              start_hyp;
  logic              start_hold;

  always_comb begin
    start_circ = ctrl_i.op inside {PE_CVEC, PE_CROT, PE_CROTA} && !ctrl_i.pass;
    unique case (ctrl_i.op)
      PE_HGM:    start_kind_x = KIND_HYP;
      PE_HEXP:   start_kind_x = KIND_SUM;
      PE_SCALE3: start_kind_x = KIND_THIRDS;
      PE_SCALE5: start_kind_x = KIND_FIFTHS;
      PE_SCALE7: start_kind_x = KIND_SEVENTHS;
      default:   start_kind_x = start_circ ? KIND_CIRC : KIND_PASS;
    endcase
    start_kind_y = start_circ ? KIND_CIRC : KIND_PASS;
    start_locked = ctrl_i.op == PE_CROT && ctrl_i.lock;
    start_hyp = ctrl_i.op inside {PE_HLOG, PE_HGM, PE_HEXP};
    start_hold   = !(ctrl_i.op inside {PE_CVEC, PE_CROT, PE_CROTA, PE_HLOG, PE_HGM, PE_HEXP})
                   || ctrl_i.pass;
  end

  rot_ctrl_t rot_start;
  logic      zero_follow;

  // Pass a lockstep CROTZ on its source's zero bit
  // It holds in the first chain stage anyway, so the bit reaches only the
  // registered control of the later stages.
  assign zero_follow = valid_i[0] && ctrl_i.follow_zero && lock_zero_i;

  assign rot_start = '{
          by_y: ctrl_i.op inside {PE_CVEC, PE_HLOG, PE_HGM},
          by_z: ctrl_i.op inside {PE_CROTA, PE_HEXP},
          stored: ctrl_i.op == PE_CROT && !ctrl_i.lock,
          locked: start_locked,
          hold: start_hold,
          lag: start_locked || start_hyp,
          hyp: {2{start_hyp}},
          alt: {2{start_locked}},
          doubled: ctrl_i.op == PE_HLOG,
          hexp: ctrl_i.op == PE_HEXP,
          mirror: ctrl_i.mirror,
          dir_pe: ctrl_i.dir_pe,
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
  um_fix_t                   rot_x    [CHAIN+1];
  um_fix_t                   rot_y    [CHAIN+1];
  logic signed [ WIDE_W-1:0] rot_z    [CHAIN+1];
  logic        [  DIR_W-1:0] rot_word [CHAIN+1];
  logic signed [       11:0] rot_ref_x[CHAIN+1];
  logic        [        7:0] rot_ref_y[CHAIN+1];
  logic        [FLAGS_W-1:0] rot_flags[CHAIN+1];
  rot_ctrl_t                 rot_ctrl [CHAIN+1];
  lane_ctrl_t                lane_q   [  CHAIN];

  assign hexp_active_o = rot_ctrl[0].hexp;

  always_ff @(posedge clk_i) begin
    rot_x[0]     <= x_i;
    rot_y[0]     <= y_i;
    rot_z[0]     <= z_i;
    rot_ref_x[0] <= ref_x_i;
    rot_word[0]  <= word_i;
    rot_ref_y[0] <= ref_y_i;
    rot_flags[0] <= flags_i;
    rot_ctrl[0]  <= rot_start;
    if (zero_follow) begin
      rot_ctrl[0].hold   <= 1'b1;
      rot_ctrl[0].kind_x <= KIND_PASS;
      rot_ctrl[0].kind_y <= KIND_PASS;
    end
  end

  // Run the rotation chain
  for (genvar k = 0; k < CHAIN; k++) begin : g_rot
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

      assign z_in   = rot_z[k] | hexp_rest_i;
      assign ref_in = hexp_q ? hexp_ref_i : rot_ref_x[k];
      assign z_sign = rot_z[k][WIDE_W-1] || hexp_rest_i[WIDE_W-1];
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
      assign lane_next = lane_ctrl(k, valid_i[k], rot_start, word_i[0]);
    end else begin : g_lane
      assign lane_next = lane_ctrl(k, valid_i[k], rot_ctrl[k-1], rot_word[k-1][OWN]);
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

  // Hand the last stage to the gain stages
  assign kind_x_o = rot_ctrl[CHAIN-1].kind_x;
  assign kind_y_o = rot_ctrl[CHAIN-1].kind_y;
  assign x_o      = rot_x[CHAIN];
  assign y_o      = rot_y[CHAIN];
  assign z_o      = rot_z[CHAIN];
  assign ref_x_o  = rot_ref_x[CHAIN];
  assign ref_y_o  = rot_ref_y[CHAIN];
  assign flags_o  = rot_flags[CHAIN];
  assign word_o   = rot_word[CHAIN];

endmodule
