// Store reservation and job table

module um_st_resv
  import um_pkg::*;
  import um_st_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         resv_valid_i,
    output logic                         resv_ready_o,
    input  um_store_resv_t               resv_i,
    input  logic                         free_valid_i,
    input  um_st_row_t                   free_job_i,
    output um_st_job_t     [ST_ROWS-1:0] jobs_o,
    output logic           [ST_ROWS-1:0] live_o,
    output um_st_row_t     [NUM_CTX-1:0] ctx_job_o
);

  `include "um_assert.svh"

  localparam int unsigned COUNT_W = $clog2(ST_ROWS + 1);
  localparam int unsigned PAGE_W = $clog2(ST_PAGE_BEATS) + 1;

  logic                               alive_q;
  um_st_row_t       [    ST_ROWS-1:0] free_rows_q;
  um_st_row_t                         head_q;
  um_st_row_t                         tail_q;
  logic             [    COUNT_W-1:0] free_count_q;
  um_st_job_t       [    ST_ROWS-1:0] jobs_q;
  logic             [    ST_ROWS-1:0] live_q;
  um_st_row_t       [    NUM_CTX-1:0] ctx_job_q;

  logic                               large_ctx;
  logic             [    COUNT_W-1:0] need;
  logic                               take;
  um_st_row_t       [ST_JOB_ROWS-1:0] grant_rows;
  um_st_job_t                         entry;
  um_st_job_t                         sized;
  /* verilator lint_off UNUSEDSIGNAL */
  um_st_job_t                         freed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [    COUNT_W-1:0] give;
  um_st_mat_beats_t                   mat_beats;
  um_st_beats_t                       region_beats;
  logic             [     PAGE_W-1:0] page_left;
  logic                               pivoted;

  // Table entry, written one cycle after the reservation
  logic                               write_valid_q;
  um_st_row_t                         write_row_q;
  um_st_job_t                         entry_q;

  // Size the request
  // Gate with valid so an idle payload never reaches the ready signal
  assign large_ctx = resv_valid_i && (resv_i.order > 4'(LOAD_STEPS_MAX));
  assign need = large_ctx ? COUNT_W'(ST_JOB_ROWS) : COUNT_W'(1);
  assign resv_ready_o = alive_q && (free_count_q >= need);
  assign take = resv_valid_i && resv_ready_o;

  // Take rows from the head of the free list
  for (genvar i = 0; i < ST_JOB_ROWS; i++) begin : g_grant
    assign grant_rows[i] = free_rows_q[head_q+ST_ROW_W'(i)];
  end

  // Sorted QRD, and GMD after its fallback, store R in pivot order
  assign pivoted = (resv_i.mode == MODE_SQRD)
                || ((resv_i.mode == MODE_GMD)
                    && (resv_i.flags[FLAG_RANK_FALLBACK] || resv_i.flags[FLAG_ZERO_LINE]));

  // Build the table entry
  always_comb begin
    entry = '0;
    entry.job = resv_i.job;
    entry.order = resv_i.order;
    entry.out_fmt = resv_i.out_fmt;
    entry.scale = resv_i.scale;
    entry.flags = resv_i.flags;
    entry.perm = resv_i.perm;
    entry.iterations = resv_i.iterations;
    entry.out_addr = resv_i.out_addr;
    entry.rows = grant_rows;
    entry.large_ctx = large_ctx;
    entry.pivoted = pivoted;
    entry.right_basis = resv_i.mode == MODE_GMD;
    entry.perm_basis = (resv_i.mode == MODE_GMD) && pivoted;
  end

  // Write the entry a cycle after the reservation, to keep the reservation
  // inputs off the table's write enables and the region arithmetic. Nothing
  // reads the entry before the job's first store step has been registered,
  // two cycles after the reservation at the earliest.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= take;
    end
  end

  // Capture on valid alone, so that the ready logic drives no enables here
  always_ff @(posedge clk_i) begin
    if (resv_valid_i) begin
      write_row_q <= grant_rows[0];
      entry_q <= entry;
    end
  end

  assign mat_beats = matrix_beats(entry_q.order, entry_q.out_fmt);

  // Split the region at a 4 KB boundary
  always_comb begin
    if (entry_q.right_basis) begin
      region_beats = ST_BEATS_W'(mat_beats) + ST_BEATS_W'(mat_beats) + ST_BEATS_W'(mat_beats);
    end else begin
      region_beats = ST_BEATS_W'(mat_beats) + ST_BEATS_W'(mat_beats);
    end
  end

  assign page_left = PAGE_W'(ST_PAGE_BEATS) - PAGE_W'(entry_q.out_addr[11:5]);

  // Fill in the region size
  always_comb begin
    sized = entry_q;
    sized.mat_beats = mat_beats;
    sized.split = PAGE_W'(region_beats) > page_left;
    sized.first_beats = sized.split ? ST_BEATS_W'(page_left) : region_beats;
    sized.second_beats = region_beats - ST_BEATS_W'(page_left);
  end

  // Return rows of a job that has left the buffer
  assign freed = jobs_q[free_job_i];
  assign give  = freed.large_ctx ? COUNT_W'(ST_JOB_ROWS) : COUNT_W'(1);

  // Track the free list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      free_count_q <= COUNT_W'(ST_ROWS);
      live_q <= '0;
      for (int i = 0; i < ST_ROWS; i++) begin
        free_rows_q[i] <= ST_ROW_W'(i);
      end
    end else begin
      alive_q <= 1'b1;
      if (take) begin
        head_q <= head_q + ST_ROW_W'(need);
      end
      if (free_valid_i) begin
        tail_q <= tail_q + ST_ROW_W'(give);
        for (int i = 0; i < ST_JOB_ROWS; i++) begin
          if (COUNT_W'(i) < give) begin
            free_rows_q[tail_q+ST_ROW_W'(i)] <= freed.rows[i];
          end
        end
      end
      free_count_q <= free_count_q - (take ? need : '0) + (free_valid_i ? give : '0);
      if (free_valid_i) begin
        live_q[free_job_i] <= 1'b0;
      end
      if (take) begin
        live_q[grant_rows[0]] <= 1'b1;
      end
    end
  end

  // Write the job and context tables
  always_ff @(posedge clk_i) begin
    if (take) begin
      ctx_job_q[resv_i.ctx] <= grant_rows[0];
    end
    if (write_valid_q) begin
      jobs_q[write_row_q] <= sized;
    end
  end

  assign jobs_o = jobs_q;
  assign live_o = live_q;
  assign ctx_job_o = ctx_job_q;

  `UM_ASSERT(resv_within_buffer, free_count_q <= COUNT_W'(ST_ROWS))
  `UM_ASSERT(resv_take_fits, take |-> free_count_q >= need)
  `UM_ASSERT(resv_free_fits,
             free_valid_i |-> (free_count_q + give) <= COUNT_W'(ST_ROWS) + (take ? need : '0))
  `UM_ASSERT(resv_free_live, free_valid_i |-> live_q[free_job_i])
  `UM_ASSERT(resv_take_unused, take |-> !live_q[grant_rows[0]])
  `UM_ASSERT(
      resv_write_live,
      write_valid_q |-> live_q[write_row_q] && !(free_valid_i && (free_job_i == write_row_q)))
  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(1)

  `UM_ASSERT(resv_hold,
             resv_valid_i && !resv_ready_o |=> !since_reset_q[1] || resv_valid_i && $stable(resv_i))
  `UM_ASSERT(resv_order_range,
             resv_valid_i |-> resv_i.order >= 4'(ORDER_MIN) && resv_i.order <= 4'(ORDER_MAX))
  `UM_ASSERT_KNOWN(resv_ready_known, resv_ready_o)

endmodule
