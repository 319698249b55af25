// Sequencer decision requests and answers

module um_seq_decide
  import um_pkg::*;
  import um_step_pkg::*;
  import um_seq_gmd_pkg::*;
  import um_seq_evd_pkg::*;
  import um_seq_gen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commit stage and context state
    input logic                        commit_valid_i,
    input um_ctx_id_t                  commit_ctx_i,
    input um_step_kind_e               commit_kind_i,
    input logic                        commit_decide_i,
    input um_ctx_start_t [NUM_CTX-1:0] job_i,
    input um_gen_t       [NUM_CTX-1:0] gen_i,
    input um_map_t       [NUM_CTX-1:0] map_i,
    input um_layout_t    [NUM_CTX-1:0] layout_i,

    // Decisions
    output logic        dec_req_valid_o,
    output um_dec_req_t dec_req_o,
    input  logic        dec_rsp_valid_i,
    input  um_dec_rsp_t dec_rsp_i,
    input  logic        gmd_rsp_valid_i,
    input  um_dec_rsp_t gmd_rsp_i,
    input  logic        evd_rsp_valid_i,
    input  um_dec_rsp_t evd_rsp_i,

    // Answers for the context table
    output logic        rsp_valid_o,
    output um_ctx_id_t  rsp_ctx_o,
    output um_map_t     rsp_map_o,
    output logic        gmd_valid_o,
    output um_dec_rsp_t gmd_rsp_o,
    output um_gen_t     gmd_next_o,
    output logic        evd_valid_o,
    output um_dec_rsp_t evd_rsp_o,
    output um_gen_t     evd_next_o
);

  // Decisions
  logic                dec_req_valid_q;
  um_dec_req_t         dec_req_q;
  logic                rsp_valid_q;
  um_ctx_id_t          rsp_ctx_q;
  logic          [2:0] rsp_pivot_q;
  logic                gmd_valid_q;
  um_dec_rsp_t         gmd_rsp_q;
  logic                evd_valid_q;
  um_dec_rsp_t         evd_rsp_q;
  um_dec_point_e       commit_point;

  // Ask for the pivot choice once the deciding step is committed
  // A context aborted since the select asks all the same, because its
  // deciding step still issues. The answer is then dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_req_valid_q <= 1'b0;
    end else begin
      dec_req_valid_q <= commit_valid_i && (commit_kind_i == STEP_COMPUTE) && commit_decide_i;
    end
  end

  always_comb begin
    case (gen_i[commit_ctx_i].seg)
      SEG_RANK: commit_point = DEC_RANK;
      SEG_ROUND, SEG_START: commit_point = DEC_ROUND;
      SEG_WINDOW: commit_point = DEC_WINDOW;
      default: commit_point = DEC_PIVOT;
    endcase
  end

  always_ff @(posedge clk_i) begin
    dec_req_q.ctx <= commit_ctx_i;
    dec_req_q.mode <= job_i[commit_ctx_i].mode;
    dec_req_q.point <= commit_point;
    dec_req_q.order <= job_i[commit_ctx_i].order;
    dec_req_q.k <= gen_i[commit_ctx_i].k;
    dec_req_q.pair <= gen_i[commit_ctx_i].pair;
    dec_req_q.round <= gen_i[commit_ctx_i].round;
  end

  assign dec_req_valid_o = dec_req_valid_q;
  assign dec_req_o = dec_req_q;

  // Take a pivot choice
  // Answers for a context that is no longer waiting, after an abort, are
  // dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= dec_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_ctx_q   <= dec_rsp_i.ctx;
    rsp_pivot_q <= dec_rsp_i.payload[2:0];
  end

  logic unused_rsp;
  assign unused_rsp = ^{dec_rsp_i.payload[DEC_PAYLOAD_W-1:3], dec_rsp_i.done, dec_rsp_i.fallback,
                        dec_rsp_i.flags, dec_rsp_i.iterations};

  // Take a GMD answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gmd_valid_q <= 1'b0;
    end else begin
      gmd_valid_q <= gmd_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    gmd_rsp_q <= gmd_rsp_i;
  end

  // Take an EVD answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evd_valid_q <= 1'b0;
    end else begin
      evd_valid_q <= evd_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    evd_rsp_q <= evd_rsp_i;
  end

  // Generator states after the answers, for the answered contexts alone
  assign rsp_map_o = map_swap(map_i[rsp_ctx_q], gen_i[rsp_ctx_q].k, rsp_pivot_q);
  assign gmd_next_o = gen_gmd_answer(
      gen_i[gmd_rsp_q.ctx], gmd_rsp_q.payload, layout_i[gmd_rsp_q.ctx].order
  );
  assign evd_next_o = evd_gen_answer(
      gen_i[evd_rsp_q.ctx], evd_rsp_q.payload, layout_i[evd_rsp_q.ctx].order
  );

  // Answers out
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_ctx_o = rsp_ctx_q;
  assign gmd_valid_o = gmd_valid_q;
  assign gmd_rsp_o = gmd_rsp_q;
  assign evd_valid_o = evd_valid_q;
  assign evd_rsp_o = evd_rsp_q;

endmodule
