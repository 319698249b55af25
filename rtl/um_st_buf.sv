// Store output buffer

module um_st_buf
  import um_pkg::*;
  import um_st_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         store_valid_i,
    input  um_store_tag_t                                store_tag_i,
    input  um_cpx_t       [NUM_BANKS-1:0]                store_v_i,
    input  um_cpx_t       [NUM_BANKS-1:0]                store_l_i,
    input  um_cpx_t       [NUM_BANKS-1:0]                store_p_i,
    // Only the row and layout fields of the shared table are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  um_st_job_t    [  ST_ROWS-1:0]                jobs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [  ST_ROWS-1:0]                live_i,
    input  um_st_row_t    [  NUM_CTX-1:0]                ctx_job_i,
    input  logic          [ ST_POOLS-1:0][NUM_BANKS-1:0] rd_en_i,
    input  um_st_row_t    [NUM_BANKS-1:0]                rd_addr_i,
    output um_cpx_t       [ ST_POOLS-1:0][NUM_BANKS-1:0] rd_data_o,
    output logic                                         stored_valid_o,
    output um_st_row_t                                   stored_job_o,
    // Only the read-after-write check takes the freed job
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                         free_valid_i,
    input  um_st_row_t                                   free_job_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "um_assert.svh"

  logic                          valid_q;
  um_step_idx_t                  step_q;
  logic                          last_q;
  um_st_row_t                    job_q;
  um_cpx_t      [ NUM_BANKS-1:0] v_q;
  um_cpx_t      [ NUM_BANKS-1:0] l_q;
  um_cpx_t      [ NUM_BANKS-1:0] p_q;

  /* verilator lint_off UNUSEDSIGNAL */
  um_st_job_t                    info;
  /* verilator lint_on UNUSEDSIGNAL */
  um_st_row_t                    row;
  um_cpx_t      [ NUM_BANKS-1:0] v_data;
  logic         [STEP_IDX_W-1:0] steps_q  [ST_ROWS];
  logic                          done;

  // Write stage, one copy a bank
  logic         [ NUM_BANKS-1:0] wr_en_q;
  um_st_row_t   [ NUM_BANKS-1:0] wr_row_q;

  // Register the store step and look up its job on arrival, so a reservation
  // for the same context in that cycle cannot redirect the step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      step_q  <= '0;
      last_q  <= 1'b0;
      job_q   <= '0;
    end else begin
      valid_q <= store_valid_i;
      if (store_valid_i) begin
        step_q <= store_tag_i.step;
        last_q <= store_tag_i.last;
        job_q  <= ctx_job_i[store_tag_i.ctx];
      end
    end
  end

  // Take the words in every cycle
  // An enable would put the input store_valid_i on all 2,592 word registers.
  // The write stage uses the words only after a valid step.
  always_ff @(posedge clk_i) begin
    v_q <= store_v_i;
    l_q <= store_l_i;
    p_q <= store_p_i;
  end

  // Find the row for this step
  assign info = jobs_i[job_q];
  assign row  = info.large_ctx ? info.rows[step_q] : info.rows[0];

  // Move pivoted columns of V to their output position
  for (genvar t = 0; t < NUM_BANKS; t++) begin : g_pivot
    localparam logic [BANK_W-1:0] BANK = BANK_W'(t);
    logic [       2:0] elem_row;
    logic [       2:0] elem_col;
    logic [       2:0] src_col;
    logic [       2:0] src_sum;
    logic [BANK_W-1:0] src_bank;

    always_comb begin
      if (info.large_ctx) begin
        elem_row = {step_q, BANK[3]};
        elem_col = BANK[2:0] - elem_row;
      end else begin
        elem_row = {1'b0, BANK[3:2]};
        elem_col = {1'b0, BANK[1:0]};
      end
      src_col = info.perm[3*elem_col+:3];
      src_sum = elem_row + src_col;
      if (info.large_ctx) begin
        src_bank = {elem_row[0], src_sum};
      end else begin
        src_bank = {elem_row[1:0], src_col[1:0]};
      end
    end

    assign v_data[t] = info.pivoted ? v_q[src_bank] : v_q[t];
  end

  // Register the write one cycle after the look-up, one copy a bank
  // No net then reaches the macros of two banks and no look-up reaches a
  // macro pin. The copies are kept apart, which synthesis would otherwise
  // merge. The job is still handed on from the look-up, because the beat
  // generator reads none of its words before the fourth cycle after that,
  // two cycles after the last write has landed (buf_read_landed).
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        wr_en_q[b] <= valid_q;
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      wr_row_q[b] <= row;
    end
  end

  // Keep the three pools of a bank in one RAM word
  // Every step writes all three pools at its row, P included where the job
  // takes no P from the buffer, so one enable drives each macro and its mask
  // is tied high. The beat generator never reads such a P word.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [ST_POOLS-1:0][CPX_W-1:0] wr_word;
    logic [ST_POOLS-1:0][CPX_W-1:0] wr_word_q;
    logic [ST_POOLS-1:0][CPX_W-1:0] rd_word;

    assign wr_word[POOL_V] = v_data[b];
    assign wr_word[POOL_L] = l_q[b];
    assign wr_word[POOL_P] = p_q[b];

    always_ff @(posedge clk_i) begin
      wr_word_q <= wr_word;
    end

    um_ram_1r1w_mask #(
        .WIDTH(ST_POOLS * CPX_W),
        .DEPTH(ST_ROWS),
        .PARTS(1)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i[POOL_V][b] || rd_en_i[POOL_L][b] || rd_en_i[POOL_P][b]),
        .rd_addr_i(rd_addr_i[b]),
        .rd_data_o(rd_word),
        .wr_en_i  (wr_en_q[b]),
        .wr_addr_i(wr_row_q[b]),
        .wr_data_i(wr_word_q)
    );

    for (genvar pool = 0; pool < ST_POOLS; pool++) begin : g_pool
      assign rd_data_o[pool][b] = rd_word[pool];
    end
  end

  // Count the steps of large jobs, which wraps to zero on the fourth
  assign done = !info.large_ctx || (steps_q[job_q] == STEP_IDX_W'(LOAD_STEPS_MAX - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < ST_ROWS; i++) begin
        steps_q[i] <= '0;
      end
    end else if (valid_q && info.large_ctx) begin
      steps_q[job_q] <= steps_q[job_q] + 1'b1;
    end
  end

  // Hand the job on once every step is written
  assign stored_valid_o = valid_q && done;
  assign stored_job_o   = job_q;

  `UM_ASSERT(buf_step_reserved, valid_q |-> live_i[job_q])

`ifndef SYNTHESIS
  // Every word read was written since reset
  // The banks have no reset, and the beat generator reads only the elements of
  // a job's own rows.
  logic [ST_POOLS-1:0][NUM_BANKS-1:0][ST_ROWS-1:0] written_q;
  logic                                            unwritten_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int pool = 0; pool < ST_POOLS; pool++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (wr_en_q[b]) begin
            written_q[pool][b][wr_row_q[b]] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    unwritten_read = 1'b0;
    for (int pool = 0; pool < ST_POOLS; pool++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (rd_en_i[pool][b] && !written_q[pool][b][rd_addr_i[b]]) begin
          unwritten_read = 1'b1;
        end
      end
    end
  end

  `UM_ASSERT(buf_read_written, !unwritten_read)

  // Every word read has landed for the job that now holds its row
  // A row's bits clear when its job is freed and when a step looks it up,
  // and set when the write register writes it, so a read that overtakes the
  // delayed write or reads an earlier job's word fails. P counts as written
  // only for jobs that take P from the buffer.
  /* verilator lint_off UNUSEDSIGNAL */
  um_st_job_t                             freed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [ST_POOLS-1:0][ST_ROWS-1:0] landed_q;
  logic                                   early_read;
  logic       [ST_POOLS-1:0]              pool_we;
  logic       [ST_POOLS-1:0]              pool_we_q;

  assign freed = jobs_i[free_job_i];

  assign pool_we[POOL_V] = valid_q;
  assign pool_we[POOL_L] = valid_q;
  assign pool_we[POOL_P] = valid_q && info.right_basis && !info.perm_basis;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_we_q <= '0;
    end else begin
      pool_we_q <= pool_we;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= '0;
    end else begin
      for (int pool = 0; pool < ST_POOLS; pool++) begin
        if (free_valid_i) begin
          for (int i = 0; i < ST_JOB_ROWS; i++) begin
            if (freed.large_ctx || i == 0) begin
              landed_q[pool][freed.rows[i]] <= 1'b0;
            end
          end
        end
        if (valid_q) begin
          landed_q[pool][row] <= 1'b0;
        end
        if (pool_we_q[pool]) begin
          landed_q[pool][wr_row_q[0]] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    early_read = 1'b0;
    for (int pool = 0; pool < ST_POOLS; pool++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (rd_en_i[pool][b] && !landed_q[pool][rd_addr_i[b]]) begin
          early_read = 1'b1;
        end
      end
    end
  end

  `UM_ASSERT(buf_read_landed, !early_read)

  // Write every bank at one row
  for (genvar b = 1; b < NUM_BANKS; b++) begin : g_same_write
    `UM_ASSERT(buf_banks_agree,
               wr_en_q[b] == wr_en_q[0] && (!wr_en_q[0] || wr_row_q[b] == wr_row_q[0]))
  end

  `UM_ASSERT(buf_write_pools, |pool_we_q |-> wr_en_q[0] && pool_we_q[POOL_V])
`endif
  `UM_ASSERT(buf_small_step, valid_q && !info.large_ctx |-> step_q == '0)
  `UM_ASSERT(buf_last_step, valid_q |-> last_q == done)

endmodule
