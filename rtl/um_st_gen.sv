// Store beat generator

module um_st_gen
  import um_pkg::*;
  import um_st_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       txn_valid_i,
    input  um_st_txn_t                                 txn_i,
    // Only the layout fields of the shared table are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  um_st_job_t  [  ST_ROWS-1:0]                jobs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ ST_POOLS-1:0][NUM_BANKS-1:0] rd_en_o,
    output um_st_row_t  [NUM_BANKS-1:0]                rd_addr_o,
    input  um_cpx_t     [ ST_POOLS-1:0][NUM_BANKS-1:0] rd_data_i,
    output logic                                       free_valid_o,
    output um_st_row_t                                 free_job_o,
    output logic                                       out_valid_o,
    input  logic                                       out_ready_i,
    output um_beat_t                                   out_data_o,
    output logic                                       out_last_o,
    output logic                                       flag_valid_o,
    output um_st_slot_t                                flag_slot_o,
    output um_flags_t                                  flag_o
);

  `include "um_assert.svh"

  localparam int unsigned TXN_W = $bits(um_st_txn_t);
  localparam int unsigned OUT_W = AXI_DATA_W + 1;
  localparam int unsigned TXN_COUNT_W = $clog2(ST_TXN_DEPTH + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(ST_OUT_DEPTH + 1);
  localparam int unsigned CREDIT_W = OUT_COUNT_W + 1;
  localparam int unsigned ROWS_LAST = ORDER_MAX - 1;

  // Transaction queue
  logic                                           txn_push_ready;
  logic                                           txn_head_valid;
  um_st_txn_t                                     txn_head;
  logic                                           txn_pop;
  logic             [TXN_COUNT_W-1:0]             txn_count;

  // Walk state
  logic                                           active_q;
  um_st_row_t                                     job_q;
  um_st_slot_t                                    slot_q;
  um_st_beats_t                                   left_q;
  logic                                           final_q;
  logic             [            1:0]             matrix_q;
  logic             [            3:0]             beat_q;
  logic                                           large_q;
  um_out_fmt_e                                    fmt_q;
  logic                                           perm_basis_q;
  um_scale_t                                      scale_q;
  um_perm_t                                       perm_q;
  um_st_row_t       [ST_JOB_ROWS-1:0]             rows_q;
  um_st_mat_beats_t                               mat_beats_q;
  logic             [            6:0]             square_q;
  logic             [    ROWS_LAST:1][       5:0] multiple_q;
  /* verilator lint_off UNUSEDSIGNAL */
  um_st_job_t                                     head_info;
  /* verilator lint_on UNUSEDSIGNAL */

  // Issue control
  logic             [OUT_COUNT_W-1:0]             out_count;
  logic             [   CREDIT_W-1:0]             inflight;
  logic             [   CREDIT_W-1:0]             credit_q;
  logic                                           issue;
  logic                                           txn_end;

  // Element position of each lane
  logic             [   ST_LANES-1:0]             lane_valid;
  logic             [   ST_LANES-1:0][       2:0] lane_row;
  logic             [   ST_LANES-1:0][       2:0] lane_col;

  // Address stage
  logic                                           g1_valid_q;
  logic             [            1:0]             g1_matrix_q;
  logic                                           g1_large_q;
  um_out_fmt_e                                    g1_fmt_q;
  logic                                           g1_perm_basis_q;
  um_scale_t                                      g1_scale_q;
  um_perm_t                                       g1_perm_q;
  um_st_row_t       [ST_JOB_ROWS-1:0]             g1_rows_q;
  um_st_slot_t                                    g1_slot_q;
  logic                                           g1_last_q;
  logic                                           g1_free_q;
  um_st_row_t                                     g1_job_q;
  logic             [   ST_LANES-1:0]             g1_lane_valid_q;
  logic             [   ST_LANES-1:0][       2:0] g1_row_q;
  logic             [   ST_LANES-1:0][       2:0] g1_col_q;
  logic             [   ST_LANES-1:0][BANK_W-1:0] g1_bank;

  // Read stage
  logic                                           rd_valid_q;
  logic             [            1:0]             rd_matrix_q;
  um_out_fmt_e                                    rd_fmt_q;
  logic                                           rd_perm_basis_q;
  um_scale_t                                      rd_scale_q;
  um_perm_t                                       rd_perm_q;
  um_st_slot_t                                    rd_slot_q;
  logic                                           rd_last_q;
  logic                                           rd_free_q;
  um_st_row_t                                     rd_job_q;
  logic             [   ST_LANES-1:0]             rd_lane_valid_q;
  logic             [   ST_LANES-1:0][       2:0] rd_row_q;
  logic             [   ST_LANES-1:0][       2:0] rd_col_q;
  logic             [   ST_LANES-1:0][BANK_W-1:0] rd_bank_q;
  um_cpx_t          [   ST_LANES-1:0]             lane_word;

  // Conversion stages
  logic                                           x_valid_q;
  um_flt_t          [   ST_PARTS-1:0]             x_part_q;
  um_scale_t                                      x_scale_q;
  um_out_fmt_e                                    x_fmt_q;
  um_st_slot_t                                    x_slot_q;
  logic                                           x_last_q;
  logic                                           c1_valid_q;
  um_out_fmt_e                                    c1_fmt_q;
  um_st_slot_t                                    c1_slot_q;
  logic                                           c1_last_q;
  logic                                           c2_valid_q;
  um_out_fmt_e                                    c2_fmt_q;
  um_st_slot_t                                    c2_slot_q;
  logic                                           c2_last_q;
  logic             [   ST_PARTS-1:0][      31:0] cvt_data;
  logic             [   ST_PARTS-1:0]             cvt_saturated;
  logic             [   ST_PARTS-1:0]             cvt_underflow;
  um_beat_t                                       beat;
  logic                                           out_push_ready;

  um_fifo #(
      .WIDTH(TXN_W),
      .DEPTH(ST_TXN_DEPTH)
  ) u_txn_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(txn_valid_i),
      .push_ready_o(txn_push_ready),
      .push_data_i (txn_i),
      .pop_valid_o (txn_head_valid),
      .pop_ready_i (txn_pop),
      .pop_data_o  (txn_head),
      .count_o     (txn_count)
  );

  // Issue a beat while the output queue has room for everything in flight.
  // Count the room in a register, so that issue does not wait on a sum of
  // the pipeline's valid bits.
  assign inflight = CREDIT_W'(g1_valid_q) + CREDIT_W'(rd_valid_q) + CREDIT_W'(x_valid_q)
                  + CREDIT_W'(c1_valid_q) + CREDIT_W'(c2_valid_q);
  assign issue = active_q && (credit_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CREDIT_W'(ST_OUT_DEPTH);
    end else begin
      credit_q <= credit_q - CREDIT_W'(issue) + CREDIT_W'(out_valid_o && out_ready_i);
    end
  end
  assign txn_end   = issue && (left_q == ST_BEATS_W'(1));
  assign txn_pop   = txn_head_valid && (!active_q || txn_end);
  assign head_info = jobs_i[txn_head.job];

  // Step through the transaction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      job_q <= '0;
      slot_q <= '0;
      left_q <= '0;
      final_q <= 1'b0;
    end else if (txn_pop) begin
      active_q <= 1'b1;
      job_q <= txn_head.job;
      slot_q <= txn_head.slot;
      left_q <= txn_head.beats;
      final_q <= txn_head.last;
    end else if (txn_end) begin
      active_q <= 1'b0;
    end else if (issue) begin
      left_q <= left_q - 1'b1;
    end
  end

  // Walk the region, which a split burst continues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matrix_q <= '0;
      beat_q   <= '0;
    end else if (txn_pop && txn_head.first) begin
      matrix_q <= '0;
      beat_q   <= '0;
    end else if (issue) begin
      if (ST_MAT_BEATS_W'(beat_q) == mat_beats_q - 1'b1) begin
        matrix_q <= matrix_q + 1'b1;
        beat_q   <= '0;
      end else begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Latch the layout of a new job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      large_q <= 1'b0;
      fmt_q <= OUT_B16;
      perm_basis_q <= 1'b0;
      scale_q <= '0;
      perm_q <= '0;
      rows_q <= '0;
      mat_beats_q <= '0;
      square_q <= '0;
      multiple_q <= '0;
    end else if (txn_pop && txn_head.first) begin
      large_q <= head_info.large_ctx;
      fmt_q <= head_info.out_fmt;
      perm_basis_q <= head_info.perm_basis;
      scale_q <= head_info.scale;
      perm_q <= head_info.perm;
      rows_q <= head_info.rows;
      mat_beats_q <= head_info.mat_beats;
      square_q <= order_square(head_info.order);
      for (int m = 1; m <= ROWS_LAST; m++) begin
        multiple_q[m] <= 6'(m * int'(head_info.order));
      end
    end
  end

  // Find row and column of each lane's element without a divide
  for (genvar i = 0; i < ST_LANES; i++) begin : g_lane
    localparam logic [2:0] LANE = 3'(i);
    logic [5:0] elem;
    // A column is below eight, so bits 5:3 of the difference are not read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [6:0] diff;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      if (fmt_q == OUT_B32) begin
        elem = {beat_q, LANE[1:0]};
      end else begin
        elem = {beat_q[2:0], LANE};
      end
      lane_valid[i] = ((fmt_q == OUT_B16) || !LANE[2]) && ({1'b0, elem} < square_q);
      lane_row[i] = '0;
      lane_col[i] = elem[2:0];
      diff = '0;
      for (int m = 1; m <= ROWS_LAST; m++) begin
        diff = {1'b0, elem} - {1'b0, multiple_q[m]};
        if (!diff[6]) begin
          lane_row[i] = 3'(m);
          lane_col[i] = diff[2:0];
        end
      end
    end
  end

  // Register the element positions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_valid_q <= 1'b0;
      g1_last_q  <= 1'b0;
      g1_free_q  <= 1'b0;
    end else begin
      g1_valid_q <= issue;
      g1_last_q  <= txn_end;
      g1_free_q  <= txn_end && final_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      g1_matrix_q <= matrix_q;
      g1_large_q <= large_q;
      g1_fmt_q <= fmt_q;
      g1_perm_basis_q <= perm_basis_q;
      g1_scale_q <= scale_q;
      g1_perm_q <= perm_q;
      g1_rows_q <= rows_q;
      g1_slot_q <= slot_q;
      g1_job_q <= job_q;
      g1_lane_valid_q <= lane_valid;
      g1_row_q <= lane_row;
      g1_col_q <= lane_col;
    end
  end

  // Map each element to its bank and row, then read the pool
  for (genvar i = 0; i < ST_LANES; i++) begin : g_bank_of
    logic [2:0] sum;
    assign sum = g1_row_q[i] + g1_col_q[i];
    assign g1_bank[i] = g1_large_q ? {g1_row_q[i][0], sum} : {g1_row_q[i][1:0], g1_col_q[i][1:0]};
  end

  for (genvar t = 0; t < NUM_BANKS; t++) begin : g_read
    logic       hit;
    um_st_row_t addr;

    always_comb begin
      hit  = 1'b0;
      addr = '0;
      for (int i = 0; i < ST_LANES; i++) begin
        if (g1_lane_valid_q[i] && (g1_bank[i] == BANK_W'(t))) begin
          hit  = 1'b1;
          addr = addr | (g1_large_q ? g1_rows_q[g1_row_q[i][2:1]] : g1_rows_q[0]);
        end
      end
    end

    assign rd_addr_o[t] = addr;
    assign rd_en_o[POOL_V][t] = g1_valid_q && hit && (g1_matrix_q == 2'(POOL_V));
    assign rd_en_o[POOL_L][t] = g1_valid_q && hit && (g1_matrix_q == 2'(POOL_L));
    assign rd_en_o[POOL_P][t] = g1_valid_q && hit && (g1_matrix_q == 2'(POOL_P))
                             && !g1_perm_basis_q;
  end

  // Carry the beat past the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_last_q  <= 1'b0;
      rd_free_q  <= 1'b0;
    end else begin
      rd_valid_q <= g1_valid_q;
      rd_last_q  <= g1_last_q;
      rd_free_q  <= g1_valid_q && g1_free_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (g1_valid_q) begin
      rd_matrix_q <= g1_matrix_q;
      rd_fmt_q <= g1_fmt_q;
      rd_perm_basis_q <= g1_perm_basis_q;
      rd_scale_q <= g1_scale_q;
      rd_perm_q <= g1_perm_q;
      rd_slot_q <= g1_slot_q;
      rd_job_q <= g1_job_q;
      rd_lane_valid_q <= g1_lane_valid_q;
      rd_row_q <= g1_row_q;
      rd_col_q <= g1_col_q;
      rd_bank_q <= g1_bank;
    end
  end

  // Release the job's rows once its last beat has been read
  assign free_valid_o = rd_free_q;
  assign free_job_o   = rd_job_q;

  // Route banks to lanes, with zero padding and P from the column map
  for (genvar i = 0; i < ST_LANES; i++) begin : g_route
    logic [2:0] pivot;
    assign pivot = rd_perm_q[3*rd_col_q[i]+:3];

    always_comb begin
      case (rd_matrix_q)
        2'(POOL_V): lane_word[i] = rd_data_i[POOL_V][rd_bank_q[i]];
        2'(POOL_L): lane_word[i] = rd_data_i[POOL_L][rd_bank_q[i]];
        default: begin
          if (rd_perm_basis_q) begin
            lane_word[i] = (pivot == rd_row_q[i]) ? CPX_ONE : CPX_ZERO;
          end else begin
            lane_word[i] = rd_data_i[POOL_P][rd_bank_q[i]];
          end
        end
      endcase
      if (!rd_lane_valid_q[i]) begin
        lane_word[i] = CPX_ZERO;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q  <= 1'b0;
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
    end else begin
      x_valid_q  <= rd_valid_q;
      c1_valid_q <= x_valid_q;
      c2_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ST_LANES; i++) begin
      x_part_q[2*i]   <= lane_word[i].re;
      x_part_q[2*i+1] <= lane_word[i].im;
    end
    x_scale_q <= (rd_matrix_q == 2'(POOL_V)) ? rd_scale_q : '0;
    x_fmt_q   <= rd_fmt_q;
    x_slot_q  <= rd_slot_q;
    x_last_q  <= rd_last_q;
    c1_fmt_q  <= x_fmt_q;
    c1_slot_q <= x_slot_q;
    c1_last_q <= x_last_q;
    c2_fmt_q  <= c1_fmt_q;
    c2_slot_q <= c1_slot_q;
    c2_last_q <= c1_last_q;
  end

  // Convert every part
  for (genvar p = 0; p < ST_PARTS; p++) begin : g_cvt
    um_st_cvt u_cvt (
        .clk_i      (clk_i),
        .value_i    (x_part_q[p]),
        .scale_i    (x_scale_q),
        .fmt_i      (x_fmt_q),
        .data_o     (cvt_data[p]),
        .saturated_o(cvt_saturated[p]),
        .underflow_o(cvt_underflow[p])
    );
  end

  // Pack the beat, real part at the lower address
  always_comb begin
    beat = '0;
    for (int p = 0; p < ST_PARTS; p++) begin
      if (c2_fmt_q == OUT_B32) begin
        if (p < ST_PARTS / 2) begin
          beat[32*p+:32] = cvt_data[p];
        end
      end else begin
        beat[16*p+:16] = cvt_data[p][15:0];
      end
    end
  end

  assign flag_valid_o = c2_valid_q;
  assign flag_slot_o  = c2_slot_q;

  always_comb begin
    flag_o = '0;
    flag_o[FLAG_SATURATED] = |cvt_saturated;
    flag_o[FLAG_UNDERFLOW] = |cvt_underflow;
  end

  um_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(ST_OUT_DEPTH)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(c2_valid_q),
      .push_ready_o(out_push_ready),
      .push_data_i ({c2_last_q, beat}),
      .pop_valid_o (out_valid_o),
      .pop_ready_i (out_ready_i),
      .pop_data_o  ({out_last_o, out_data_o}),
      .count_o     (out_count)
  );

  `UM_ASSERT(gen_txn_room, txn_valid_i |-> txn_push_ready)
  `UM_ASSERT(gen_txn_count, txn_count <= TXN_COUNT_W'(ST_TXN_DEPTH))
  `UM_ASSERT(gen_out_room, c2_valid_q |-> out_push_ready)
  `UM_ASSERT(gen_credit, credit_q + inflight + CREDIT_W'(out_count) == CREDIT_W'(ST_OUT_DEPTH))
  `UM_ASSERT(gen_matrix_range, active_q |-> matrix_q != 2'd3)
  `UM_ASSERT(gen_bank_once,
             g1_valid_q && !((g1_matrix_q == 2'(POOL_P)) && g1_perm_basis_q) |-> $countones
             (rd_en_o[POOL_V] | rd_en_o[POOL_L] | rd_en_o[POOL_P]) == $countones(g1_lane_valid_q))
  `UM_ASSERT(gen_b32_upper_zero,
             c2_valid_q && (c2_fmt_q == OUT_B32) |-> cvt_data[ST_PARTS-1:ST_PARTS/2] == '0)

endmodule
