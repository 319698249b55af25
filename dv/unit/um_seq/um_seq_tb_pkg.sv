// Sequencer testbench support

package um_seq_tb_pkg;

  import um_pkg::*;

  typedef um_cpx_t [NUM_BANKS-1:0] um_seq_tb_words_t;
  typedef logic [53:0] um_seq_tb_matrix_t[64];

  // Row and column that a bank carries in a load or store step
  function automatic void step_position(int order, int step, int bank, output int row,
                                        output int col);
    if (order <= 4) begin
      row = bank >> 2;
      col = bank & 3;
    end else begin
      row = 2 * step + (bank >> 3);
      col = ((bank & 7) - row) & 7;
    end
  endfunction

  // Place the words of a store step in a matrix, and give the banks outside it that are not zero
  function automatic logic [NUM_BANKS-1:0] store_words(int order, int step, um_seq_tb_words_t words,
                                                       inout logic [53:0] matrix[64]);
    logic [NUM_BANKS-1:0] outside;
    outside = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      int row;
      int col;
      step_position(order, step, b, row, col);
      if (row < order && col < order) matrix[row*order+col] = words[b];
      else outside[b] = words[b] !== '0;
    end
    return outside;
  endfunction

  // Start of a job with the fields that every bench job shares
  function automatic um_ctx_start_t bench_start(int x, int quarter, int slot, int job, int order);
    um_ctx_start_t start;
    start = '0;
    start.ctx = CTX_W'(x);
    start.quarter = QUARTER_W'(quarter);
    start.slot = STAGE_SLOT_W'(slot);
    start.job = JOB_ID_W'(job);
    start.order = ORDER_W'(order);
    start.out_fmt = OUT_B32;
    start.out_addr = AXI_ADDR_W'(job * 4096);
    return start;
  endfunction

  // Contexts, quarters and staging slots that a bench load unit hands out
  class um_seq_tb_space;
    bit busy[NUM_CTX];
    int order[NUM_CTX];
    int quarter[NUM_CTX];
    bit quarter_busy[NUM_QUARTERS];
    bit slot_busy[STAGE_SLOTS];
    int slot_ctx[STAGE_SLOTS];

    function new();
      clear();
    endfunction

    // Free everything, as after a reset
    function void clear();
      foreach (busy[x]) busy[x] = 1'b0;
      foreach (quarter_busy[q]) quarter_busy[q] = 1'b0;
      foreach (slot_busy[s]) slot_busy[s] = 1'b0;
    endfunction

    function int quarters(int size);
      return (size <= 4) ? 1 : 4;
    endfunction

    // Free context, drawn at random
    function int find_ctx();
      int free[$];
      foreach (busy[x]) begin
        if (!busy[x]) free.push_back(x);
      end
      if (free.size() == 0) return -1;
      return free[$urandom_range(free.size() - 1)];
    endfunction

    // First free quarter, or four aligned ones for an order above 4
    function int find_quarter(int size);
      for (int q = 0; q < NUM_QUARTERS; q += quarters(size)) begin
        bit taken;
        taken = 1'b0;
        for (int i = 0; i < quarters(size); i++) taken |= quarter_busy[q+i];
        if (!taken) return q;
      end
      return -1;
    endfunction

    // First free staging slot other than one that is being handed out
    function int find_slot(int except = -1);
      foreach (slot_busy[s]) begin
        if (!slot_busy[s] && s != except) return s;
      end
      return -1;
    endfunction

    // Take a context and its quarters for a job of the given order
    function void claim(int x, int size, int first);
      busy[x] = 1'b1;
      order[x] = size;
      quarter[x] = first;
      for (int i = 0; i < quarters(size); i++) quarter_busy[first+i] = 1'b1;
    endfunction

    function void release_ctx(int x);
      busy[x] = 1'b0;
      for (int i = 0; i < quarters(order[x]); i++) quarter_busy[quarter[x]+i] = 1'b0;
    endfunction

    // Element (8 row + column) of a bank word in a context, or -1 outside it
    function int element_of(int x, int bank, int word);
      int row;
      int col;
      if (order[x] <= 4) begin
        if (word != quarter[x]) return -1;
        row = bank >> 2;
        col = bank & 3;
      end else begin
        if ((word >> 2) != (quarter[x] >> 2)) return -1;
        row = 2 * (word & 3) + (bank >> 3);
        col = ((bank & 7) - row) & 7;
      end
      if (row >= order[x] || col >= order[x]) return -1;
      return row * 8 + col;
    endfunction

    // Input element (row order + column) that a load step writes to a bank, or -1
    function int load_element(int x, int step, int bank);
      int row;
      int col;
      step_position(order[x], step, bank, row, col);
      if (row >= order[x] || col >= order[x]) return -1;
      return row * order[x] + col;
    endfunction

    // Words of a load step, taken from the input matrix of the job
    function um_seq_tb_words_t load_words(int x, int step, logic [53:0] matrix[64]);
      um_seq_tb_words_t words;
      for (int b = 0; b < NUM_BANKS; b++) begin
        int element;
        element = load_element(x, step, b);
        words[b] = (element >= 0) ? matrix[element] : '0;
      end
      return words;
    endfunction

    // Take a context, its quarters and its staging slot for a job that starts
    function void start(int x, int size, int first, int slot);
      claim(x, size, first);
      slot_busy[slot] = 1'b1;
      slot_ctx[slot] = x;
    endfunction
  endclass

  // Load data held until the cycle in which the context memory takes it
  class um_seq_tb_loads #(int DEPTH = 64);
    um_seq_tb_words_t words[DEPTH];
    bit               due[DEPTH];

    function new();
      clear();
    endfunction

    function void clear();
      foreach (due[s]) due[s] = 1'b0;
    endfunction

    // Hold the words of a load request made in this cycle
    function void put(longint cycle, um_seq_tb_words_t data);
      words[(cycle + LOAD_DATA_OFFSET) % DEPTH] = data;
      due[(cycle + LOAD_DATA_OFFSET) % DEPTH] = 1'b1;
    endfunction

    // Hold the words of a load request for a slot, free the slot after its last step, and
    // tell whether the slot was busy
    function bit serve(longint cycle, um_seq_tb_space space, um_load_req_t request,
                       logic [53:0] matrix[64]);
      int slot;
      bit busy;
      slot = int'(request.slot);
      busy = space.slot_busy[slot];
      put(cycle, space.load_words(space.slot_ctx[slot], int'(request.step), matrix));
      if (request.last) space.slot_busy[slot] = 1'b0;
      return busy;
    endfunction

    // Words for the next cycle, unknown where none are due
    function um_seq_tb_words_t take(longint cycle);
      um_seq_tb_words_t data;
      data = due[(cycle + 1) % DEPTH] ? words[(cycle + 1) % DEPTH] : 'x;
      due[(cycle + 1) % DEPTH] = 1'b0;
      return data;
    endfunction
  endclass

endpackage
