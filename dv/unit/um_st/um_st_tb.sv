// Store unit testbench

module um_st_tb;
  import um_pkg::*;
  import um_st_pkg::*;

  localparam string TB_NAME = "um_st_tb";
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned PRINT_LIMIT = 30;
  localparam int unsigned JOBS_IN_FLIGHT = 40;
  localparam logic [AXI_ADDR_W-1:0] JOB_BASE = 40'h10_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] REC_BASE = 40'h20_0000_0000;
  localparam int unsigned REC_SLOTS_PER_PAGE = 4096 / ST_REC_BYTES;

  logic                            clk_i;
  logic                            rst_ni;

  // AXI write channels
  logic           [  AXI_ID_W-1:0] awid;
  logic           [AXI_ADDR_W-1:0] awaddr;
  logic           [           7:0] awlen;
  logic           [           2:0] awsize;
  logic           [           1:0] awburst;
  logic           [           3:0] awcache;
  logic           [           2:0] awprot;
  logic                            awvalid;
  logic                            awready;
  logic           [AXI_DATA_W-1:0] wdata;
  logic           [AXI_STRB_W-1:0] wstrb;
  logic                            wlast;
  logic                            wvalid;
  logic                            wready;
  logic           [  AXI_ID_W-1:0] bid;
  logic           [           1:0] bresp;
  logic                            bvalid;
  logic                            bready;

  // Sequencer and job queue side
  logic                            resv_valid;
  logic                            resv_ready;
  um_store_resv_t                  resv;
  logic                            store_valid;
  um_store_tag_t                   store_tag;
  um_cpx_t        [ NUM_BANKS-1:0] store_v;
  um_cpx_t        [ NUM_BANKS-1:0] store_l;
  um_cpx_t        [ NUM_BANKS-1:0] store_p;
  logic                            fin_valid;
  um_job_fin_t                     fin;
  logic                            rec_req_valid;
  logic                            rec_req_ready;
  um_rec_req_t                     rec_req;
  logic                            rec_done_valid;
  um_rec_done_t                    rec_done;

  um_st u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .resv_valid_i    (resv_valid),
      .resv_ready_o    (resv_ready),
      .resv_i          (resv),
      .store_valid_i   (store_valid),
      .store_tag_i     (store_tag),
      .store_v_i       (store_v),
      .store_l_i       (store_l),
      .store_p_i       (store_p),
      .fin_valid_o     (fin_valid),
      .fin_o           (fin),
      .rec_req_valid_i (rec_req_valid),
      .rec_req_ready_o (rec_req_ready),
      .rec_req_i       (rec_req),
      .rec_done_valid_o(rec_done_valid),
      .rec_done_o      (rec_done)
  );

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  // Job bookkeeping
  typedef struct {
    um_store_resv_t     resv;
    um_cpx_t [7:0][7:0] v;
    um_cpx_t [7:0][7:0] l;
    um_cpx_t [7:0][7:0] p;
    int unsigned        steps;
    int unsigned        sent;
    longint             reserved;
    bit                 write_error;
  } job_t;

  typedef struct {
    um_rec_req_t req;
    bit          error;
  } rec_t;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    bit                    error;
  } aw_t;

  typedef struct {
    um_beat_t              data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    longint              due;
  } b_t;

  job_t                         jobs              [int unsigned];
  int unsigned                  resv_queue        [        $];
  int unsigned                  step_queue        [        $];
  bit                           ctx_busy          [  NUM_CTX];
  rec_t                         rec_queue         [        $];
  rec_t                         rec_order         [        $];
  rec_t                         rec_aw_expected   [NUM_RINGS]                       [$];
  rec_t                         rec_all           [        $];
  logic        [AXI_ADDR_W-1:0] rec_gaps          [        $];
  aw_t                          aw_list           [        $];
  w_t                           w_list            [        $];
  b_t                           b_list            [        $];
  logic        [           7:0] mem               [logic          [AXI_ADDR_W-1:0]];

  // Traffic knobs
  int unsigned                  aw_ready_pct;
  int unsigned                  w_ready_pct;
  int unsigned                  b_latency_max;
  int unsigned                  write_error_pct;
  int unsigned                  rec_error_pct;
  int unsigned                  rec_pct;
  int unsigned                  job_pct;
  int unsigned                  store_pct;
  int unsigned                  rec_window;
  int unsigned                  rec_to_send;
  int unsigned                  jobs_to_send;
  int unsigned                  split_pct;
  bit                           large_only;

  // Progress and results
  `include "um_phase_tb.svh"

  int unsigned                  jobs_done;
  int unsigned                  jobs_failed;
  int unsigned                  jobs_split;
  int unsigned                  recs_done;
  int unsigned                  recs_failed;
  int unsigned                  rec_held_max;
  int unsigned                  outstanding;
  int unsigned                  outstanding_max;
  int unsigned                  b_reordered;
  int unsigned                  b_record_then_job;
  int unsigned                  steps_at_once;
  bit                           b_record_q;
  longint                       w_first;
  longint                       w_last;
  int unsigned                  w_beats;
  int unsigned                  next_job;
  logic        [AXI_ADDR_W-1:0] next_out;
  logic        [AXI_ADDR_W-1:0] next_rec;

  // Port values of the previous cycle, for the stability checks
  logic                         aw_stall_q;
  logic        [  AXI_ID_W-1:0] awid_q;
  logic        [AXI_ADDR_W-1:0] awaddr_q;
  logic        [           7:0] awlen_q;
  logic                         w_stall_q;
  w_t                           w_q;

  // Output conversion, written from the arithmetic chapter
  function automatic logic [31:0] convert(um_flt_t x, int scale, bit b32, ref um_flags_t flags);
    int e;
    int frac;
    int rest;
    if (x.exponent == '0) begin
      return '0;
    end
    if (b32) begin
      e = int'(x.exponent) + scale;
      if (e > 254) begin
        flags[FLAG_SATURATED] = 1'b1;
        return {x.sign, 31'h7F7F_FFFF};
      end
      if (e < 1) begin
        flags[FLAG_UNDERFLOW] = 1'b1;
        return {x.sign, 31'd0};
      end
      return {x.sign, 8'(e), x.fraction, 5'd0};
    end
    frac = int'(x.fraction) >> 8;
    rest = int'(x.fraction) & 8'hFF;
    if (rest > 128 || (rest == 128 && frac[0])) begin
      frac++;
    end
    e = int'(x.exponent) + scale - 127 + 15;
    if (frac == 1024) begin
      frac = 0;
      e++;
    end
    if (e > 30) begin
      flags[FLAG_SATURATED] = 1'b1;
      return {16'd0, x.sign, 15'h7BFF};
    end
    if (e < 1) begin
      flags[FLAG_UNDERFLOW] = 1'b1;
      return {16'd0, x.sign, 15'd0};
    end
    return {16'd0, x.sign, 5'(e), 10'(frac)};
  endfunction

  function automatic um_flt_t random_float();
    um_flt_t x;
    x.sign = 1'($urandom);
    x.fraction = 18'($urandom);
    case ($urandom_range(
        9
    ))
      0: x.exponent = '0;
      1: x.exponent = 8'($urandom_range(255, 1));
      default: x.exponent = 8'($urandom_range(135, 105));
    endcase
    return x;
  endfunction

  function automatic int unsigned matrix_bytes(job_t job);
    int unsigned n;
    int unsigned part;
    n = int'(job.resv.order);
    part = (job.resv.out_fmt == OUT_B32) ? 8 : 4;
    return ((n * n * part + 31) / 32) * 32;
  endfunction

  function automatic int unsigned region_bytes(job_t job);
    return matrix_bytes(job) * ((job.resv.mode == MODE_GMD) ? 3 : 2);
  endfunction

  function automatic bit is_pivoted(job_t job);
    return (job.resv.mode == MODE_SQRD) || ((job.resv.mode == MODE_GMD)
        && (job.resv.flags[FLAG_RANK_FALLBACK] || job.resv.flags[FLAG_ZERO_LINE]));
  endfunction

  function automatic int unsigned pivot(job_t job, int unsigned c);
    return int'(job.resv.perm[3*c+:3]);
  endfunction

  // Expected element (r, c) of output matrix m
  function automatic um_cpx_t expected_element(job_t job, int unsigned m, int unsigned r,
                                               int unsigned c);
    if (m == 0) begin
      return is_pivoted(job) ? job.v[r][pivot(job, c)] : job.v[r][c];
    end
    if (m == 1) begin
      return job.l[r][c];
    end
    if (is_pivoted(job)) begin
      return (pivot(job, c) == r) ? CPX_ONE : CPX_ZERO;
    end
    return job.p[r][c];
  endfunction

  // Build a random job with a fresh output region
  function automatic void make_job();
    job_t        job;
    int unsigned id;
    int unsigned n;
    int unsigned ctx;
    int unsigned perm      [8];
    int unsigned bytes;
    int unsigned page_left;
    do begin
      id = next_job % (1 << JOB_ID_W);
      next_job++;
    end while (jobs.exists(
        id
    ));
    do begin
      ctx = $urandom_range(NUM_CTX - 1);
    end while (ctx_busy[ctx]);
    ctx_busy[ctx] = 1'b1;
    n = large_only ? ORDER_MAX : $urandom_range(ORDER_MAX, ORDER_MIN);
    job.resv = '0;
    job.resv.ctx = um_ctx_id_t'(ctx);
    job.resv.job = um_job_id_t'(id);
    job.resv.mode = large_only ? MODE_GMD : um_mode_e'($urandom_range(3));
    job.resv.order = um_order_t'(n);
    job.resv.out_fmt = um_out_fmt_e'($urandom_range(1));
    job.resv.scale = chance(80) ? um_scale_t'($urandom_range(6)) - um_scale_t'(3) :
        um_scale_t'($urandom_range(300)) - um_scale_t'(150);
    job.resv.flags = um_flags_t'($urandom_range(15));
    job.resv.iterations = um_iter_t'($urandom);
    for (int i = 0; i < 8; i++) perm[i] = i;
    for (int i = n - 1; i > 0; i--) begin
      int unsigned j;
      int unsigned t;
      j = $urandom_range(i);
      t = perm[i];
      perm[i] = perm[j];
      perm[j] = t;
    end
    for (int i = 0; i < 8; i++) job.resv.perm[3*i+:3] = 3'(perm[i]);
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) begin
        job.v[r][c] = '{im: random_float(), re: random_float()};
        job.l[r][c] = '{im: random_float(), re: random_float()};
        job.p[r][c] = '{im: random_float(), re: random_float()};
      end
    end
    bytes = region_bytes(job);
    page_left = 4096 - int'(next_out[11:0]);
    if (chance(split_pct) && bytes > 32) begin
      // Place the region across the next 4 KB boundary
      int unsigned back;
      back = 32 * $urandom_range((bytes - 32) / 32, 1);
      next_out = next_out + page_left + ((back > page_left) ? 4096 : 0) - back;
    end
    job.resv.out_addr = next_out;
    next_out = next_out + bytes + 32 * $urandom_range(2);
    if (job.resv.out_addr[AXI_ADDR_W-1:12] != (job.resv.out_addr + bytes - 1) >> 12) begin
      jobs_split++;
    end
    job.steps = (n > LOAD_STEPS_MAX) ? LOAD_STEPS_MAX : 1;
    job.sent = 0;
    job.write_error = 1'b0;
    jobs[id] = job;
    resv_queue.push_back(id);
  endfunction

  // Bank contents of one store step, the element layout of a context
  function automatic void step_data(job_t job, int unsigned step, ref um_cpx_t [NUM_BANKS-1:0] v,
                                    ref um_cpx_t [NUM_BANKS-1:0] l, ref um_cpx_t [NUM_BANKS-1:0] p);
    for (int t = 0; t < NUM_BANKS; t++) begin
      int unsigned r;
      int unsigned c;
      if (job.resv.order > 4'(LOAD_STEPS_MAX)) begin
        r = 2 * step + t / 8;
        c = ((t % 8) - r) & 7;
      end else begin
        r = t / 4;
        c = t % 4;
      end
      v[t] = job.v[r][c];
      l[t] = job.l[r][c];
      p[t] = job.p[r][c];
    end
  endfunction

  // Compare the output region with the expected factors
  function automatic um_flags_t check_region(job_t job, bit compare);
    um_flags_t flags;
    int unsigned n;
    int unsigned part;
    int unsigned matrices;
    int unsigned bytes;
    logic [AXI_ADDR_W-1:0] base;
    logic [7:0] want;
    logic [31:0] re_bits;
    logic [31:0] im_bits;
    int unsigned mismatches;
    flags = '0;
    mismatches = 0;
    n = int'(job.resv.order);
    part = (job.resv.out_fmt == OUT_B32) ? 4 : 2;
    matrices = (job.resv.mode == MODE_GMD) ? 3 : 2;
    bytes = matrix_bytes(job);
    for (int m = 0; m < matrices; m++) begin
      base = job.resv.out_addr + m * bytes;
      for (int b = 0; b < bytes; b++) begin
        int unsigned element;
        int unsigned offset;
        element = b / (2 * part);
        offset = b % (2 * part);
        want = '0;
        if (element < n * n) begin
          um_cpx_t x;
          x = expected_element(job, m, element / n, element % n);
          re_bits = convert(x.re, (m == 0) ? int'(job.resv.scale) : 0, job.resv.out_fmt == OUT_B32,
                            flags);
          im_bits = convert(x.im, (m == 0) ? int'(job.resv.scale) : 0, job.resv.out_fmt == OUT_B32,
                            flags);
          want = (offset < part) ? re_bits[8*offset+:8] : im_bits[8*(offset-part)+:8];
        end
        if (compare) begin
          if (!mem.exists(base + b) || mem[base+b] !== want) begin
            mismatches++;
            if (mismatches <= 4) begin
              fail($sformatf(
                   "job %0d matrix %0d byte %0d: 0x%0h, expected 0x%0h",
                   job.resv.job,
                   m,
                   b,
                   mem.exists(
                       base + b
                   ) ? mem[base+b] : 8'hxx,
                   want
                   ));
            end
          end
        end
      end
    end
    return flags;
  endfunction

  // Build a random record burst of one ring at a fresh address
  function automatic void make_rec();
    rec_t        rec;
    int unsigned slot;
    int unsigned count;
    if (chance(20)) begin
      rec_gaps.push_back(next_rec);
      next_rec = next_rec + ST_REC_BYTES;
    end
    slot  = int'(next_rec[11:0]) / ST_REC_BYTES;
    count = $urandom_range(REC_BURST_MAX, 1);
    if (slot + count > REC_SLOTS_PER_PAGE) begin
      count = REC_SLOTS_PER_PAGE - slot;
    end
    rec.req.ring  = um_ring_t'($urandom_range(NUM_RINGS - 1));
    rec.req.addr  = next_rec;
    rec.req.count = 4'(count);
    for (int k = 0; k < REC_BURST_MAX; k++) begin
      rec.req.records[k] = {$urandom, $urandom, $urandom, $urandom};
    end
    rec.error = chance(rec_error_pct);
    next_rec  = next_rec + count * ST_REC_BYTES;
    rec_queue.push_back(rec);
  endfunction

  // Find the job whose region holds an address
  function automatic int find_job(logic [AXI_ADDR_W-1:0] addr);
    foreach (jobs[id]) begin
      if (addr >= jobs[id].resv.out_addr && addr < jobs[id].resv.out_addr + region_bytes(
              jobs[id]
          )) begin
        return int'(id);
      end
    end
    return -1;
  endfunction

  // Memory: take AW and W, write with strobes, answer B out of order
  task automatic memory_step();
    bit b_taken;
    int unsigned pick;
    int unsigned ready[$];

    if (awvalid && awready) begin
      aw_t aw;
      aw.id = awid;
      aw.addr = awaddr;
      aw.beats = int'(awlen) + 1;
      aw.error = 1'b0;
      if (awsize != 3'b101 || awburst != 2'b01 || awcache != 4'b0011 || awprot != 3'b000) begin
        fail("AW attributes differ from the interface table");
      end
      if (awaddr[4:0] != '0) fail($sformatf("AW address 0x%0h not aligned", awaddr));
      if ((awaddr >> 12) != ((awaddr + 32 * aw.beats - 1) >> 12)) begin
        fail($sformatf("AW at 0x%0h with %0d beats crosses 4 KB", awaddr, aw.beats));
      end
      if (awid >= AXI_ID_W'(ST_SLOTS)) begin
        int unsigned ring;
        rec_t rec;
        ring = int'(awid) - ST_SLOTS;
        if (ring >= NUM_RINGS || rec_aw_expected[ring].size() == 0) begin
          fail($sformatf("unexpected record AW with ID %0d", awid));
        end else begin
          rec = rec_aw_expected[ring].pop_front();
          if (awaddr != {rec.req.addr[AXI_ADDR_W-1:5], 5'd0}
              || aw.beats != (int'(rec.req.count) + int'(rec.req.addr[4]) + 1) / 2) begin
            fail($sformatf(
                 "record AW 0x%0h len %0d, expected burst at 0x%0h of %0d",
                 awaddr,
                 awlen,
                 rec.req.addr,
                 rec.req.count
                 ));
          end
          aw.error = rec.error;
        end
      end else begin
        int id;
        id = find_job(awaddr);
        if (id < 0) begin
          fail($sformatf("job AW at 0x%0h outside every region", awaddr));
        end else begin
          aw.error = chance(write_error_pct);
          if (aw.error) jobs[id].write_error = 1'b1;
          if (awaddr + 32 * aw.beats > jobs[id].resv.out_addr + region_bytes(jobs[id])) begin
            fail($sformatf("job %0d AW at 0x%0h runs past its region", id, awaddr));
          end
        end
      end
      aw_list.push_back(aw);
      outstanding++;
      if (outstanding > AXI_MAX_OUTSTANDING) fail("more than 16 writes outstanding");
      if (outstanding > outstanding_max) outstanding_max = outstanding;
    end

    if (wvalid && wready) begin
      w_t w;
      if (w_beats == 0) w_first = cycle;
      w_last = cycle;
      w_beats++;
      w.data = wdata;
      w.strb = wstrb;
      w.last = wlast;
      w_list.push_back(w);
    end

    // Pair W beats with AW in order, as a subordinate does
    while (aw_list.size() > 0 && w_list.size() > 0) begin
      w_t w;
      w = w_list.pop_front();
      if (aw_list[0].id < AXI_ID_W'(ST_SLOTS) && w.strb != '1) begin
        fail("output beat without full strobes");
      end
      if (!aw_list[0].error) begin
        for (int k = 0; k < AXI_STRB_W; k++) begin
          if (w.strb[k]) mem[aw_list[0].addr+k] = w.data[8*k+:8];
        end
      end
      aw_list[0].addr = aw_list[0].addr + 32;
      aw_list[0].beats--;
      if (w.last != (aw_list[0].beats == 0)) begin
        fail($sformatf("WLAST %0d with %0d beats left", w.last, aw_list[0].beats));
      end
      if (aw_list[0].beats == 0) begin
        b_t b;
        b.id = aw_list[0].id;
        b.resp = aw_list[0].error ? (chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR) :
            AXI_RESP_OKAY;
        b.due = cycle + $urandom_range(b_latency_max, 1);
        b_list.push_back(b);
        void'(aw_list.pop_front());
      end
    end

    // Answer any due B that is the oldest of its ID
    b_taken = bvalid && bready;
    if (b_taken) outstanding--;
    if (b_taken && b_record_q && bid < AXI_ID_W'(ST_SLOTS)) b_record_then_job++;
    b_record_q = b_taken && bid >= AXI_ID_W'(ST_SLOTS);
    if (!bvalid || b_taken) begin
      for (int i = 0; i < b_list.size(); i++) begin
        bit older;
        older = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (b_list[j].id == b_list[i].id) older = 1'b1;
        end
        if (!older && b_list[i].due <= cycle) ready.push_back(i);
      end
      if (ready.size() > 0) begin
        pick = ready[$urandom_range(ready.size()-1)];
        if (pick != 0) b_reordered++;
        bvalid <= 1'b1;
        bid <= b_list[pick].id;
        bresp <= b_list[pick].resp;
        b_list.delete(pick);
      end else begin
        bvalid <= 1'b0;
      end
    end

    awready <= chance(aw_ready_pct);
    wready  <= chance(w_ready_pct);
  endtask

  // Check the AXI rules that the subordinate relies on
  task automatic protocol_step();
    if (aw_stall_q && !(awvalid && awid == awid_q && awaddr == awaddr_q && awlen == awlen_q)) begin
      fail("AW changed while waiting for AWREADY");
    end
    if (w_stall_q && !(wvalid && wdata == w_q.data && wstrb == w_q.strb && wlast == w_q.last)) begin
      fail("W changed while waiting for WREADY");
    end
    aw_stall_q = awvalid && !awready;
    awid_q = awid;
    awaddr_q = awaddr;
    awlen_q = awlen;
    w_stall_q = wvalid && !wready;
    w_q.data = wdata;
    w_q.strb = wstrb;
    w_q.last = wlast;
  endtask

  // Sequencer: reserve jobs and send their store steps
  task automatic job_step();
    if (resv_valid && resv_ready) begin
      int unsigned id;
      id = resv_queue.pop_front();
      jobs[id].reserved = cycle;
      step_queue.push_back(id);
      last_progress = cycle;
    end
    if (!resv_valid || resv_ready) begin
      if (jobs_to_send > 0 && jobs.num() < JOBS_IN_FLIGHT && chance(job_pct)) begin
        make_job();
        jobs_to_send--;
      end
      if (resv_queue.size() > 0) begin
        resv_valid <= 1'b1;
        resv <= jobs[resv_queue[0]].resv;
      end else begin
        resv_valid <= 1'b0;
        resv <= um_store_resv_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      end
    end

    // Send one store step, from any job reserved in an earlier cycle
    store_valid <= 1'b0;
    if (step_queue.size() > 0 && chance(store_pct)) begin
      int unsigned pick;
      int unsigned id;
      um_cpx_t [NUM_BANKS-1:0] v;
      um_cpx_t [NUM_BANKS-1:0] l;
      um_cpx_t [NUM_BANKS-1:0] p;
      pick = $urandom_range(step_queue.size() - 1);
      id   = step_queue[pick];
      if (jobs[id].reserved <= cycle) begin
        step_data(jobs[id], jobs[id].sent, v, l, p);
        if (jobs[id].reserved == cycle) steps_at_once++;
        store_valid <= 1'b1;
        store_tag.ctx <= jobs[id].resv.ctx;
        store_tag.step <= um_step_idx_t'(jobs[id].sent);
        store_tag.last <= jobs[id].sent + 1 == jobs[id].steps;
        store_v <= v;
        store_l <= l;
        store_p <= p;
        jobs[id].sent++;
        if (jobs[id].sent == jobs[id].steps) begin
          ctx_busy[jobs[id].resv.ctx] = 1'b0;
          step_queue.delete(pick);
        end
      end
    end

    if (fin_valid) begin
      int unsigned id;
      id = int'(fin.job);
      last_progress = cycle;
      if (!jobs.exists(id)) begin
        fail($sformatf("outcome of job %0d, which is not in flight", id));
      end else begin
        job_t      job;
        um_flags_t flags;
        job = jobs[id];
        if (job.sent != job.steps) fail($sformatf("job %0d done before its last store step", id));
        if (job.write_error) begin
          jobs_failed++;
          if (fin.status != ST_WRITE_ERROR || fin.flags != '0 || fin.perm != '0
              || fin.iterations != '0) begin
            fail($sformatf(
                 "job %0d: status %0d flags 0x%0h, expected a bare write error",
                 id,
                 fin.status,
                 fin.flags
                 ));
          end
        end else begin
          flags = job.resv.flags | check_region(job, 1'b1);
          if (fin.status != ST_OK || fin.flags != flags || fin.perm != (is_pivoted(
                  job
              ) ? job.resv.perm : '0) || fin.iterations != job.resv.iterations) begin
            fail($sformatf(
                 "job %0d: status %0d flags 0x%0h perm 0x%0h, expected OK, 0x%0h, 0x%0h",
                 id,
                 fin.status,
                 fin.flags,
                 fin.perm,
                 flags,
                 is_pivoted(
                     job
                 ) ? job.resv.perm : '0
                 ));
          end
        end
        jobs.delete(id);
        jobs_done++;
      end
    end
  endtask

  // Job queue: offer record bursts and check their reports
  task automatic rec_step();
    if (rec_req_valid && rec_req_ready) begin
      rec_t rec;
      rec = rec_queue.pop_front();
      rec_order.push_back(rec);
      rec_aw_expected[rec.req.ring].push_back(rec);
      rec_all.push_back(rec);
      last_progress = cycle;
    end
    if (rec_order.size() > rec_held_max) rec_held_max = rec_order.size();
    if (rec_order.size() > ST_REC_BURSTS) fail("more than four record bursts accepted");

    if (rec_done_valid) begin
      last_progress = cycle;
      if (rec_order.size() == 0) begin
        fail("rec_done without a burst in flight");
      end else begin
        rec_t rec;
        rec = rec_order.pop_front();
        if (rec_done.ring != rec.req.ring || rec_done.error != rec.error) begin
          fail($sformatf(
               "rec_done ring %0d error %0d, expected ring %0d error %0d",
               rec_done.ring,
               rec_done.error,
               rec.req.ring,
               rec.error
               ));
        end
        recs_done++;
        if (rec.error) recs_failed++;
      end
    end

    if (!rec_req_valid || rec_req_ready) begin
      if (rec_to_send > 0 && rec_queue.size() == 0 && chance(rec_pct)) begin
        make_rec();
        rec_to_send--;
      end
      if (rec_queue.size() > 0 && rec_order.size() < rec_window) begin
        rec_req_valid <= 1'b1;
        rec_req <= rec_queue[0].req;
      end else begin
        rec_req_valid <= 1'b0;
      end
    end
  endtask

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      protocol_step();
      memory_step();
      job_step();
      rec_step();
      if (fin_valid && rec_done_valid) fail("job outcome and rec_done in one cycle");
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        $display("um_st_tb: %0d jobs, %0d record bursts in flight, %0d AW, %0d B waiting",
                 jobs.num(), rec_order.size(), aw_list.size(), b_list.size());
        $fatal(1, "um_st_tb: watchdog, no progress for %0d cycles in phase %s", WATCHDOG_CYCLES,
               phase_name);
      end
    end
  end

  task automatic set_knobs(int unsigned ready_pct, int unsigned latency, int unsigned error_pct);
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    b_latency_max = latency;
    write_error_pct = error_pct;
    rec_error_pct = error_pct;
  endtask

  task automatic begin_phase(string name);
    phase_name = name;
    phase_errors = errors;
    last_progress = cycle;
    $display("um_st_tb: phase %s starts at cycle %0d", name, cycle);
  endtask

  task automatic wait_idle();
    while (jobs_to_send > 0 || rec_to_send > 0 || jobs.num() > 0 || rec_queue.size() > 0
           || rec_order.size() > 0 || b_list.size() > 0 || outstanding > 0) begin
      @(negedge clk_i);
    end
    repeat (8) @(negedge clk_i);
  endtask

  task automatic end_phase();
    wait_idle();
    close_phase($sformatf("%0d jobs and %0d record bursts", jobs_done, recs_done));
  endtask

  // Check every record slot once all bursts are done
  task automatic check_records();
    int unsigned wrong;
    wrong = 0;
    foreach (rec_all[i]) begin
      for (int k = 0; k < int'(rec_all[i].req.count); k++) begin
        logic [AXI_ADDR_W-1:0] addr;
        addr = rec_all[i].req.addr + k * ST_REC_BYTES;
        for (int b = 0; b < ST_REC_BYTES; b++) begin
          if (rec_all[i].error ? mem.exists(
                  addr + b
              ) : (!mem.exists(
                  addr + b
              ) || mem[addr+b] !== rec_all[i].req.records[k][8*b+:8])) begin
            wrong++;
          end
        end
      end
    end
    foreach (rec_gaps[i]) begin
      for (int b = 0; b < ST_REC_BYTES; b++) begin
        if (mem.exists(rec_gaps[i] + b)) wrong++;
      end
    end
    if (wrong != 0) fail($sformatf("%0d record bytes differ from the accepted bursts", wrong));
    $display("um_st_tb: %0d record bursts and %0d gaps checked in memory", rec_all.size(),
             rec_gaps.size());
  endtask

  initial begin
    rst_ni = 1'b1;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    resv_valid = 1'b0;
    resv = '0;
    store_valid = 1'b0;
    store_tag = '0;
    store_v = '0;
    store_l = '0;
    store_p = '0;
    rec_req_valid = 1'b0;
    rec_req = '0;
    cycle = 0;
    last_progress = 0;
    next_job = 0;
    next_out = JOB_BASE;
    next_rec = REC_BASE;
    aw_stall_q = 1'b0;
    w_stall_q = 1'b0;
    split_pct = 20;
    large_only = 1'b0;
    w_beats = 0;
    job_pct = 0;
    rec_pct = 0;
    store_pct = 50;
    rec_window = 1;
    rec_to_send = 0;
    jobs_to_send = 0;
    set_knobs(100, 10, 0);

    // Reset the unit by an edge before the first clock edge
    // The unit starts from a random state, in which the checks of the
    // macro wrapper, which have no reset, could see a read meet a write.
    #1 rst_ni = 1'b0;
    repeat (5) @(negedge clk_i);
    rst_ni = 1'b1;

    begin_phase("one record burst at a time");
    rec_window = 1;
    rec_pct = 100;
    rec_to_send = 60;
    end_phase();

    begin_phase("four record bursts in flight, B out of order");
    set_knobs(100, 60, 0);
    rec_window  = 2 * ST_REC_BURSTS;
    rec_to_send = 300;
    end_phase();
    if (rec_held_max != ST_REC_BURSTS) begin
      fail($sformatf("at most %0d record bursts were accepted at once", rec_held_max));
    end

    begin_phase("output regions at full rate");
    set_knobs(100, 1, 0);
    job_pct = 100;
    store_pct = 100;
    jobs_to_send = 150;
    end_phase();

    begin_phase("large regions back to back");
    large_only = 1'b1;
    split_pct = 0;
    jobs_to_send = 40;
    w_beats = 0;
    end_phase();
    $display("um_st_tb: %0d W beats in %0d cycles", w_beats, w_last - w_first + 1);
    if (100 * w_beats < 95 * (w_last - w_first + 1)) begin
      fail("W leaves more than one cycle in twenty idle while output regions wait");
    end
    large_only = 1'b0;
    split_pct  = 20;

    begin_phase("jobs and records, B out of order");
    set_knobs(70, 80, 0);
    rec_pct = 30;
    rec_to_send = 200;
    job_pct = 40;
    store_pct = 60;
    jobs_to_send = 200;
    end_phase();

    begin_phase("jobs and records with short responses");
    set_knobs(100, 3, 0);
    rec_pct = 100;
    rec_to_send = 300;
    job_pct = 100;
    store_pct = 100;
    jobs_to_send = 300;
    end_phase();

    begin_phase("write and record errors");
    rec_pct   = 30;
    job_pct   = 40;
    store_pct = 60;
    set_knobs(60, 40, 15);
    rec_to_send  = 200;
    jobs_to_send = 200;
    end_phase();

    begin_phase("heavy backpressure");
    set_knobs(15, 120, 5);
    rec_to_send  = 100;
    jobs_to_send = 100;
    end_phase();

    check_records();
    $display(
        "um_st_tb: %0d jobs (%0d split at 4 KB, %0d write errors), %0d record bursts (%0d failed)",
        jobs_done, jobs_split, jobs_failed, recs_done, recs_failed);
    $display("um_st_tb: up to %0d record bursts held, %0d writes outstanding, %0d B out of order",
             rec_held_max, outstanding_max, b_reordered);
    $display("um_st_tb: %0d job B responses right after a record B", b_record_then_job);
    $display("um_st_tb: %0d store steps in the cycle after their reservation", steps_at_once);
    if (steps_at_once == 0) fail("no store step followed its reservation at once");
    if (b_reordered == 0) fail("no B response was reordered");
    if (jobs_failed == 0 || recs_failed == 0) fail("no write error was injected");
    report_phases();
    $finish;
  end

endmodule
