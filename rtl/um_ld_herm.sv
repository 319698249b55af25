// Hermitian screen of EVD inputs

module um_ld_herm
  import um_pkg::*;
#(
    localparam int unsigned WORD_BITS = 58
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [5:0] herm_shift_i,

    // Slot to check, after the rest of its screening has passed
    input  logic           check_valid_i,
    output logic           check_ready_o,
    input  um_stage_slot_t check_slot_i,
    input  um_order_t      check_order_i,
    input  um_scale_t      check_scale_i,

    // Staging reads in cycles that load steps leave free
    output logic                                          read_valid_o,
    input  logic                                          read_grant_i,
    output um_stage_slot_t                                read_slot_o,
    output um_step_idx_t                                  read_step_o,
    input  logic           [NUM_BANKS-1:0][WORD_BITS-1:0] read_word_i,

    // Result
    output logic           done_valid_o,
    output um_stage_slot_t done_slot_o,
    output logic           done_fail_o,
    output logic           done_zero_line_o
);

  `include "um_assert.svh"

  localparam int unsigned PART_W = WORD_BITS / 2;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned CMP_STAGES = 5;

  typedef struct packed {
    logic                  nonzero;
    logic                  sign;
    logic signed [8:0]     exponent;
    logic [FLT_FRAC_W-1:0] fraction;
  } stage_part_t;

  typedef enum logic [1:0] {
    HERM_IDLE,
    HERM_READ,
    HERM_COMPARE,
    HERM_DRAIN
  } herm_state_e;

  // One comparison |a - b| > 2^-h in flight
  typedef struct packed {
    logic                 valid;
    logic                 a_sign;
    logic [FLT_EXP_W-1:0] a_exp;
    logic [FLT_FRAC_W:0]  a_mag;
    logic                 b_sign;
    logic [FLT_EXP_W-1:0] b_exp;
    logic [FLT_FRAC_W:0]  b_mag;
  } cmp_in_t;

  herm_state_e                    state_q;
  um_stage_slot_t                 slot_q;
  um_order_t                      order_q;
  um_scale_t                      scale_q;
  logic           [FLT_EXP_W-1:0] limit_exp_q;
  um_step_idx_t                   read_step_q;
  logic                           reads_done_q;
  logic           [          2:0] captured_q;
  logic           [          2:0] steps;
  logic           [          2:0] row_q;
  logic           [          2:0] col_q;
  logic                           fail_q;
  logic           [ CMP_STAGES:0] pending;

  logic           [WORD_BITS-1:0] buffer_q        [LOAD_STEPS_MAX] [NUM_BANKS];
  logic                           capture_valid_q [  READ_LATENCY];
  um_step_idx_t                   capture_step_q  [  READ_LATENCY];

  // Pair pipeline
  logic                           pick_valid_q;
  logic                           pick_diag_q;
  logic           [          2:0] pick_row_q;
  logic           [          2:0] pick_col_q;
  logic           [          7:0] line_nonzero_q;
  logic           [          7:0] line_in_order;
  logic                           pick_nonzero;
  logic           [WORD_BITS-1:0] pick_upper_q;
  logic           [WORD_BITS-1:0] pick_lower_q;
  cmp_in_t                        cmp_re;
  cmp_in_t                        cmp_im;
  cmp_in_t                        cmp_re_q;
  cmp_in_t                        cmp_im_q;
  logic                           result_valid;
  logic                           result_re_valid;
  logic                           result_re;
  logic                           result_im;

  // Bank and step of an element
  function automatic logic [5:0] place(input logic [2:0] row, input logic [2:0] col,
                                       input um_order_t order);
    if (order <= um_order_t'(4)) begin
      return {2'd0, row[1:0], col[1:0]};
    end
    return {row[2:1], row[0], 3'(row + col)};
  endfunction

  // Drop the block scale and flush what falls below the range
  function automatic um_flt_t normalize(input stage_part_t part, input um_scale_t scale);
    um_flt_t result;
    result = FLT_ZERO;
    if (part.nonzero && SCALE_W'(part.exponent) > scale) begin
      result.sign = part.sign;
      result.exponent = FLT_EXP_W'(SCALE_W'(part.exponent) - scale);
      result.fraction = part.fraction;
    end
    return result;
  endfunction

  function automatic cmp_in_t compare_input(input logic valid, input um_flt_t a, input um_flt_t b,
                                            input logic negate_b);
    cmp_in_t value;
    value.valid  = valid;
    value.a_sign = a.sign;
    value.a_exp  = a.exponent;
    value.a_mag  = (a.exponent != '0) ? {1'b1, a.fraction} : '0;
    value.b_sign = b.sign ^ negate_b;
    value.b_exp  = b.exponent;
    value.b_mag  = (b.exponent != '0) ? {1'b1, b.fraction} : '0;
    return value;
  endfunction

  assign steps = (order_q <= um_order_t'(4)) ? 3'd1 : 3'((order_q + 4'd1) >> 1);
  assign check_ready_o = (state_q == HERM_IDLE);
  assign read_valid_o = (state_q == HERM_READ) && !reads_done_q;
  assign read_slot_o = slot_q;
  assign read_step_o = read_step_q;

  // Walk the reads, the pairs and the drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HERM_IDLE;
      slot_q <= '0;
      order_q <= '0;
      scale_q <= '0;
      limit_exp_q <= '0;
      read_step_q <= '0;
      reads_done_q <= 1'b0;
      captured_q <= '0;
      row_q <= '0;
      col_q <= '0;
    end else begin
      case (state_q)
        HERM_IDLE: begin
          if (check_valid_i) begin
            state_q <= HERM_READ;
            slot_q <= check_slot_i;
            order_q <= check_order_i;
            scale_q <= check_scale_i;
            limit_exp_q <= FLT_EXP_W'(FLT_BIAS) - FLT_EXP_W'(herm_shift_i);
            read_step_q <= '0;
            reads_done_q <= 1'b0;
            captured_q <= '0;
          end
        end
        HERM_READ: begin
          if (read_valid_o && read_grant_i) begin
            read_step_q  <= read_step_q + 1'b1;
            reads_done_q <= (3'(read_step_q) + 3'd1 == steps);
          end
          if (capture_valid_q[READ_LATENCY-1]) begin
            captured_q <= captured_q + 3'd1;
          end
          if (reads_done_q && captured_q == steps) begin
            state_q <= HERM_COMPARE;
            row_q   <= '0;
            col_q   <= '0;
          end
        end
        HERM_COMPARE: begin
          if (4'(col_q) + 4'd1 < order_q) begin
            col_q <= col_q + 3'd1;
          end else if (4'(row_q) + 4'd1 < order_q) begin
            row_q <= row_q + 3'd1;
            col_q <= row_q + 3'd1;
          end else begin
            state_q <= HERM_DRAIN;
          end
        end
        HERM_DRAIN: begin
          if (pending == '0) begin
            state_q <= HERM_IDLE;
          end
        end
        default: begin
          state_q <= HERM_IDLE;
        end
      endcase
    end
  end

  // Capture the words of each step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < READ_LATENCY; i++) begin
        capture_valid_q[i] <= 1'b0;
        capture_step_q[i]  <= '0;
      end
    end else begin
      capture_valid_q[0] <= read_valid_o && read_grant_i;
      capture_step_q[0]  <= read_step_q;
      for (int i = 1; i < READ_LATENCY; i++) begin
        capture_valid_q[i] <= capture_valid_q[i-1];
        capture_step_q[i]  <= capture_step_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_valid_q[READ_LATENCY-1]) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        buffer_q[capture_step_q[READ_LATENCY-1]][b] <= read_word_i[b];
      end
    end
  end

  // Pick a(r, c) and a(c, r) for r <= c
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_diag_q  <= 1'b0;
      pick_row_q   <= '0;
      pick_col_q   <= '0;
      pick_upper_q <= '0;
      pick_lower_q <= '0;
    end else begin
      logic [5:0] upper;
      logic [5:0] lower;
      upper = place(row_q, col_q, order_q);
      lower = place(col_q, row_q, order_q);
      pick_valid_q <= (state_q == HERM_COMPARE);
      pick_diag_q  <= (row_q == col_q);
      pick_row_q   <= row_q;
      pick_col_q   <= col_q;
      pick_upper_q <= buffer_q[upper[5:4]][upper[3:0]];
      pick_lower_q <= buffer_q[lower[5:4]][lower[3:0]];
    end
  end

  // Normalize both and pose the two comparisons of the pair
  always_comb begin
    um_flt_t upper_re;
    um_flt_t upper_im;
    um_flt_t lower_re;
    um_flt_t lower_im;
    upper_re = normalize(pick_upper_q[PART_W-1:0], scale_q);
    upper_im = normalize(pick_upper_q[WORD_BITS-1:PART_W], scale_q);
    lower_re = normalize(pick_lower_q[PART_W-1:0], scale_q);
    lower_im = normalize(pick_lower_q[WORD_BITS-1:PART_W], scale_q);
    pick_nonzero = (upper_re.exponent != '0) || (!pick_diag_q && upper_im.exponent != '0);
    if (pick_diag_q) begin
      cmp_re = compare_input(1'b0, upper_re, lower_re, 1'b0);
      cmp_im = compare_input(pick_valid_q, upper_im, FLT_ZERO, 1'b0);
    end else begin
      cmp_re = compare_input(pick_valid_q, upper_re, lower_re, 1'b0);
      cmp_im = compare_input(pick_valid_q, upper_im, lower_im, 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_re_q <= '0;
      cmp_im_q <= '0;
    end else begin
      cmp_re_q <= cmp_re;
      cmp_im_q <= cmp_im;
    end
  end

  um_ld_herm_cmp u_cmp_re (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (cmp_re_q.valid),
      .a_sign_i   (cmp_re_q.a_sign),
      .a_exp_i    (cmp_re_q.a_exp),
      .a_mag_i    (cmp_re_q.a_mag),
      .b_sign_i   (cmp_re_q.b_sign),
      .b_exp_i    (cmp_re_q.b_exp),
      .b_mag_i    (cmp_re_q.b_mag),
      .limit_exp_i(limit_exp_q),
      .valid_o    (result_re_valid),
      .over_o     (result_re)
  );

  um_ld_herm_cmp u_cmp_im (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (cmp_im_q.valid),
      .a_sign_i   (cmp_im_q.a_sign),
      .a_exp_i    (cmp_im_q.a_exp),
      .a_mag_i    (cmp_im_q.a_mag),
      .b_sign_i   (cmp_im_q.b_sign),
      .b_exp_i    (cmp_im_q.b_exp),
      .b_mag_i    (cmp_im_q.b_mag),
      .limit_exp_i(limit_exp_q),
      .valid_o    (result_valid),
      .over_o     (result_im)
  );

  // Mark the lines of the Hermitian part that hold a nonzero element. Element
  // (r, c) above the diagonal lands in row r and, mirrored, in row c.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_nonzero_q <= '0;
    end else if (state_q == HERM_IDLE && check_valid_i) begin
      line_nonzero_q <= '0;
    end else if (pick_valid_q && pick_nonzero) begin
      line_nonzero_q <= line_nonzero_q | (8'd1 << pick_row_q) | (8'd1 << pick_col_q);
    end
  end

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      line_in_order[i] = (um_order_t'(i) < order_q);
    end
  end

  // Count pairs in flight through the comparators
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending <= '0;
    end else begin
      pending <= {pending[CMP_STAGES-1:0], state_q == HERM_COMPARE};
    end
  end

  // Collect the result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= 1'b0;
      done_valid_o <= 1'b0;
      done_slot_o <= '0;
      done_fail_o <= 1'b0;
      done_zero_line_o <= 1'b0;
    end else begin
      if (state_q == HERM_IDLE && check_valid_i) begin
        fail_q <= 1'b0;
      end else if ((result_re_valid && result_re) || (result_valid && result_im)) begin
        fail_q <= 1'b1;
      end
      done_valid_o <= (state_q == HERM_DRAIN) && (pending == '0);
      done_slot_o <= slot_q;
      done_fail_o <= fail_q;
      done_zero_line_o <= ((line_in_order & ~line_nonzero_q) != '0);
    end
  end

  `UM_ASSERT(herm_capture_reading, capture_valid_q[READ_LATENCY-1] |-> state_q == HERM_READ)
  `UM_ASSERT(herm_result_checking, result_valid |-> state_q inside {HERM_COMPARE, HERM_DRAIN})
  `UM_ASSERT(
      herm_order,
      check_valid_i && check_ready_o |-> check_order_i >= um_order_t'(ORDER_MIN) && check_order_i <= um_order_t'(ORDER_MAX))

endmodule
