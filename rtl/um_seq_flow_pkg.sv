// Sequencer timing and picks

package um_seq_flow_pkg;

  import um_pkg::*;
  import um_step_pkg::*;

  // A step is selected ISSUE_LEAD cycles before it issues, and one flight
  // entry serves its write half, its pending clear and its retirement. Entry
  // i holds the step selected i + 1 cycles ago. The pending bits clear at
  // CLEAR_TAP, so that a dependent step, selected in the next cycle and
  // issued ISSUE_LEAD cycles later, issues STEP_DEP_ISSUE cycles after the
  // step and reads the write through the context memory's forwarding. The
  // step retires from the in-flight count STEP_FWD_DEPTH cycles later, at
  // RETIRE_TAP, so that a store step or a release of the context comes after
  // its write has landed. The write half is expanded in WRITE_STAGES cycles
  // and meets the PE results in cycle issue + STEP_WB_OFFSET - 1.
  localparam int unsigned ISSUE_LEAD = 4;
  localparam int unsigned WRITE_STAGES = 3;
  localparam int unsigned CLEAR_TAP = STEP_DEP_ISSUE - 2;
  localparam int unsigned RETIRE_TAP = CLEAR_TAP + STEP_FWD_DEPTH;
  localparam int unsigned WRITE_TAP = ISSUE_LEAD + STEP_WB_OFFSET - 2 - WRITE_STAGES;
  localparam int unsigned FLIGHT_DEPTH = ((RETIRE_TAP > WRITE_TAP) ? RETIRE_TAP : WRITE_TAP) + 1;
  localparam int unsigned LAST_STEP = LOAD_STEPS_MAX - 1;
  localparam int unsigned INFLIGHT_W = 6;
  localparam logic [INFLIGHT_W-1:0] INFLIGHT_MAX = '1;

  typedef logic [NUM_CTX-1:0] ctx_vec_t;
  typedef logic [NUM_CTX-1:0][INFLIGHT_W-1:0] inflight_vec_t;

  // Round-robin pick, first request at or after the pointer
  function automatic logic [CTX_W:0] rr_pick(ctx_vec_t requests, um_ctx_id_t pointer);
    logic [2*NUM_CTX-1:0] doubled;
    doubled = {requests, requests} >> pointer;
    for (int unsigned i = 0; i < NUM_CTX; i++) begin
      if (doubled[i]) begin
        return {1'b1, CTX_W'(pointer + CTX_W'(i))};
      end
    end
    return '0;
  endfunction

  // One-hot round-robin grant, first request at or above the mask
  function automatic ctx_vec_t rr_grant(ctx_vec_t requests, ctx_vec_t mask);
    ctx_vec_t upper;
    upper = requests & mask;
    return (upper != '0) ? first_one(upper) : first_one(requests);
  endfunction

  // Every bit at or above a set bit, through a log-depth prefix OR
  function automatic ctx_vec_t spread_up(ctx_vec_t bits);
    ctx_vec_t spread;
    spread = bits;
    for (int unsigned span = 1; span < NUM_CTX; span *= 2) begin
      spread |= spread << span;
    end
    return spread;
  endfunction

  // Lowest set bit alone
  function automatic ctx_vec_t first_one(ctx_vec_t bits);
    return bits & ~spread_up(bits << 1);
  endfunction

  // Index of a one-hot vector
  function automatic um_ctx_id_t onehot_index(ctx_vec_t bits);
    um_ctx_id_t index;
    index = '0;
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      if (bits[x]) begin
        index |= CTX_W'(x);
      end
    end
    return index;
  endfunction

  // Load or store step, which carries no groups
  function automatic um_packed_t transfer_step(um_step_kind_e kind, um_step_idx_t index,
                                               logic last);
    um_packed_t value;
    value = '0;
    value.valid = 1'b1;
    value.kind = kind;
    value.index = index;
    value.last = last;
    return value;
  endfunction

endpackage
