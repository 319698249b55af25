// Memory read ports of um_ctx for its mutant proofs

// Free read word
// The word is a black box, which the proof script removes and ties to the
// same word of the other copy, so both copies read one value.
module proof_word #(
  parameter int unsigned WIDTH = 1
) (
  output logic [WIDTH-1:0] word_o
);
endmodule

// Scalar file and direction store
// The read register loads a free word on a read and holds otherwise, as the
// flops of the real wrapper do. The array itself is left out.
module um_ram_1r1w #(
  parameter  int unsigned WIDTH  = 54,
  parameter  int unsigned DEPTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [ WIDTH-1:0] rd_data_o,
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [ WIDTH-1:0] wr_data_i
);

  logic [WIDTH-1:0] word;

  proof_word #(.WIDTH(WIDTH)) u_word (.word_o(word));

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= word;
    end
  end

endmodule

// Context memory
// Its macros give read data only in the cycle after a read, so the model
// gives a free word in every cycle.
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

  logic [NUM_BANKS*CPX_W-1:0] word;

  proof_word #(.WIDTH(NUM_BANKS * CPX_W)) u_word (.word_o(word));

  assign rd_data_o = word;

endmodule
