// Input beat placement and screening

module um_ld_beat
  import um_pkg::*;
#(
    parameter int unsigned SLOTS = STAGE_SLOTS,
    localparam int unsigned WORD_BITS = 58,
    localparam int unsigned ADDR_W = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot set-up at intake
    input logic                 init_valid_i,
    input um_stage_slot_t       init_slot_i,
    input um_in_fmt_e           init_fmt_i,
    input um_order_t            init_order_i,
    input logic           [7:0] init_block_exp_i,
    input logic           [4:0] init_beats_i,

    // Input beats from the read engine
    input logic           beat_valid_i,
    input um_stage_slot_t beat_slot_i,
    input um_beat_t       beat_data_i,
    input logic           beat_error_i,

    // Staging writes, one word per bank
    output logic [NUM_BANKS-1:0]                write_en_o,
    output logic [NUM_BANKS-1:0][   ADDR_W-1:0] write_addr_o,
    output logic [NUM_BANKS-1:0][WORD_BITS-1:0] write_data_o,

    // Screening result once the last beat of a slot is placed
    output logic                 done_valid_o,
    output um_stage_slot_t       done_slot_o,
    output logic                 done_error_o,
    output logic                 done_nonfinite_o,
    output logic                 done_zero_line_o,
    output logic                 done_nonzero_o,
    output logic signed    [8:0] done_max_exp_o
);

  `include "um_assert.svh"

  localparam int unsigned LANES = 8;
  localparam int unsigned LINES = 8;
  localparam int unsigned PARTS = 2 * LANES;
  localparam int unsigned PART_W = 29;
  localparam int unsigned CVT_LATENCY = 3;
  localparam logic signed [8:0] EXP_NONE = 9'sh100;

  typedef struct packed {
    logic                  nonzero;
    logic                  sign;
    logic signed [8:0]     exponent;
    logic [FLT_FRAC_W-1:0] fraction;
  } stage_part_t;

  typedef struct packed {
    logic                  valid;
    um_stage_slot_t        slot;
    logic                  error;
    logic                  final_beat;
    um_order_t             order;
    logic [LANES-1:0]      lane_valid;
    logic [LANES-1:0][2:0] row;
    logic [LANES-1:0][2:0] col;
  } side_t;

  // Slot set-up and progress
  um_in_fmt_e                                slot_fmt_q       [      SLOTS];
  um_order_t                                 slot_order_q     [      SLOTS];
  logic           [      7:0]                slot_block_exp_q [      SLOTS];
  logic           [      3:0]                slot_row_q       [      SLOTS];
  logic           [      2:0]                slot_col_q       [      SLOTS];
  logic           [      4:0]                slot_beats_q     [      SLOTS];

  // Screening accumulators
  logic signed    [      8:0]                slot_max_q       [      SLOTS];
  logic signed    [      8:0]                slot_row_max_q   [      SLOTS] [LINES];
  logic signed    [      8:0]                slot_col_max_q   [      SLOTS] [LINES];
  logic           [SLOTS-1:0]                slot_nonfinite_q;
  logic           [SLOTS-1:0]                slot_error_q;

  // Beat pipeline
  logic                                      beat_valid_q;
  um_stage_slot_t                            beat_slot_q;
  um_beat_t                                  beat_data_q;
  logic                                      beat_error_q;
  side_t                                     side_s1;
  side_t                                     side_q           [CVT_LATENCY];
  logic           [LANES-1:0][NUM_BANKS-1:0] lane_bank_q;
  logic           [LANES-1:0][   ADDR_W-1:0] lane_addr_q;
  logic           [LANES-1:0][NUM_BANKS-1:0] lane_bank_d;
  logic           [LANES-1:0][   ADDR_W-1:0] lane_addr_d;
  logic           [PARTS-1:0][   PART_W-1:0] cvt_part;
  logic           [PARTS-1:0]                cvt_nonfinite;
  stage_part_t    [PARTS-1:0]                part;
  um_in_fmt_e                                beat_fmt;
  logic           [      7:0]                beat_block_exp;
  logic           [      3:0]                next_row;
  logic           [      2:0]                next_col;

  // Slot of the next beat, looked up a cycle ahead
  um_in_fmt_e                                ahead_fmt;
  um_order_t                                 ahead_order;
  logic           [      7:0]                ahead_block_exp;
  logic           [      3:0]                ahead_row;
  logic           [      2:0]                ahead_col;
  logic           [      4:0]                ahead_beats;
  um_in_fmt_e                                cur_fmt_q;
  um_order_t                                 cur_order_q;
  logic           [      7:0]                cur_block_exp_q;
  logic           [      3:0]                cur_row_q;
  logic           [      2:0]                cur_col_q;
  logic           [      4:0]                cur_beats_q;

  // Reduction stage
  logic                                      red_valid_q;
  um_stage_slot_t                            red_slot_q;
  logic                                      red_error_q;
  logic                                      red_final_q;
  um_order_t                                 red_order_q;
  logic                                      red_nonfinite_q;
  logic signed    [      8:0]                red_row_q        [      LINES] [    4];
  logic signed    [      8:0]                red_col_q        [      LINES] [    4];
  logic signed    [      8:0]                red_max_q        [          4];

  // Accumulators of the slot in the reduction stage, looked up a cycle ahead
  um_stage_slot_t                            ahead_slot;
  logic signed    [      8:0]                ahead_max;
  logic signed    [      8:0]                ahead_row_max    [      LINES];
  logic signed    [      8:0]                ahead_col_max    [      LINES];
  logic signed    [      8:0]                red_slot_max_q;
  logic signed    [      8:0]                red_slot_row_q   [      LINES];
  logic signed    [      8:0]                red_slot_col_q   [      LINES];

  logic signed    [      8:0]                beat_row         [      LINES] [    4];
  logic signed    [      8:0]                beat_col         [      LINES] [    4];
  logic                                      beat_nonfinite;
  logic signed    [      8:0]                beat_max4        [          4];
  logic signed    [      8:0]                merged_max;
  logic signed    [      8:0]                merged_row       [      LINES];
  logic signed    [      8:0]                merged_col       [      LINES];

  // Screening result, one cycle after the last merge
  logic                                      final_valid_q;
  um_stage_slot_t                            final_slot_q;
  um_order_t                                 final_order_q;
  logic signed    [      9:0]                flush_limit;
  logic                                      zero_line;

  function automatic logic signed [8:0] max_exp(input logic signed [8:0] a,
                                                input logic signed [8:0] b);
    return (a > b) ? a : b;
  endfunction

  // Largest of five by parallel compares
  // A tree of two-input maxima is three compares deep, which the merge can't
  // afford ahead of its forwarding to the next beat. The first of equal
  // maxima wins, so exactly one term is picked.
  function automatic logic signed [8:0] max_of_five(input logic [4:0][8:0] terms);
    logic [4:0] wins;
    logic [8:0] largest;
    for (int i = 0; i < 5; i++) begin
      wins[i] = 1'b1;
      for (int j = 0; j < 5; j++) begin
        if (j < i) begin
          wins[i] &= $signed(terms[i]) > $signed(terms[j]);
        end else if (j > i) begin
          wins[i] &= $signed(terms[i]) >= $signed(terms[j]);
        end
      end
    end
    largest = '0;
    for (int i = 0; i < 5; i++) begin
      largest |= wins[i] ? terms[i] : '0;
    end
    return $signed(largest);
  endfunction

  // Quotient and remainder of a small sum by the order, without a divider
  function automatic logic [5:0] split_index(input logic [3:0] sum, input um_order_t order);
    logic [2:0] quotient;
    logic [2:0] remainder;
    quotient  = '0;
    remainder = sum[2:0];
    for (int k = 1; k < 8; k++) begin
      if ({3'd0, sum} >= 7'(order) * 7'(k)) begin
        quotient  = 3'(k);
        remainder = 3'(7'(sum) - 7'(order) * 7'(k));
      end
    end
    return {quotient, remainder};
  endfunction

  // Look up the slot of the next beat
  // The slot registers lag by a cycle for a beat or a set-up of the same slot
  // in this cycle, so those values are taken from the update instead.
  always_comb begin
    ahead_fmt = slot_fmt_q[beat_slot_i];
    ahead_order = slot_order_q[beat_slot_i];
    ahead_block_exp = slot_block_exp_q[beat_slot_i];
    ahead_row = slot_row_q[beat_slot_i];
    ahead_col = slot_col_q[beat_slot_i];
    ahead_beats = slot_beats_q[beat_slot_i];
    if (beat_valid_q && beat_slot_q == beat_slot_i) begin
      ahead_row   = next_row;
      ahead_col   = next_col;
      ahead_beats = cur_beats_q - 5'd1;
    end
    if (init_valid_i && init_slot_i == beat_slot_i) begin
      ahead_fmt = init_fmt_i;
      ahead_order = init_order_i;
      ahead_block_exp = init_block_exp_i;
      ahead_row = '0;
      ahead_col = '0;
      ahead_beats = init_beats_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_fmt_q <= IN_B16;
      cur_order_q <= '0;
      cur_block_exp_q <= '0;
      cur_row_q <= '0;
      cur_col_q <= '0;
      cur_beats_q <= '0;
    end else if (beat_valid_i) begin
      cur_fmt_q <= ahead_fmt;
      cur_order_q <= ahead_order;
      cur_block_exp_q <= ahead_block_exp;
      cur_row_q <= ahead_row;
      cur_col_q <= ahead_col;
      cur_beats_q <= ahead_beats;
    end
  end

  assign beat_fmt = cur_fmt_q;
  assign beat_block_exp = cur_block_exp_q;

  // Register the beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_slot_q  <= '0;
      beat_data_q  <= '0;
      beat_error_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_i;
      if (beat_valid_i) begin
        beat_slot_q  <= beat_slot_i;
        beat_data_q  <= beat_data_i;
        beat_error_q <= beat_error_i;
      end
    end
  end

  // Place the lanes of the beat in the matrix
  always_comb begin
    logic [3:0] row;
    logic [2:0] col;
    logic [3:0] per_beat;
    logic [5:0] split;
    um_order_t order;

    row = cur_row_q;
    col = cur_col_q;
    order = cur_order_q;
    per_beat = (beat_fmt == IN_B32) ? 4'd4 : 4'd8;

    side_s1 = '0;
    side_s1.valid = beat_valid_q;
    side_s1.slot = beat_slot_q;
    side_s1.error = beat_error_q;
    side_s1.final_beat = (cur_beats_q == 5'd1);
    side_s1.order = order;
    for (int j = 0; j < LANES; j++) begin
      logic [3:0] lane_row;
      split = split_index(4'(col) + 4'(j), order);
      lane_row = row + {1'b0, split[5:3]};
      side_s1.row[j] = lane_row[2:0];
      side_s1.col[j] = split[2:0];
      side_s1.lane_valid[j] = (4'(j) < per_beat) && (lane_row < order);
    end

    split = split_index(4'(col) + per_beat, order);
    next_row = row + {1'b0, split[5:3]};
    next_col = split[2:0];
  end

  // Track slot progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_fmt_q[s] <= IN_B16;
        slot_order_q[s] <= '0;
        slot_block_exp_q[s] <= '0;
        slot_row_q[s] <= '0;
        slot_col_q[s] <= '0;
        slot_beats_q[s] <= '0;
      end
    end else begin
      if (beat_valid_q) begin
        slot_row_q[beat_slot_q]   <= next_row;
        slot_col_q[beat_slot_q]   <= next_col;
        slot_beats_q[beat_slot_q] <= cur_beats_q - 5'd1;
      end
      if (init_valid_i) begin
        slot_fmt_q[init_slot_i] <= init_fmt_i;
        slot_order_q[init_slot_i] <= init_order_i;
        slot_block_exp_q[init_slot_i] <= init_block_exp_i;
        slot_row_q[init_slot_i] <= '0;
        slot_col_q[init_slot_i] <= '0;
        slot_beats_q[init_slot_i] <= init_beats_i;
      end
    end
  end

  // Convert the parts
  um_ld_cvt u_cvt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (beat_valid_q),
      .fmt_i      (beat_fmt),
      .block_exp_i(beat_block_exp),
      .data_i     (beat_data_q),
      .part_o     (cvt_part),
      .nonfinite_o(cvt_nonfinite)
  );

  // Find bank and word of every lane
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [2:0] row;
      logic [2:0] col;
      logic [3:0] bank;
      logic [1:0] step;
      row = side_q[CVT_LATENCY-2].row[j];
      col = side_q[CVT_LATENCY-2].col[j];
      if (side_q[CVT_LATENCY-2].order <= um_order_t'(4)) begin
        bank = {row[1:0], col[1:0]};
        step = 2'd0;
      end else begin
        bank = {row[0], 3'(row + col)};
        step = row[2:1];
      end
      lane_bank_d[j] = side_q[CVT_LATENCY-2].lane_valid[j] ? (NUM_BANKS'(1) << bank) : '0;
      lane_addr_d[j] = {side_q[CVT_LATENCY-2].slot, step};
    end
  end

  // Carry lane placement alongside the conversion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < CVT_LATENCY; i++) begin
        side_q[i] <= '0;
      end
      lane_bank_q <= '0;
      lane_addr_q <= '0;
    end else begin
      side_q[0] <= side_s1;
      for (int i = 1; i < CVT_LATENCY; i++) begin
        side_q[i] <= side_q[i-1];
      end
      lane_bank_q <= lane_bank_d;
      lane_addr_q <= lane_addr_d;
    end
  end

  assign part = cvt_part;

  // Route converted lanes to their banks
  always_comb begin
    write_en_o   = '0;
    write_addr_o = '0;
    write_data_o = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int j = 0; j < LANES; j++) begin
        if (side_q[CVT_LATENCY-1].valid && lane_bank_q[j][b]) begin
          write_en_o[b]   = 1'b1;
          write_addr_o[b] = write_addr_o[b] | lane_addr_q[j];
          write_data_o[b] = write_data_o[b] | {part[2*j+1], part[2*j]};
        end
      end
    end
  end

  // Screen the lanes of the beat
  always_comb begin
    logic signed [8:0] keys[PARTS];
    logic signed [8:0] keys8[8];
    logic signed [8:0] row_key[LINES][LANES];
    logic signed [8:0] col_key[LINES][LANES];
    logic [LANES-1:0] lane_valid;
    lane_valid = side_q[CVT_LATENCY-1].lane_valid;
    beat_nonfinite = 1'b0;
    for (int p = 0; p < PARTS; p++) begin
      keys[p] = (lane_valid[p/2] && part[p].nonzero) ? part[p].exponent : EXP_NONE;
      if (lane_valid[p/2] && cvt_nonfinite[p]) begin
        beat_nonfinite = 1'b1;
      end
    end
    for (int i = 0; i < 8; i++) begin
      keys8[i] = max_exp(keys[2*i], keys[2*i+1]);
    end
    for (int i = 0; i < 4; i++) begin
      beat_max4[i] = max_exp(keys8[2*i], keys8[2*i+1]);
    end

    // Largest exponent of every row and column the beat touches
    for (int i = 0; i < LINES; i++) begin
      for (int j = 0; j < LANES; j++) begin
        row_key[i][j] = (side_q[CVT_LATENCY-1].row[j] == 3'(i)) ? keys8[j] : EXP_NONE;
        col_key[i][j] = (side_q[CVT_LATENCY-1].col[j] == 3'(i)) ? keys8[j] : EXP_NONE;
      end
      for (int k = 0; k < 4; k++) begin
        beat_row[i][k] = max_exp(row_key[i][2*k], row_key[i][2*k+1]);
        beat_col[i][k] = max_exp(col_key[i][2*k], col_key[i][2*k+1]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_valid_q <= 1'b0;
      red_slot_q <= '0;
      red_error_q <= 1'b0;
      red_final_q <= 1'b0;
      red_order_q <= '0;
      red_nonfinite_q <= 1'b0;
      for (int i = 0; i < LINES; i++) begin
        for (int k = 0; k < 4; k++) begin
          red_row_q[i][k] <= EXP_NONE;
          red_col_q[i][k] <= EXP_NONE;
        end
      end
      for (int i = 0; i < 4; i++) begin
        red_max_q[i] <= EXP_NONE;
      end
    end else begin
      red_valid_q <= side_q[CVT_LATENCY-1].valid;
      red_slot_q <= side_q[CVT_LATENCY-1].slot;
      red_error_q <= side_q[CVT_LATENCY-1].error;
      red_final_q <= side_q[CVT_LATENCY-1].final_beat;
      red_order_q <= side_q[CVT_LATENCY-1].order;
      red_nonfinite_q <= beat_nonfinite;
      red_row_q <= beat_row;
      red_col_q <= beat_col;
      red_max_q <= beat_max4;
    end
  end

  // Look up the accumulators of the next slot to merge
  // As for the beat, a merge or a set-up of the same slot in this cycle is
  // taken from the update.
  assign ahead_slot = side_q[CVT_LATENCY-1].slot;

  always_comb begin
    ahead_max = slot_max_q[ahead_slot];
    ahead_row_max = slot_row_max_q[ahead_slot];
    ahead_col_max = slot_col_max_q[ahead_slot];
    if (red_valid_q && red_slot_q == ahead_slot) begin
      ahead_max = merged_max;
      ahead_row_max = merged_row;
      ahead_col_max = merged_col;
    end
    if (init_valid_i && init_slot_i == ahead_slot) begin
      ahead_max = EXP_NONE;
      for (int i = 0; i < LINES; i++) begin
        ahead_row_max[i] = EXP_NONE;
        ahead_col_max[i] = EXP_NONE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_slot_max_q <= EXP_NONE;
      for (int i = 0; i < LINES; i++) begin
        red_slot_row_q[i] <= EXP_NONE;
        red_slot_col_q[i] <= EXP_NONE;
      end
    end else begin
      red_slot_max_q <= ahead_max;
      red_slot_row_q <= ahead_row_max;
      red_slot_col_q <= ahead_col_max;
    end
  end

  // Merge the beat into its slot
  assign merged_max = max_of_five(
      {red_slot_max_q, red_max_q[0], red_max_q[1], red_max_q[2], red_max_q[3]}
  );

  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      merged_row[i] = max_of_five({red_slot_row_q[i], red_row_q[i][0], red_row_q[i][1],
                                   red_row_q[i][2], red_row_q[i][3]});
      merged_col[i] = max_of_five({red_slot_col_q[i], red_col_q[i][0], red_col_q[i][1],
                                   red_col_q[i][2], red_col_q[i][3]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_max_q[s] <= EXP_NONE;
        for (int i = 0; i < LINES; i++) begin
          slot_row_max_q[s][i] <= EXP_NONE;
          slot_col_max_q[s][i] <= EXP_NONE;
        end
      end
      slot_nonfinite_q <= '0;
      slot_error_q <= '0;
    end else begin
      if (red_valid_q) begin
        slot_max_q[red_slot_q] <= merged_max;
        slot_row_max_q[red_slot_q] <= merged_row;
        slot_col_max_q[red_slot_q] <= merged_col;
        slot_nonfinite_q[red_slot_q] <= slot_nonfinite_q[red_slot_q] || red_nonfinite_q;
        slot_error_q[red_slot_q] <= slot_error_q[red_slot_q] || red_error_q;
      end
      if (init_valid_i) begin
        slot_max_q[init_slot_i] <= EXP_NONE;
        for (int i = 0; i < LINES; i++) begin
          slot_row_max_q[init_slot_i][i] <= EXP_NONE;
          slot_col_max_q[init_slot_i][i] <= EXP_NONE;
        end
        slot_nonfinite_q[init_slot_i] <= 1'b0;
        slot_error_q[init_slot_i] <= 1'b0;
      end
    end
  end

  // Note the slot after its last beat is merged
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_valid_q <= 1'b0;
      final_slot_q  <= '0;
      final_order_q <= '0;
    end else begin
      final_valid_q <= red_valid_q && red_final_q;
      if (red_valid_q && red_final_q) begin
        final_slot_q  <= red_slot_q;
        final_order_q <= red_order_q;
      end
    end
  end

  // Find lines that normalization leaves all zero
  assign flush_limit = SCALE_W'(slot_max_q[final_slot_q]) - 10'sd127;

  always_comb begin
    zero_line = 1'b0;
    for (int i = 0; i < LINES; i++) begin
      if (um_order_t'(i) < final_order_q
          && (slot_row_max_q[final_slot_q][i] == EXP_NONE
              || slot_col_max_q[final_slot_q][i] == EXP_NONE
              || SCALE_W'(slot_row_max_q[final_slot_q][i]) <= flush_limit
              || SCALE_W'(slot_col_max_q[final_slot_q][i]) <= flush_limit)) begin
        zero_line = 1'b1;
      end
    end
  end

  // Report the screening result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_slot_o <= '0;
      done_error_o <= 1'b0;
      done_nonfinite_o <= 1'b0;
      done_zero_line_o <= 1'b0;
      done_nonzero_o <= 1'b0;
      done_max_exp_o <= EXP_NONE;
    end else begin
      done_valid_o <= final_valid_q;
      if (final_valid_q) begin
        done_slot_o <= final_slot_q;
        done_error_o <= slot_error_q[final_slot_q];
        done_nonfinite_o <= slot_nonfinite_q[final_slot_q];
        done_zero_line_o <= zero_line;
        done_nonzero_o <= (slot_max_q[final_slot_q] != EXP_NONE);
        done_max_exp_o <= slot_max_q[final_slot_q];
      end
    end
  end

  // Beats and set-up
  `UM_ASSERT(beat_slot_expected, beat_valid_q |-> slot_beats_q[beat_slot_q] != 5'd0)
  `UM_ASSERT(beat_slot_range, beat_valid_i |-> 32'(beat_slot_i) < SLOTS)
  `UM_ASSERT(beat_init_idle, init_valid_i |-> slot_beats_q[init_slot_i] == 5'd0)
  `UM_ASSERT(beat_init_not_placed, init_valid_i && beat_valid_q |-> init_slot_i != beat_slot_q)
  `UM_ASSERT(
      beat_init_order,
      init_valid_i |-> init_order_i >= um_order_t'(ORDER_MIN) && init_order_i <= um_order_t'(ORDER_MAX))
  `UM_ASSERT(beat_init_beats, init_valid_i |-> init_beats_i != 5'd0 && init_beats_i <= 5'd16)
  `UM_ASSERT(
      beat_ahead_row,
      beat_valid_q |-> cur_row_q == slot_row_q[beat_slot_q] && cur_col_q == slot_col_q[beat_slot_q] && cur_beats_q == slot_beats_q[beat_slot_q])
  `UM_ASSERT(
      beat_ahead_set_up,
      beat_valid_q |-> cur_order_q == slot_order_q[beat_slot_q] && cur_fmt_q == slot_fmt_q[beat_slot_q] && cur_block_exp_q == slot_block_exp_q[beat_slot_q])
  `UM_ASSERT(beat_ahead_max, red_valid_q |-> red_slot_max_q == slot_max_q[red_slot_q])

  for (genvar i = 0; i < LINES; i++) begin : g_ahead_line
    `UM_ASSERT(beat_ahead_line,
               red_valid_q |-> red_slot_row_q[i] == slot_row_max_q[red_slot_q][i] &&
                   red_slot_col_q[i] == slot_col_max_q[red_slot_q][i])
  end

  `UM_ASSERT(beat_final_row, red_valid_q && red_final_q |-> slot_row_q[red_slot_q] >= red_order_q)

`ifndef SYNTHESIS
  // Two lanes of one beat never share a bank
  logic bank_clash;

  always_comb begin
    bank_clash = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      int unsigned hits;
      hits = 0;
      for (int j = 0; j < LANES; j++) begin
        hits += 32'(lane_bank_q[j][b]);
      end
      if (hits > 1) begin
        bank_clash = 1'b1;
      end
    end
  end

  `UM_ASSERT(beat_bank_single, !(side_q[CVT_LATENCY-1].valid && bank_clash))
`endif

endmodule
