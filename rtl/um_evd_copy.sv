// EVD tridiagonal copy

module um_evd_copy
  import um_pkg::*;
  import um_step_pkg::*;
  import um_evd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Context starts
    input logic          start_valid_i,
    input um_ctx_start_t start_i,

    // Written steps
    input um_wb_data_t wb_data_i,

    // Marked step of an EVD context, written to the copy at the end of this cycle
    output logic       decide_valid_o,
    output um_ctx_id_t decide_ctx_o,

    // Copy reads, data in the next cycle
    input  logic        rd_en_i,
    input  um_ctx_id_t  rd_ctx_i,
    output um_evd_tri_t tri_o
);

  `include "um_assert.svh"

  typedef logic [NUM_CTX-1:0] ctx_vec_t;

  // Real part of one bank write
  typedef struct packed {
    logic     re;
    um_word_t word;
    um_flt_t  data;
  } bank_write_t;

  typedef struct packed {
    um_ctx_id_t                  ctx;
    logic                        decide;
    bank_write_t [NUM_BANKS-1:0] value;
  } snoop_t;

  // Keep the layout of every context
  ctx_vec_t    evd_q;
  ctx_vec_t    wide_q;
  um_quarter_t quarter_q[NUM_CTX];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evd_q <= '0;
    end else begin
      for (int unsigned x = 0; x < NUM_CTX; x++) begin
        if (start_valid_i && start_i.ctx == CTX_W'(x)) begin
          evd_q[x] <= start_i.mode == MODE_EVD;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      if (start_valid_i && start_i.ctx == CTX_W'(x)) begin
        wide_q[x]    <= start_i.order > um_order_t'(EVD_NARROW_MAX);
        quarter_q[x] <= start_i.quarter;
      end
    end
  end

  // Register the writes
  snoop_t snoop_q;
  logic   snoop_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_valid_q <= 1'b0;
    end else begin
      snoop_valid_q <= wb_data_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    snoop_q.ctx    <= wb_data_i.ctx;
    snoop_q.decide <= wb_data_i.decide;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      snoop_q.value[b].re   <= wb_data_i.value[b].re;
      snoop_q.value[b].word <= wb_data_i.value[b].word;
      snoop_q.value[b].data <= wb_data_i.value[b].data.re;
    end
  end

  // Look up the layout of the writing context
  logic        take;
  logic        wide;
  um_quarter_t quarter;

  assign take    = snoop_valid_q && evd_q[snoop_q.ctx];
  assign wide    = wide_q[snoop_q.ctx];
  assign quarter = quarter_q[snoop_q.ctx];

  // Keep t_ii
  for (genvar i = 0; i < ORDER_MAX; i++) begin : g_diag
    localparam um_bank_t NARROW_BANK = elem_bank(3'(i), 3'(i), 1'b0);
    localparam um_bank_t WIDE_BANK = elem_bank(3'(i), 3'(i), 1'b1);
    localparam logic [1:0] ROW_PAIR = 2'(i / 2);

    bank_write_t write;
    um_word_t    want;
    logic        hit;

    // Rows 4 to 7 exist only in the wide layout
    assign write = wide ? snoop_q.value[WIDE_BANK] : snoop_q.value[NARROW_BANK];
    assign want  = elem_word(ROW_PAIR, quarter, wide);
    assign hit   = take && write.re && write.word == want && (wide || i < EVD_NARROW_MAX);

    um_ram_1r1w #(
        .WIDTH(FLT_W),
        .DEPTH(NUM_CTX)
    ) u_copy (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_ctx_i),
        .rd_data_o(tri_o.diag[i]),
        .wr_en_i  (hit),
        .wr_addr_i(snoop_q.ctx),
        .wr_data_i(write.data)
    );
  end

  // Keep e_k from element (k + 1, k)
  for (genvar k = 0; k < EVD_OFF; k++) begin : g_off
    localparam um_bank_t NARROW_BANK = elem_bank(3'(k + 1), 3'(k), 1'b0);
    localparam um_bank_t WIDE_BANK = elem_bank(3'(k + 1), 3'(k), 1'b1);
    localparam logic [1:0] ROW_PAIR = 2'((k + 1) / 2);

    bank_write_t write;
    um_word_t    want;
    logic        hit;

    assign write = wide ? snoop_q.value[WIDE_BANK] : snoop_q.value[NARROW_BANK];
    assign want  = elem_word(ROW_PAIR, quarter, wide);
    assign hit   = take && write.re && write.word == want && (wide || k + 1 < EVD_NARROW_MAX);

    um_ram_1r1w #(
        .WIDTH(FLT_W),
        .DEPTH(NUM_CTX)
    ) u_copy (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_ctx_i),
        .rd_data_o(tri_o.off[k]),
        .wr_en_i  (hit),
        .wr_addr_i(snoop_q.ctx),
        .wr_data_i(write.data)
    );
  end

  // Report the marked step once its writes are in
  assign decide_valid_o = take && snoop_q.decide;
  assign decide_ctx_o   = snoop_q.ctx;

  logic unused_fields;
  assign unused_fields = ^{wb_data_i.kind, wb_data_i.scalar, wb_data_i.value, start_i};

  // Every value write of an EVD context lands in its own quarters
  logic [NUM_BANKS-1:0] stray;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      stray[b] = take && snoop_q.value[b].re &&
          (wide ? snoop_q.value[b].word[WORD_W-1:2] != quarter[QUARTER_W-1:2]
                : snoop_q.value[b].word != quarter);
    end
  end

  `UM_ASSERT(evd_write_in_context, stray == '0)
  `UM_ASSERT(evd_read_not_written, rd_en_i |-> !(take && snoop_q.ctx == rd_ctx_i))

endmodule
