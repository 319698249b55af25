// Input staging buffer

module um_ld_stage
  import um_pkg::*;
#(
    parameter int unsigned SLOTS = STAGE_SLOTS,
    localparam int unsigned WORD_BITS = 58,
    localparam int unsigned ADDR_W = $clog2(SLOTS * LOAD_STEPS_MAX)
) (
    input logic clk_i,
    input logic rst_ni,

    // Writes from beat placement
    input logic [NUM_BANKS-1:0]                write_en_i,
    input logic [NUM_BANKS-1:0][   ADDR_W-1:0] write_addr_i,
    input logic [NUM_BANKS-1:0][WORD_BITS-1:0] write_data_i,

    // Load-step read, three cycles ahead of its data
    input logic           read_valid_i,
    input um_stage_slot_t read_slot_i,
    input um_step_idx_t   read_step_i,
    input um_order_t      read_order_i,
    input um_scale_t      read_scale_i,
    input logic           read_herm_i,

    output um_cpx_t [NUM_BANKS-1:0] load_data_o,

    // Words as stored, two cycles after their read
    output logic [NUM_BANKS-1:0][WORD_BITS-1:0] raw_word_o
);

  `include "um_assert.svh"

  localparam int unsigned PART_W = WORD_BITS / 2;

  typedef struct packed {
    logic                  nonzero;
    logic                  sign;
    logic signed [8:0]     exponent;
    logic [FLT_FRAC_W-1:0] fraction;
  } stage_part_t;

  logic         [NUM_BANKS-1:0][WORD_BITS-1:0] read_word;
  stage_part_t  [NUM_BANKS-1:0]                read_re;
  stage_part_t  [NUM_BANKS-1:0]                read_im;
  stage_part_t  [NUM_BANKS-1:0]                source_re;
  stage_part_t  [NUM_BANKS-1:0]                source_im;
  logic         [NUM_BANKS-1:0]                source_diag;
  um_step_idx_t [NUM_BANKS-1:0]                bank_step;
  logic         [NUM_BANKS-1:0][   ADDR_W-1:0] bank_addr_q;
  logic                                        addr_valid_q;
  um_step_idx_t                                addr_step_q;
  um_order_t                                   addr_order_q;
  um_scale_t                                   addr_scale_q;
  logic                                        addr_herm_q;
  logic                                        read_valid_q;
  um_step_idx_t                                read_step_q;
  um_order_t                                   read_order_q;
  um_scale_t                                   read_scale_q;
  logic                                        read_herm_q;
  um_cpx_t      [NUM_BANKS-1:0]                load_data_d;
  logic         [NUM_BANKS-1:0][          3:0] word_bank;
  logic         [NUM_BANKS-1:0]                element_used;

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

  // Read the banks only for a load step or a check
  // An idle read could meet a beat written to the same word, and the macro
  // leaves such a read undefined.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    um_ram_1r1w_mask #(
        .WIDTH(WORD_BITS),
        .DEPTH(SLOTS * LOAD_STEPS_MAX)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (addr_valid_q),
        .rd_addr_i(bank_addr_q[b]),
        .rd_data_o(read_word[b]),
        .wr_en_i  (write_en_i[b]),
        .wr_addr_i(write_addr_i[b]),
        .wr_data_i(write_data_i[b])
    );
  end

  assign raw_word_o = read_word;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_split
    assign read_re[b] = read_word[b][PART_W-1:0];
    assign read_im[b] = read_word[b][WORD_BITS-1:PART_W];
  end

  // Point the banks of mirrored elements at the rows that hold the upper
  // triangle. An element (r, c) below the diagonal of an order-5 to 8 EVD
  // load takes (c, r) from step c >> 1 of the same bank or of the bank eight
  // apart. The two elements of a bank pair never need one bank at two steps.
  always_comb begin
    bank_step = {NUM_BANKS{read_step_i}};
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [2:0] row;
      logic [2:0] col;
      row = {read_step_i, 1'(b / 8)};
      col = 3'(3'(b % 8) - row);
      if (read_herm_i && read_order_i > um_order_t'(4) && row > col && 4'(row) < read_order_i) begin
        bank_step[{col[0], 3'(b%8)}] = col[2:1];
      end
    end
  end

  // Register the address once per bank to keep its fan-out off the read path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_addr_q  <= '0;
      addr_valid_q <= 1'b0;
      addr_step_q  <= '0;
      addr_order_q <= '0;
      addr_scale_q <= '0;
      addr_herm_q  <= 1'b0;
    end else begin
      addr_valid_q <= read_valid_i;
      if (read_valid_i) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          bank_addr_q[b] <= {read_slot_i, bank_step[b]};
        end
        addr_step_q  <= read_step_i;
        addr_order_q <= read_order_i;
        addr_scale_q <= read_scale_i;
        addr_herm_q  <= read_herm_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_step_q  <= '0;
      read_order_q <= '0;
      read_scale_q <= '0;
      read_herm_q  <= 1'b0;
    end else begin
      read_valid_q <= addr_valid_q;
      if (addr_valid_q) begin
        read_step_q  <= addr_step_q;
        read_order_q <= addr_order_q;
        read_scale_q <= addr_scale_q;
        read_herm_q  <= addr_herm_q;
      end
    end
  end

  // Take the conjugate of the mirrored word below the diagonal of an EVD load
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [3:0] row;
      logic [3:0] col;
      logic       lower;
      int         source;
      if (read_order_q <= um_order_t'(4)) begin
        row = 4'(b / 4);
        col = 4'(b % 4);
        source = 4 * (b % 4) + b / 4;
      end else begin
        row = {1'b0, read_step_q, 1'(b / 8)};
        col = {1'b0, 3'(3'(b % 8) - row[2:0])};
        source = 8 * ((b ^ (b / 8)) % 2) + b % 8;
      end
      lower = read_herm_q && (row > col);
      source_diag[b] = read_herm_q && (row == col);
      word_bank[b] = 4'(lower ? source : b);
      source_re[b] = lower ? read_re[source] : read_re[b];
      source_im[b] = lower ? read_im[source] : read_im[b];
      source_im[b].sign = source_im[b].sign ^ lower;
    end
  end

  // Clear words outside the matrix and normalize the rest
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [3:0] row;
      logic [3:0] col;
      logic       in_matrix;
      if (read_order_q <= um_order_t'(4)) begin
        row = 4'(b / 4);
        col = 4'(b % 4);
      end else begin
        row = {1'b0, read_step_q, 1'(b / 8)};
        col = {1'b0, 3'(3'(b % 8) - row[2:0])};
      end
      in_matrix = (row < read_order_q) && (col < read_order_q);
      element_used[b] = read_valid_q && in_matrix;
      load_data_d[b] = CPX_ZERO;
      if (read_valid_q && in_matrix) begin
        load_data_d[b].re = normalize(source_re[b], read_scale_q);
        if (!source_diag[b]) begin
          load_data_d[b].im = normalize(source_im[b], read_scale_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_data_o <= '0;
    end else begin
      load_data_o <= load_data_d;
    end
  end

`ifndef SYNTHESIS
  // Every word that a load places was written since reset
  // The banks have no reset. Words outside the matrix are read unwritten and
  // cleared, so only the words that reach the load data are checked.
  logic [NUM_BANKS-1:0][SLOTS*LOAD_STEPS_MAX-1:0] written_q;
  logic [NUM_BANKS-1:0]                           read_written_q;
  logic                                           unwritten_use;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q      <= '0;
      read_written_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (write_en_i[b]) begin
          written_q[b][write_addr_i[b]] <= 1'b1;
        end
        read_written_q[b] <= written_q[b][bank_addr_q[b]];
      end
    end
  end

  always_comb begin
    unwritten_use = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (element_used[b] && !read_written_q[word_bank[b]]) begin
        unwritten_use = 1'b1;
      end
    end
  end

  `UM_ASSERT(stage_read_written, !unwritten_use)

  // Normalized exponents never pass the bias
  logic exponent_over;

  always_comb begin
    exponent_over = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (load_data_d[b].re.exponent != '0
          && SCALE_W'(source_re[b].exponent) - read_scale_q > 10'sd127) begin
        exponent_over = 1'b1;
      end
      if (load_data_d[b].im.exponent != '0
          && SCALE_W'(source_im[b].exponent) - read_scale_q > 10'sd127) begin
        exponent_over = 1'b1;
      end
    end
  end

  `UM_ASSERT(stage_exponent_range, !exponent_over)

  // Every element of a mirrored load finds its source word at its step
  logic step_clash;

  always_comb begin
    step_clash = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [2:0] row;
      logic [2:0] col;
      logic       check;
      row = {read_step_i, 1'(b / 8)};
      col = 3'(3'(b % 8) - row);
      check = read_valid_i && read_order_i > um_order_t'(4) && 4'(row) < read_order_i
              && 4'(col) < read_order_i;
      if (check && read_herm_i && row > col && bank_step[{col[0], 3'(b%8)}] != col[2:1]) begin
        step_clash = 1'b1;
      end
      if (check && !(read_herm_i && row > col) && bank_step[b] != read_step_i) begin
        step_clash = 1'b1;
      end
    end
  end

  `UM_ASSERT(stage_mirror_step, !step_clash)
`endif

endmodule
