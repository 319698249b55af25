// Pivot choice of sorted QRD

module um_seq_pivot
  import um_pkg::*;
  import um_step_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests from the sequencer
    input logic        req_valid_i,
    input um_dec_req_t req_i,

    // Written norms
    input um_wb_data_t wb_data_i,

    // Answers
    output logic        rsp_valid_o,
    output um_dec_rsp_t rsp_o
);

  `include "um_assert.svh"

  localparam int unsigned NORM_W = FLT_W - 1;

  typedef struct packed {
    logic              valid;
    logic [2:0]        index;
    logic [NORM_W-1:0] norm;
  } candidate_t;

  typedef logic [NUM_CTX-1:0] ctx_vec_t;

  // Lesser norm of two candidates, the lower index on a tie
  // Norms are never negative, so exponent and fraction compare as one
  // unsigned integer.
  function automatic candidate_t least(candidate_t low, candidate_t high);
    if (low.valid && (!high.valid || low.norm <= high.norm)) begin
      return low;
    end
    return high;
  endfunction

  ctx_vec_t                       waiting_q;
  logic                           take;
  candidate_t  [SCALAR_BANKS-1:0] leaf;

  logic                           pair_valid_q;
  um_ctx_id_t                     pair_ctx_q;
  candidate_t  [             3:0] pair_q;
  logic                           quad_valid_q;
  um_ctx_id_t                     quad_ctx_q;
  candidate_t  [             1:0] quad_q;
  logic                           rsp_valid_q;
  um_dec_rsp_t                    rsp_q;

  // Contexts waiting for their choice
  assign take = wb_data_i.valid && wb_data_i.decide && waiting_q[wb_data_i.ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      for (int unsigned x = 0; x < NUM_CTX; x++) begin
        if (req_valid_i && req_i.point == DEC_PIVOT && req_i.ctx == CTX_W'(x)) begin
          waiting_q[x] <= 1'b1;
        end else if (take && wb_data_i.ctx == CTX_W'(x)) begin
          waiting_q[x] <= 1'b0;
        end
      end
    end
  end

  // Candidates are the norms that the deciding step writes
  always_comb begin
    for (int unsigned c = 0; c < SCALAR_BANKS; c++) begin
      leaf[c].valid = wb_data_i.scalar[c].en && (wb_data_i.scalar[c].hi == '0);
      leaf[c].index = 3'(c);
      leaf[c].norm  = wb_data_i.scalar[c].data[NORM_W-1:0];
    end
  end

  // Compare in pairs, then quads, then the last two
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      quad_valid_q <= 1'b0;
      rsp_valid_q  <= 1'b0;
    end else begin
      pair_valid_q <= take;
      quad_valid_q <= pair_valid_q;
      rsp_valid_q  <= quad_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pair_ctx_q <= wb_data_i.ctx;
    for (int unsigned i = 0; i < 4; i++) begin
      pair_q[i] <= least(leaf[2*i], leaf[2*i+1]);
    end
    quad_ctx_q <= pair_ctx_q;
    for (int unsigned i = 0; i < 2; i++) begin
      quad_q[i] <= least(pair_q[2*i], pair_q[2*i+1]);
    end
    rsp_q <= '0;
    rsp_q.ctx <= quad_ctx_q;
    rsp_q.payload <= DEC_PAYLOAD_W'(least(quad_q[0], quad_q[1]).index);
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  logic unused_inputs;
  assign unused_inputs = ^{req_i.mode, req_i.order, req_i.k, req_i.pair, req_i.round,
                           wb_data_i.kind, wb_data_i.value};

  // A context asks once per choice. Marked steps of EVD windows also write
  // back with decide set, and their contexts never wait here.
  `UM_ASSERT(pivot_asked_once, req_valid_i && req_i.point == DEC_PIVOT |-> !waiting_q[req_i.ctx])
  logic [SCALAR_BANKS-1:0] leaf_valid;
  for (genvar c = 0; c < SCALAR_BANKS; c++) begin : g_leaf_valid
    assign leaf_valid[c] = leaf[c].valid;
  end
  `UM_ASSERT(pivot_two_candidates, take |-> $countones(leaf_valid) >= 2)

endmodule
