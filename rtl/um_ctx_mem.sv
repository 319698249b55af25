// Banked context memory

module um_ctx_mem
  import um_pkg::*;
(
    input  logic                                clk_i,
    input  logic    [NUM_BANKS-1:0]             rd_en_i,
    input  logic    [NUM_BANKS-1:0][WORD_W-1:0] rd_word_i,
    output um_cpx_t [NUM_BANKS-1:0]             rd_data_o,
    input  logic    [NUM_BANKS-1:0]             wr_re_i,
    input  logic    [NUM_BANKS-1:0]             wr_im_i,
    input  logic    [NUM_BANKS-1:0][WORD_W-1:0] wr_word_i,
    input  um_cpx_t [NUM_BANKS-1:0]             wr_data_i
);

  // Keep both parts of a word in one RAM word
  // A result may write one part of a word and leave the other, so each part
  // has its own write enable. A word may be read in the cycle that writes
  // it, because um_ctx forwards the written parts over the read data.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    um_ram_1r1w_mask #(
        .WIDTH    (CPX_W),
        .DEPTH    (BANK_WORDS),
        .PARTS    (2),
        .FORWARDED(1'b1)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i[b]),
        .rd_addr_i(rd_word_i[b]),
        .rd_data_o(rd_data_o[b]),
        .wr_en_i  ({wr_im_i[b], wr_re_i[b]}),
        .wr_addr_i(wr_word_i[b]),
        .wr_data_i(wr_data_i[b])
    );
  end

endmodule
