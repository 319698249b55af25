// Decision unit testbench support

package um_dec_tb_pkg;

  import um_pkg::*;

  // Context drawn at random, a busy one only after 200 tries
  function automatic int draw_ctx(bit busy[NUM_CTX]);
    int ctx;
    int tries;
    tries = 0;
    do begin
      ctx = $urandom_range(0, NUM_CTX - 1);
      tries++;
    end while (busy[ctx] && tries < 200);
    return ctx;
  endfunction

  // End of the run of jobs that share the setting of the first
  function automatic int run_end(int setting[$], int first);
    int last;
    last = first;
    while (last < setting.size() && setting[last] == setting[first]) last++;
    return last;
  endfunction

  // Context of a pipeline stage drawn at random, once in odds + 1 draws, or -1
  function automatic int pick_inside(bit valid[], um_ctx_id_t ctx[], int odds);
    int pick;
    pick = $urandom_range(0, valid.size() - 1);
    if (!valid[pick] || $urandom_range(0, odds) != 0) return -1;
    return int'(ctx[pick]);
  endfunction

endpackage
