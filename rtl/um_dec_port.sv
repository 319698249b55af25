// Request state and answer register of a decision unit

module um_dec_port
  import um_pkg::*;
  import um_step_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Context starts, and whether the job is of this unit's mode
    input logic       start_valid_i,
    input um_ctx_id_t start_ctx_i,
    input logic       start_own_i,

    // Requests taken and contexts picked for an answer
    input logic       req_valid_i,
    input um_ctx_id_t req_ctx_i,
    input logic       pick_valid_i,
    input um_ctx_id_t pick_ctx_i,

    // Answers, and whether the job ends with them
    input logic       answer_valid_i,
    input um_ctx_id_t answer_ctx_i,
    input logic       answer_end_i,

    // Answer to send, without the answers that a start drops
    input  logic        rsp_valid_i,
    input  um_dec_rsp_t rsp_i,
    output logic        rsp_valid_o,
    output um_dec_rsp_t rsp_o,

    // Per-context state
    output logic [NUM_CTX-1:0] known_o,
    output logic [NUM_CTX-1:0] asked_o,
    output logic [NUM_CTX-1:0] waiting_o
);

  `include "um_assert.svh"

  logic [NUM_CTX-1:0] known_q;
  logic [NUM_CTX-1:0] asked_q;
  logic [NUM_CTX-1:0] waiting_q;

  // Register the answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
    end else begin
      rsp_valid_o <= rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_o <= rsp_i;
  end

  // Update the context state
  // The answer may come without the start's kill, because a start of the
  // same context overrides it here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q   <= '0;
      asked_q   <= '0;
      waiting_q <= '0;
    end else begin
      for (int unsigned x = 0; x < NUM_CTX; x++) begin
        if (start_valid_i && start_ctx_i == CTX_W'(x)) begin
          known_q[x]   <= start_own_i;
          asked_q[x]   <= 1'b0;
          waiting_q[x] <= 1'b0;
        end else begin
          if (req_valid_i && req_ctx_i == CTX_W'(x)) begin
            asked_q[x]   <= 1'b1;
            waiting_q[x] <= 1'b1;
          end else if (pick_valid_i && pick_ctx_i == CTX_W'(x)) begin
            waiting_q[x] <= 1'b0;
          end
          if (answer_valid_i && answer_ctx_i == CTX_W'(x)) begin
            asked_q[x] <= 1'b0;
            if (answer_end_i) begin
              known_q[x] <= 1'b0;
            end
          end
        end
      end
    end
  end

  assign known_o   = known_q;
  assign asked_o   = asked_q;
  assign waiting_o = waiting_q;

  // Handshakes
  `UM_ASSERT(dec_req_known, req_valid_i |-> known_q[req_ctx_i])
  `UM_ASSERT(dec_req_once, req_valid_i |-> !asked_q[req_ctx_i])
  `UM_ASSERT(dec_answer_asked, rsp_valid_i |-> asked_q[answer_ctx_i] && known_q[answer_ctx_i])
  `UM_ASSERT(dec_answer_once, rsp_valid_i |-> !waiting_q[answer_ctx_i])
  `UM_ASSERT_KNOWN(dec_rsp_valid_known, rsp_valid_o)
  `UM_ASSERT_KNOWN(dec_rsp_known, rsp_valid_o ? rsp_o : '0)

endmodule
