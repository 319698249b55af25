// EVD groups and sequence

package um_seq_evd_pkg;

  import um_pkg::*;
  import um_step_pkg::*;

  // Operations, operands and destinations of an EVD group
  function automatic um_group_desc_t evd_desc(um_group_t group, logic [3:0] order);
    um_group_desc_t desc;
    desc = '0;
    return desc;
  endfunction

  function automatic um_group_use_t evd_use(logic valid, um_group_t group, logic [3:0] order,
                                            logic wide);
    return desc_use(valid, evd_desc(group, order), wide);
  endfunction

  // Next group of an EVD sequence and the state after it
  function automatic um_gen_step_t evd_gen_step(um_gen_t state, logic [3:0] order);
    um_gen_step_t result;
    result = '0;
    result.next = state;
    return result;
  endfunction

  // Generator state of a started EVD context
  function automatic um_gen_t evd_gen_start(logic wilkinson);
    um_gen_t state;
    state = '0;
    state.mode = MODE_EVD;
    state.seg = SEG_TRIDIAG;
    state.wilkinson = wilkinson;
    return state;
  endfunction

  // State after a window answer
  function automatic um_gen_t evd_gen_answer(um_gen_t state, logic [DEC_PAYLOAD_W-1:0] payload,
                                             logic [3:0] order);
    um_gen_t next;
    next = state;
    return next;
  endfunction

endpackage
