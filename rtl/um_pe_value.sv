// Value processing element

module um_pe_value
  import um_pkg::*;
  import um_pe_value_pkg::*;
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
  logic         [L_PE:0] valid;
  um_vpe_ctrl_t          ctrl  [LOCK_QUAD_STAGE:L_PE];

  assign valid[0] = in_i.ctrl.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid[L_PE:1] <= '0;
    end else begin
      valid[L_PE:1] <= valid[L_PE-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = LOCK_QUAD_STAGE + 1; s <= L_PE; s++) ctrl[s] <= ctrl[s-1];
  end

  // Align operands and form start values
  um_dir_t                   start_word;
  logic                      start_zero;
  um_fix_t                   start_x;
  um_fix_t                   start_y;
  logic signed [ WIDE_W-1:0] start_z;
  logic signed [       11:0] start_ref_x;
  logic        [        7:0] start_ref_y;
  logic        [FLAGS_W-1:0] start_flags;

  um_pe_start u_start (
      .clk_i       (clk_i),
      .in_i        (in_i),
      .quad_valid_i(valid[PE_QUAD_STAGE]),
      .lock_quad_i (lock_dir_i[DIR_QUAD_BIT]),
      .ctrl_o      (ctrl[LOCK_QUAD_STAGE]),
      .word_o      (start_word),
      .zero_o      (start_zero),
      .x_o         (start_x),
      .y_o         (start_y),
      .z_o         (start_z),
      .ref_x_o     (start_ref_x),
      .ref_y_o     (start_ref_y),
      .flags_o     (start_flags)
  );

  // Publish quadrant and zero bits
  // The zero bit is set when the published word is DIR_ZERO_WORD, which a
  // CVEC gives only for two zero operands.
  assign src_dir_o[DIR_QUAD_BIT]  = start_word[DIR_QUAD_BIT];
  assign src_zero_o               = start_zero;
  assign lock_sel_o[DIR_QUAD_BIT] = ctrl[LOCK_QUAD_STAGE].dir_pe;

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

  // Run the rotation chain
  logic        [ KIND_W-1:0] kind_x;
  logic        [ KIND_W-1:0] kind_y;
  um_fix_t                   rot_x;
  um_fix_t                   rot_y;
  logic signed [ WIDE_W-1:0] rot_z;
  logic signed [       11:0] rot_ref_x;
  logic        [        7:0] rot_ref_y;
  logic        [FLAGS_W-1:0] rot_flags;
  um_dir_t                   rot_word;

  um_pe_chain u_chain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid[PE_ROT_STAGE+CHAIN-2:PE_ROT_STAGE-1]),
      .ctrl_i       (ctrl[LOCK_QUAD_STAGE]),
      .x_i          (start_x),
      .y_i          (start_y),
      .z_i          (start_z),
      .ref_x_i      (start_ref_x),
      .ref_y_i      (start_ref_y),
      .flags_i      (start_flags),
      .word_i       (start_word),
      .lock_dir_i   (lock_dir_i[CORDIC_ITERS-1:0]),
      .lock_zero_i  (lock_zero_i),
      .hexp_rest_i  (hexp_rest),
      .hexp_ref_i   (hexp_ref),
      .hexp_active_o(hexp_active),
      .lock_sel_o   (lock_sel_o[CORDIC_ITERS-1:0]),
      .src_dir_o    (src_dir_o[CORDIC_ITERS-1:0]),
      .kind_x_o     (kind_x),
      .kind_y_o     (kind_y),
      .x_o          (rot_x),
      .y_o          (rot_y),
      .z_o          (rot_z),
      .ref_x_o      (rot_ref_x),
      .ref_y_o      (rot_ref_y),
      .flags_o      (rot_flags),
      .word_o       (rot_word)
  );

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
  function automatic logic [24:0] gain_coef(logic [KIND_W-1:0] kind);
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
    coef_x_q <= {2{gain_coef(kind_x)}};
    coef_y_q <= {2{gain_coef(kind_y)}};
  end

  always_ff @(posedge clk_i) begin
    sum_x_q <= kind_x == KIND_SUM;
  end

  um_flt_t result_x;
  um_flt_t result_y;
  um_flt_t result_z;

  um_pe_post #(
      .WIDTH(FIX_W),
      .GAIN (1'b1)
  ) u_post_x (
      .clk_i      (clk_i),
      .value_i    (rot_x),
      .extra_i    (rot_y),
      .coef_i     (coef_x_q),
      .sum_i      (sum_x_q),
      .ref_i      (rot_ref_x),
      .zero_i     (rot_flags[FLAG_ZERO_X]),
      .copy_i     (is_copy),
      .copy_sign_i(rot_flags[FLAG_SIGN_X]),
      .result_o   (result_x)
  );

  um_pe_post #(
      .WIDTH(FIX_W),
      .GAIN (1'b1)
  ) u_post_y (
      .clk_i      (clk_i),
      .value_i    (rot_y),
      .extra_i    ('0),
      .coef_i     (coef_y_q),
      .sum_i      (1'b0),
      .ref_i      (is_copy ? 12'(rot_ref_y) : rot_ref_x),
      .zero_i     (rot_flags[FLAG_ZERO_Y]),
      .copy_i     (is_copy),
      .copy_sign_i(rot_flags[FLAG_SIGN_Y]),
      .result_o   (result_y)
  );

  um_pe_post #(
      .WIDTH(WIDE_W),
      .GAIN (1'b0)
  ) u_post_z (
      .clk_i      (clk_i),
      .value_i    (rot_z),
      .extra_i    ('0),
      .coef_i     ('0),
      .sum_i      (1'b0),
      .ref_i      (12'(FLT_BIAS)),
      .zero_i     (rot_flags[FLAG_ZERO_Z]),
      .copy_i     (1'b0),
      .copy_sign_i(1'b0),
      .result_o   (result_z)
  );

  // Emit direction word
  um_dir_t out_word_q[POST+1:L_PE];

  always_ff @(posedge clk_i) begin
    out_word_q[POST+1] <= (ctrl[POST].op inside {PE_CVEC, PE_CROTA}) ? rot_word : '0;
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
