// Job queue unit testbench

module um_jobq_tb;
  import um_pkg::*;

  localparam string TB_NAME = "um_jobq_tb";
  localparam int unsigned RINGS = NUM_RINGS;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned PRINT_LIMIT = 30;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned REC_IN_FLIGHT = 4;

  logic clk_i;
  logic rst_ni;

  // Unit ports
  um_ring_cfg_t    [RINGS-1:0] ring_cfg;
  logic            [RINGS-1:0] ring_start;
  logic            [RINGS-1:0] ring_abort;
  um_ring_status_t [RINGS-1:0] ring_status;
  logic            [RINGS-1:0] ring_aborting;
  logic                        cpl_event_valid;
  um_cpl_event_t               cpl_event;
  logic            [RINGS-1:0] rec_error;
  logic                        desc_req_valid;
  logic                        desc_req_ready;
  um_desc_req_t                desc_req;
  logic                        desc_beat_valid;
  um_desc_beat_t               desc_beat;
  logic                        job_valid;
  logic                        job_ready;
  um_job_t                     job;
  logic                        ld_fin_valid;
  um_job_fin_t                 ld_fin;
  logic                        seq_fin_valid;
  um_job_fin_t                 seq_fin;
  logic                        st_fin_valid;
  um_job_fin_t                 st_fin;
  logic                        rec_req_valid;
  logic                        rec_req_ready;
  um_rec_req_t                 rec_req;
  logic                        rec_done_valid;
  um_rec_done_t                rec_done;

  um_jobq u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ring_cfg_i        (ring_cfg),
    .ring_start_i      (ring_start),
    .ring_abort_i      (ring_abort),
    .ring_status_o     (ring_status),
    .ring_aborting_o   (ring_aborting),
    .cpl_event_valid_o (cpl_event_valid),
    .cpl_event_o       (cpl_event),
    .rec_error_o       (rec_error),
    .desc_req_valid_o  (desc_req_valid),
    .desc_req_ready_i  (desc_req_ready),
    .desc_req_o        (desc_req),
    .desc_beat_valid_i (desc_beat_valid),
    .desc_beat_i       (desc_beat),
    .job_valid_o       (job_valid),
    .job_ready_i       (job_ready),
    .job_o             (job),
    .ld_fin_valid_i    (ld_fin_valid),
    .ld_fin_i          (ld_fin),
    .seq_fin_valid_i   (seq_fin_valid),
    .seq_fin_i         (seq_fin),
    .st_fin_valid_i    (st_fin_valid),
    .st_fin_i          (st_fin),
    .rec_req_valid_o   (rec_req_valid),
    .rec_req_ready_i   (rec_req_ready),
    .rec_req_o         (rec_req),
    .rec_done_valid_i  (rec_done_valid),
    .rec_done_i        (rec_done)
  );

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  // Descriptor bookkeeping, one entry per submission index
  typedef struct {
    um_desc_t   desc;
    um_status_e check_status;
    bit         resolved;
    bit         burst_error;
    bit         dispatched;
    bit         finished;
    bit         recorded;
    um_status_e fin_status;
    um_flags_t  fin_flags;
    um_perm_t   fin_perm;
    um_iter_t   fin_iter;
  } entry_t;

  typedef struct {
    um_desc_beat_t beat;
    longint        ready;
  } pending_beat_t;

  typedef struct {
    int unsigned ring;
    int unsigned index;
    um_job_id_t  job;
    int unsigned port;
    um_status_e  status;
    um_flags_t   flags;
    um_perm_t    perm;
    um_iter_t    iter;
    longint      due;
    bit          converted;
  } flight_t;

  typedef struct {
    int unsigned ring;
    int unsigned count;
    bit          error;
    longint      due;
  } rec_burst_t;

  entry_t        book        [RINGS][int unsigned];
  um_desc_t      sq_mem      [RINGS][int unsigned];
  pending_beat_t beat_queue  [RINGS][$];
  rec_burst_t    rec_queue   [$];
  int unsigned   pass_queue  [RINGS][$];
  flight_t       flight      [$];

  int unsigned submitted   [RINGS];
  int unsigned fetched     [RINGS];
  int unsigned consumed    [RINGS];
  int unsigned recorded    [RINGS];
  int unsigned published   [RINGS];
  int unsigned finalized   [RINGS];
  int unsigned burst_first [RINGS];
  bit          burst_failed [RINGS];
  bit          error_state [RINGS];
  int unsigned error_index [RINGS];
  longint      error_cycle [RINGS];
  bit          aborted     [RINGS];
  bit          enabled     [RINGS];
  bit          hold_cq     [RINGS];
  bit          stop_cq     [RINGS];
  um_ring_idx_t cq_stop    [RINGS];
  bit          hold_head   [RINGS];
  int unsigned head_index  [RINGS];
  int          to_submit   [RINGS];
  int unsigned inject_rec_error [RINGS];
  int unsigned expected_events [RINGS][NUM_STATUS];
  int unsigned seen_events     [RINGS][NUM_STATUS];
  int unsigned status_seen     [NUM_STATUS];
  int unsigned grants          [RINGS];
  int unsigned published_d1 [RINGS];
  int unsigned published_d2 [RINGS];
  int unsigned published_d3 [RINGS];
  int unsigned consumed_d1  [RINGS];
  int unsigned consumed_d2  [RINGS];
  bit          error_d1     [RINGS];
  bit          error_d2     [RINGS];
  bit          error_d3     [RINGS];
  int unsigned index_check_hold;
  bit          cq_stale    [RINGS];
  longint      cq_stale_cycle [RINGS];
  int unsigned room_grants [RINGS];
  int unsigned max_burst   [RINGS];

  // Traffic knobs
  int unsigned desc_ready_pct;
  int unsigned job_ready_pct;
  int unsigned rec_ready_pct;
  int unsigned submit_pct;
  int unsigned consume_pct;
  int unsigned beat_error_pct;
  int unsigned bad_desc_pct;
  int unsigned fin_latency;
  int unsigned rec_latency;
  int unsigned rec_error_delay;
  int unsigned desc_latency;
  int unsigned fin_window;

  `include "um_phase_tb.svh"

  int unsigned records_total;
  int unsigned jobs_total;
  int unsigned rec_errors_injected;
  int unsigned rec_error_pulses;
  int unsigned max_fins_per_cycle;
  int unsigned max_rec_in_flight;
  int unsigned desc_count [RINGS];
  int unsigned desc_total [RINGS];
  int unsigned freed_total [RINGS];
  int unsigned held_seen [RINGS];
  int unsigned quota_d1 [RINGS];
  int unsigned quota_d2 [RINGS];
  int unsigned quota_over_cycles;
  int unsigned quota_lowered;
  int unsigned backlog_lost;
  bit          share_counting;
  int unsigned rec_same_ring_overlap;
  int unsigned rec_out_of_turn;
  int unsigned rec_after_error;
  int unsigned seed;

  // Reference descriptor check, written from the interface rules
  function automatic int unsigned round32(int unsigned bytes);
    return ((bytes + 31) / 32) * 32;
  endfunction

  function automatic um_status_e reference_check(um_desc_t d, um_ring_cfg_t cfg);
    int unsigned n;
    int unsigned in_size;
    int unsigned matrix;
    int unsigned out_size;
    longint      in_end;
    longint      out_end;
    n = d.order;
    if (d.mode > 3 || d.in_fmt == 3) return ST_BAD_MODE;
    if (n < 2 || n > 8) return ST_BAD_ORDER;
    if (d.mode == 2 && (d.iter_cap < 1 || d.iter_cap > 64)) return ST_BAD_ITER_CAP;
    if ((d.in_addr % 32) != 0 || (d.out_addr % 32) != 0) return ST_MISALIGNED;
    in_size = round32(n * n * ((d.in_fmt == 1) ? 8 : 4));
    matrix = round32(n * n * (d.out_fmt ? 8 : 4));
    out_size = (d.mode == 3) ? 3 * matrix : 2 * matrix;
    in_end = longint'(d.in_addr) + longint'(in_size);
    out_end = longint'(d.out_addr) + longint'(out_size);
    if (d.in_addr < cfg.win_base || in_end > longint'(cfg.win_limit)
        || d.out_addr < cfg.win_base || out_end > longint'(cfg.win_limit)) begin
      return ST_WINDOW;
    end
    return ST_OK;
  endfunction

  // Make a descriptor, valid or with one or more faults
  function automatic um_desc_t make_desc(int unsigned r, int unsigned index);
    um_desc_t    d;
    um_ring_cfg_t cfg;
    longint unsigned span;
    cfg = ring_cfg[r];
    d = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    span = (longint'(cfg.win_limit) - longint'(cfg.win_base)) / 32 - 64;
    d.mode = 4'(MODE_QRD);
    d.order = 4'($urandom_range(8, 2));
    d.in_fmt = 2'($urandom_range(2));
    d.iter_cap = 7'($urandom_range(64, 1));
    d.in_addr = cfg.win_base + um_addr_t'(32 * ($urandom % span));
    d.out_addr = cfg.win_base + um_addr_t'(32 * ($urandom % span));
    d.tag = {8'(r), 8'($urandom), 16'(index)};
    if (chance(bad_desc_pct)) begin
      int unsigned faults;
      faults = $urandom_range(3, 1);
      for (int k = 0; k < faults; k++) begin
        unique case ($urandom_range(11))
          0: d.mode = 4'($urandom_range(15, 4));
          1: d.in_fmt = 2'd3;
          2: d.order = ($urandom_range(1)) ? 4'($urandom_range(1)) : 4'($urandom_range(15, 9));
          3: begin
            d.mode = 4'(MODE_EVD);
            d.iter_cap = ($urandom_range(1)) ? 7'd0 : 7'($urandom_range(127, 65));
          end
          4: d.in_addr[4:0] = 5'($urandom_range(31, 1));
          5: d.out_addr[4:0] = 5'($urandom_range(31, 1));
          6: d.in_addr = cfg.win_base - um_addr_t'(32 * $urandom_range(4, 1));
          7: d.in_addr = cfg.win_limit - um_addr_t'(32 * $urandom_range(3, 0)) & ~40'h1f;
          8: d.out_addr = cfg.win_limit - um_addr_t'(32 * $urandom_range(40, 1)) & ~40'h1f;
          9: d.mode = 4'($urandom_range(3, 1));
          10: d.in_addr = '1 & ~40'h1f;
          default: d.iter_cap = 7'($urandom_range(127));
        endcase
      end
    end
    return d;
  endfunction

  // Expected final status of one consumed descriptor
  function automatic um_status_e expected_status(int unsigned r, int unsigned index);
    entry_t e;
    if (!book[r].exists(index)) begin
      fail($sformatf("ring %0d index %0d was never submitted", r, index));
      return ST_OK;
    end
    e = book[r][index];
    if (!e.resolved) begin
      fail($sformatf("ring %0d index %0d completes before its burst ended", r, index));
    end
    if (e.burst_error) return ST_DESC_ERROR;
    if (e.check_status != ST_OK) return e.check_status;
    if (e.dispatched) begin
      if (!e.finished) begin
        fail($sformatf("ring %0d index %0d completes before its outcome", r, index));
      end
      return e.fin_status;
    end
    if (!aborted[r]) begin
      fail($sformatf("ring %0d index %0d completes without dispatch or abort", r, index));
    end
    return ST_ABORTED;
  endfunction

  // Descriptor request
  task automatic take_desc_req();
    int unsigned     r;
    int unsigned     n;
    int unsigned     size;
    int unsigned     slot;
    longint unsigned addr;
    longint          ready;
    r = desc_req.ring;
    n = desc_req.beats;
    size = 1 << ring_cfg[r].sq_log2_size;
    slot = fetched[r] % size;
    addr = longint'(ring_cfg[r].sq_base) + 32 * slot;
    grants[r]++;
    desc_total[r] += n;
    if (share_counting) desc_count[r] += n;
    if (n < 1 || n > DESC_BURST_MAX) fail($sformatf("ring %0d burst of %0d", r, n));
    if (fetched[r] + n > submitted[r]) begin
      fail($sformatf("ring %0d fetches %0d past the doorbell (%0d of %0d)", r, n,
                     fetched[r], submitted[r]));
    end
    if (desc_req.addr != um_addr_t'(addr)) begin
      fail($sformatf("ring %0d fetch address %h, expected %h", r, desc_req.addr, addr));
    end
    if (slot + n > size) fail($sformatf("ring %0d burst crosses the wrap", r));
    if ((addr % 4096) + 32 * n > 4096) fail($sformatf("ring %0d burst crosses 4 KB", r));
    if (error_state[r] && cycle > error_cycle[r] + 8) begin
      fail($sformatf("ring %0d fetches in its error state", r));
    end
    if (n > max_burst[r]) max_burst[r] = n;

    // Every fetched job needs a free completion slot, except for bursts sized just
    // before a stale CQ_CONS reached the unit
    if (cq_stale[r]) begin
      if (cycle > cq_stale_cycle[r] + 8) begin
        fail($sformatf("ring %0d fetches %0d descriptors with a stale CQ_CONS", r, n));
      end
    end else if (16'(fetched[r] + n - ring_cfg[r].cq_cons) > 16'(1 << ring_cfg[r].cq_log2_size)) begin
      fail($sformatf("ring %0d fetches up to index %0d with CQ_CONS %0d and %0d slots", r,
                     fetched[r] + n, ring_cfg[r].cq_cons, 1 << ring_cfg[r].cq_log2_size));
    end else if (16'(fetched[r] + n - ring_cfg[r].cq_cons)
                 == 16'(1 << ring_cfg[r].cq_log2_size)) begin
      room_grants[r]++;
    end
    ready = cycle + 2 + $urandom_range(desc_latency);
    if (beat_queue[r].size() != 0 && beat_queue[r][$].ready >= ready) begin
      ready = beat_queue[r][$].ready + 1;
    end
    for (int unsigned k = 0; k < n; k++) begin
      pending_beat_t b;
      b.beat.ring = um_ring_t'(r);
      b.beat.data = '0;
      b.beat.error = chance(beat_error_pct);
      b.beat.last = (k == n - 1);
      b.ready = ready + k;
      beat_queue[r].push_back(b);
    end
    fetched[r] += n;
  endtask

  // Descriptor beat, accounted when driven
  task automatic send_beat();
    int unsigned   start;
    int unsigned   r;
    int unsigned   size;
    int unsigned   index;
    pending_beat_t b;
    desc_beat_valid <= 1'b0;
    start = $urandom_range(RINGS - 1);
    for (int k = 0; k < RINGS; k++) begin
      r = (start + k) % RINGS;
      if (beat_queue[r].size() != 0 && beat_queue[r][0].ready <= cycle) begin
        b = beat_queue[r].pop_front();
        index = consumed[r];
        size = 1 << ring_cfg[r].sq_log2_size;
        if (b.beat.error) begin
          b.beat.data = {$urandom, $urandom, $urandom, $urandom,
                         $urandom, $urandom, $urandom, $urandom};
        end else begin
          b.beat.data = sq_mem[r][index % size];
          if (sq_mem[r][index % size] != book[r][index].desc) begin
            fail($sformatf("ring %0d slot of index %0d rewritten before its read", r, index));
          end
        end
        desc_beat_valid <= 1'b1;
        desc_beat <= b.beat;
        consumed[r]++;
        if (b.beat.error) burst_failed[r] = 1'b1;
        if (b.beat.last) begin
          for (int unsigned i = burst_first[r]; i <= index; i++) begin
            book[r][i].resolved = 1'b1;
            book[r][i].burst_error = burst_failed[r];
            if (!burst_failed[r] && book[r][i].check_status == ST_OK) begin
              pass_queue[r].push_back(i);
            end
          end
          burst_first[r] = index + 1;
          burst_failed[r] = 1'b0;
        end
        last_progress = cycle;
        break;
      end
    end
  endtask

  // Job handed to the load unit
  task automatic take_job();
    int unsigned r;
    int unsigned index;
    int unsigned pick;
    um_desc_t    d;
    flight_t     f;
    r = job.ring;
    last_progress = cycle;
    if (pass_queue[r].size() == 0) begin
      fail($sformatf("ring %0d dispatches job %0d with no valid descriptor queued", r, job.job));
      return;
    end
    index = pass_queue[r].pop_front();
    d = book[r][index].desc;
    if (job.mode != um_mode_e'(d.mode) || job.order != d.order
        || job.in_fmt != um_in_fmt_e'(d.in_fmt) || job.out_fmt != um_out_fmt_e'(d.out_fmt)
        || job.shift_sel != um_shift_e'(d.shift_sel) || job.iter_cap != d.iter_cap
        || job.block_exp != d.block_exp || job.in_addr != d.in_addr
        || job.out_addr != d.out_addr) begin
      fail($sformatf("ring %0d index %0d dispatched with wrong fields", r, index));
    end
    foreach (flight[i]) begin
      if (flight[i].job == job.job) fail($sformatf("job %0d dispatched twice", job.job));
    end
    book[r][index].dispatched = 1'b1;
    f.ring = r;
    f.index = index;
    f.job = job.job;
    f.converted = 1'b0;
    f.flags = '0;
    f.perm = '0;
    f.iter = '0;
    pick = $urandom_range(99);
    if (pick < 8) begin
      f.port = 0;
      f.status = ST_NONFINITE;
      f.converted = 1'b1;
    end else if (pick < 12) begin
      f.port = 0;
      f.status = ST_READ_ERROR;
      f.converted = 1'b1;
    end else if (pick < 18) begin
      f.port = 2;
      f.status = ST_WRITE_ERROR;
    end else begin
      f.port = 2;
      f.status = ST_OK;
      f.flags = um_flags_t'($urandom_range(63));
      f.perm = um_perm_t'($urandom);
      f.iter = um_iter_t'($urandom);
    end
    f.due = cycle + 1 + $urandom_range(fin_latency);
    flight.push_back(f);
    jobs_total++;
  endtask

  // Outcomes from the load unit, the sequencer and the store unit
  task automatic send_fins();
    int          chosen [3];
    int          ready_list [$];
    int unsigned fins;
    ld_fin_valid <= 1'b0;
    seq_fin_valid <= 1'b0;
    st_fin_valid <= 1'b0;

    // Abort jobs that have not started storing
    foreach (flight[i]) begin
      if (ring_aborting[flight[i].ring] && !flight[i].converted
          && flight[i].due > cycle + 20 && chance(20)) begin
        flight[i].converted = 1'b1;
        flight[i].port = $urandom_range(1);
        flight[i].status = ST_ABORTED;
        flight[i].flags = '0;
        flight[i].perm = '0;
        flight[i].iter = '0;
        flight[i].due = cycle + 1 + $urandom_range(10);
      end
    end

    fins = 0;
    for (int p = 0; p < 3; p++) begin
      chosen[p] = -1;
      ready_list.delete();
      foreach (flight[i]) begin
        if (hold_head[flight[i].ring] && flight[i].index == head_index[flight[i].ring]
            && !ring_aborting[flight[i].ring]) begin
          continue;
        end
        if (flight[i].port == p && flight[i].due <= cycle) ready_list.push_back(i);
      end
      // Hold outcomes back and release them together when a window is set
      if (fin_window != 0 && (cycle % fin_window) >= 4) continue;
      if (ready_list.size() != 0 && chance(80)) begin
        chosen[p] = ready_list[$urandom_range(ready_list.size() - 1)];
      end
    end
    for (int p = 0; p < 3; p++) begin
      um_job_fin_t fin;
      flight_t     f;
      if (chosen[p] < 0) continue;
      f = flight[chosen[p]];
      fin.job = f.job;
      fin.status = f.status;
      fin.flags = f.flags;
      fin.perm = f.perm;
      fin.iterations = f.iter;
      unique case (p)
        0: begin
          ld_fin_valid <= 1'b1;
          ld_fin <= fin;
        end
        1: begin
          seq_fin_valid <= 1'b1;
          seq_fin <= fin;
        end
        default: begin
          st_fin_valid <= 1'b1;
          st_fin <= fin;
        end
      endcase
      book[f.ring][f.index].finished = 1'b1;
      book[f.ring][f.index].fin_status = f.status;
      book[f.ring][f.index].fin_flags = f.flags;
      book[f.ring][f.index].fin_perm = f.perm;
      book[f.ring][f.index].fin_iter = f.iter;
      fins++;
      last_progress = cycle;
    end
    if (fins > max_fins_per_cycle) max_fins_per_cycle = fins;

    // Remove the finished jobs, highest position first
    for (int p = 0; p < 3; p++) begin
      int top;
      int top_port;
      top = -1;
      top_port = -1;
      for (int q = 0; q < 3; q++) begin
        if (chosen[q] > top) begin
          top = chosen[q];
          top_port = q;
        end
      end
      if (top < 0) break;
      flight.delete(top);
      chosen[top_port] = -1;
    end
  endtask

  // Record burst
  task automatic take_rec_req();
    int unsigned     r;
    int unsigned     n;
    int unsigned     size;
    int unsigned     slot;
    longint unsigned addr;
    rec_burst_t      burst;
    r = rec_req.ring;
    n = rec_req.count;
    size = 1 << ring_cfg[r].cq_log2_size;
    slot = recorded[r] % size;
    addr = longint'(ring_cfg[r].cq_base) + 16 * slot;
    last_progress = cycle;
    if (n < 1 || n > REC_BURST_MAX) fail($sformatf("ring %0d record burst of %0d", r, n));
    if (rec_req.addr != um_addr_t'(addr)) begin
      fail($sformatf("ring %0d record address %h, expected %h", r, rec_req.addr, addr));
    end
    if (slot + n > size) fail($sformatf("ring %0d record burst crosses the wrap", r));
    if ((addr % 4096) + 16 * n > 4096) fail($sformatf("ring %0d record burst crosses 4 KB", r));
    // A burst assembled just before a stale CQ_CONS reached the unit may still come
    if (cq_stale[r]) begin
      if (cycle > cq_stale_cycle[r] + 16) begin
        fail($sformatf("ring %0d record burst with a stale CQ_CONS", r));
      end
    end else if (16'(recorded[r] + n - ring_cfg[r].cq_cons) > size) begin
      fail($sformatf("ring %0d record burst overruns the completion ring", r));
    end
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned index;
      um_record_t  rec;
      um_status_e  want;
      entry_t      e;
      index = recorded[r] + k;
      rec = rec_req.records[k];
      if (index >= consumed[r]) begin
        fail($sformatf("ring %0d record %0d before its descriptor was consumed", r, index));
        continue;
      end
      want = expected_status(r, index);
      e = book[r][index];
      if (rec.index != 16'(index)) begin
        fail($sformatf("ring %0d record %0d carries index %0d", r, index, rec.index));
      end
      if (rec.status != want) begin
        fail($sformatf("ring %0d record %0d status %0d, expected %0d", r, index, rec.status,
                       want));
      end
      if (rec.tag != ((want == ST_DESC_ERROR) ? 32'd0 : e.desc.tag)) begin
        fail($sformatf("ring %0d record %0d tag %h", r, index, rec.tag));
      end
      if (want == ST_OK) begin
        if (rec.flags != e.fin_flags || rec.perm != e.fin_perm || rec.iterations != e.fin_iter) begin
          fail($sformatf("ring %0d record %0d outcome fields differ", r, index));
        end
      end else if (rec.flags != '0 || rec.perm != '0 || rec.iterations != '0) begin
        fail($sformatf("ring %0d record %0d of a failed job has outcome fields", r, index));
      end
      if (rec.reserved != '0) fail($sformatf("ring %0d record %0d reserved bits", r, index));
      if (e.recorded) fail($sformatf("ring %0d record %0d written twice", r, index));
      book[r][index].recorded = 1'b1;
      status_seen[want]++;
    end
    recorded[r] += n;
    records_total += n;
    burst.ring = r;
    burst.count = n;
    burst.error = 1'b0;
    burst.due = cycle + 2 + $urandom_range(rec_latency);
    if (inject_rec_error[r] != 0) begin
      burst.error = 1'b1;
      burst.due += rec_error_delay;
      inject_rec_error[r]--;
    end
    if (rec_queue.size() >= REC_IN_FLIGHT) begin
      fail($sformatf("record burst accepted with %0d in flight", rec_queue.size()));
    end
    for (int i = 0; i < rec_queue.size(); i++) begin
      if (rec_queue[i].ring == r) begin
        rec_same_ring_overlap++;
        break;
      end
    end
    rec_queue.push_back(burst);
    if (rec_queue.size() > max_rec_in_flight) max_rec_in_flight = rec_queue.size();
  endtask

  // Count record bursts of a ring accepted and not yet done
  function automatic int unsigned rec_open(int unsigned r);
    int unsigned count;
    count = 0;
    foreach (rec_queue[i]) if (rec_queue[i].ring == r) count++;
    return count;
  endfunction

  // Hold a failed burst until the collector takes its second record of the same ring,
  // so that the failure arrives within that collection. A full queue releases it,
  // because the collector waits for room before it starts.
  bit          fail_on_take;
  int unsigned abandons;

  function automatic bit hold_failure();
    return fail_on_take && rec_queue[0].error && rec_queue.size() < REC_IN_FLIGHT
           && !(u_dut.u_rec.take && u_dut.u_rec.cur_q == um_ring_t'(rec_queue[0].ring)
                && u_dut.u_rec.taken_q != '0);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && u_dut.u_rec.abandon) abandons++;
  end

  // Report record bursts in acceptance order. Each burst draws its own write latency,
  // so a later burst may finish first and then waits for the earlier ones.
  task automatic send_rec_done();
    int unsigned r;
    rec_burst_t  burst;
    rec_done_valid <= 1'b0;
    if (rec_queue.size() != 0 && rec_queue[0].due <= cycle && !hold_failure()) begin
      for (int i = 1; i < rec_queue.size(); i++) begin
        if (rec_queue[i].due < rec_queue[0].due) begin
          rec_out_of_turn++;
          break;
        end
      end
      burst = rec_queue.pop_front();
      r = burst.ring;
      rec_done_valid <= 1'b1;
      rec_done.ring <= um_ring_t'(r);
      rec_done.error <= burst.error;
      if (burst.error) begin
        rec_errors_injected++;
        if (!error_state[r]) begin
          error_state[r] = 1'b1;
          error_index[r] = published[r];
          error_cycle[r] = cycle;
          to_submit[r] = 0;
        end
      end else if (!error_state[r]) begin
        published[r] += burst.count;
      end else begin
        rec_after_error++;
      end
      last_progress = cycle;
    end
  endtask

  // Software side: doorbells and consumed records
  task automatic software();
    for (int unsigned r = 0; r < RINGS; r++) begin
      int unsigned size;
      size = 1 << ring_cfg[r].sq_log2_size;
      if (enabled[r] && to_submit[r] > 0 && chance(submit_pct)
          && 16'(submitted[r] - ring_status[r].sq_cons) < size) begin
        entry_t e;
        e.resolved = 1'b0;
        e.burst_error = 1'b0;
        e.dispatched = 1'b0;
        e.finished = 1'b0;
        e.recorded = 1'b0;
        e.fin_status = ST_OK;
        e.fin_flags = '0;
        e.fin_perm = '0;
        e.fin_iter = '0;
        e.desc = make_desc(r, submitted[r]);
        e.check_status = reference_check(e.desc, ring_cfg[r]);
        book[r][submitted[r]] = e;
        sq_mem[r][submitted[r] % size] = e.desc;
        submitted[r]++;
        to_submit[r]--;
        ring_cfg[r].sq_prod <= 16'(submitted[r]);
      end
      if (!hold_cq[r] && chance(consume_pct)) begin
        um_ring_idx_t next;
        next = ring_status[r].cq_prod;
        if (stop_cq[r]
            && 16'(next - ring_cfg[r].cq_cons) > 16'(cq_stop[r] - ring_cfg[r].cq_cons)) begin
          next = cq_stop[r];
        end
        ring_cfg[r].cq_cons <= next;
      end
    end
  endtask

  // Clocked model of the neighbours
  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      if (desc_req_valid || job_valid || rec_req_valid || cpl_event_valid) begin
        fail("valid output high during reset");
      end
      desc_req_ready <= 1'b0;
      desc_beat_valid <= 1'b0;
      job_ready <= 1'b0;
      ld_fin_valid <= 1'b0;
      seq_fin_valid <= 1'b0;
      st_fin_valid <= 1'b0;
      rec_req_ready <= 1'b0;
      rec_done_valid <= 1'b0;
    end else begin
      // Compare published indices with the model three cycles behind it, and consumed
      // indices two cycles behind it, because the unit registers each burst report
      if (index_check_hold != 0) begin
        index_check_hold--;
      end else begin
        for (int r = 0; r < RINGS; r++) begin
          check_index(r, "cq_prod", ring_status[r].cq_prod, 16'(published_d3[r]), "model");
          check_index(r, "sq_cons", ring_status[r].sq_cons, 16'(consumed_d2[r]), "model");
          if (ring_status[r].error != error_d3[r]) begin
            fail($sformatf("ring %0d error flag %0d, model %0d", r, ring_status[r].error,
                           error_d3[r]));
          end
        end
      end

      // A ring that reads as idle must have no job, read or record write left
      for (int r = 0; r < RINGS; r++) begin
        if (!ring_status[r].busy && (beat_queue[r].size() != 0 || rec_open(r) != 0
                                     || ring_jobs_in_flight(r) != 0)) begin
          fail($sformatf("ring %0d reads as idle with work left", r));
        end
      end

      if (desc_req_valid && desc_req_ready) take_desc_req();
      if (job_valid && job_ready) take_job();
      if (rec_req_valid && rec_req_ready) take_rec_req();
      if (cpl_event_valid) begin
        seen_events[cpl_event.ring][cpl_event.status]++;
        freed_total[cpl_event.ring]++;
        last_progress = cycle;
      end
      for (int r = 0; r < RINGS; r++) begin
        if (rec_error[r]) rec_error_pulses++;
      end

      // Check quotas on the entries seen at the ports, against the quota that the
      // unit uses, written two cycles before
      begin
        int unsigned sum;
        sum = 0;
        for (int r = 0; r < RINGS; r++) begin
          int unsigned held;
          held = tb_held(r);
          sum += held;
          if (quota_d2[r] != 0 && held > quota_d2[r]) begin
            quota_over_cycles++;
            if (held > held_seen[r]) begin
              fail($sformatf("ring %0d rises to %0d entries over its quota %0d", r, held,
                             quota_d2[r]));
            end
          end
          held_seen[r] = held;
          quota_d2[r] = quota_d1[r];
          quota_d1[r] = ring_cfg[r].quota;
        end
        if (sum > JOB_ENTRIES) fail($sformatf("%0d entries held in all", sum));
      end

      desc_req_ready <= chance(desc_ready_pct);
      send_beat();
      job_ready <= chance(job_ready_pct);
      send_fins();
      rec_req_ready <= chance(rec_ready_pct) && (rec_queue.size() < REC_IN_FLIGHT);
      send_rec_done();
      software();
    end
    published_d3 = published_d2;
    published_d2 = published_d1;
    published_d1 = published;
    consumed_d2 = consumed_d1;
    consumed_d1 = consumed;
    error_d3 = error_d2;
    error_d2 = error_d1;
    error_d1 = error_state;
  end

  // Abort falls only when nothing of the ring is left
  logic [RINGS-1:0] aborting_seen;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aborting_seen <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (aborting_seen[r] && !ring_aborting[r]) begin
          int open_jobs;
          open_jobs = 0;
          foreach (flight[i]) if (flight[i].ring == r) open_jobs++;
          if (open_jobs != 0 || beat_queue[r].size() != 0 || rec_open(r) != 0) begin
            fail($sformatf("ring %0d ends its abort with %0d jobs, %0d beats, %0d bursts open",
                           r, open_jobs, beat_queue[r].size(), rec_open(r)));
          end
          if (fetched[r] != consumed[r]) fail($sformatf("ring %0d ends its abort mid-fetch", r));
        end
      end
      aborting_seen <= ring_aborting;
    end
  end

  // Phase helpers
  task automatic clear_ring_model(int unsigned r);
    book[r].delete();
    sq_mem[r].delete();
    beat_queue[r].delete();
    for (int i = rec_queue.size() - 1; i >= 0; i--) begin
      if (rec_queue[i].ring == r) rec_queue.delete(i);
    end
    pass_queue[r].delete();
    submitted[r] = 0;
    desc_total[r] = 0;
    freed_total[r] = 0;
    held_seen[r] = 0;
    fetched[r] = 0;
    consumed[r] = 0;
    recorded[r] = 0;
    published[r] = 0;
    finalized[r] = 0;
    burst_first[r] = 0;
    burst_failed[r] = 1'b0;
    error_state[r] = 1'b0;
    error_index[r] = 0;
    aborted[r] = 1'b0;
    to_submit[r] = 0;
    inject_rec_error[r] = 0;
    cq_stale[r] = 1'b0;
    room_grants[r] = 0;
    max_burst[r] = 0;
  endtask

  task automatic configure_ring(int unsigned r, int unsigned sq_log2, int unsigned cq_log2,
                                longint unsigned sq_base, longint unsigned cq_base,
                                int unsigned weight, int unsigned quota);
    ring_cfg[r].sq_base = um_addr_t'(sq_base);
    ring_cfg[r].sq_log2_size = 4'(sq_log2);
    ring_cfg[r].cq_base = um_addr_t'(cq_base);
    ring_cfg[r].cq_log2_size = 4'(cq_log2);
    ring_cfg[r].weight = 4'(weight);
    ring_cfg[r].quota = 8'(quota);
  endtask

  // Configure ring r with its queues r MiB above the given bases, and start it
  task automatic start_spaced(int unsigned r, int unsigned sq_log2, int unsigned cq_log2,
                              longint unsigned sq_base, longint unsigned cq_base,
                              int unsigned weight, int unsigned quota);
    configure_ring(r, sq_log2, cq_log2, sq_base + 'h10_0000 * r, cq_base + 'h10_0000 * r, weight,
                   quota);
    start_ring(r);
  endtask

  task automatic set_windows();
    ring_cfg[0].win_base = 40'h01_0000_0000;
    ring_cfg[0].win_limit = 40'h01_0004_0000;
    ring_cfg[1].win_base = 40'h02_0000_0000;
    ring_cfg[1].win_limit = 40'h02_0001_0000;
    ring_cfg[2].win_base = 40'h03_0000_1000;
    ring_cfg[2].win_limit = 40'h03_0002_0000;
    // Window at the top of the address space, so a range past 2^40 must fail
    ring_cfg[3].win_base = 40'hff_fff0_0000;
    ring_cfg[3].win_limit = 40'hff_ffff_ffff;
  endtask

  // Count the expected outcomes of a ring and compare its state
  task automatic check_ring(int unsigned r);
    for (int unsigned i = finalized[r]; i < consumed[r]; i++) begin
      um_status_e want;
      want = expected_status(r, i);
      expected_events[r][want]++;
      if (!error_state[r] && !book[r][i].recorded) begin
        fail($sformatf("ring %0d index %0d has no record", r, i));
      end
    end
    finalized[r] = consumed[r];
    for (int s = 0; s < NUM_STATUS; s++) begin
      if (expected_events[r][s] != seen_events[r][s]) begin
        fail($sformatf("ring %0d status %0d: %0d completion events, expected %0d", r, s,
                       seen_events[r][s], expected_events[r][s]));
      end
    end
    check_index(r, "sq_cons", ring_status[r].sq_cons, 16'(consumed[r]), "expected");
    check_index(r, "cq_prod", ring_status[r].cq_prod, 16'(published[r]), "expected");
    if (ring_status[r].error != error_state[r]) fail($sformatf("ring %0d error flag", r));
    if (error_state[r] && ring_status[r].error_index != 16'(error_index[r])) begin
      fail($sformatf("ring %0d error index %0d, expected %0d", r,
                     ring_status[r].error_index, error_index[r]));
    end
    if (!error_state[r] && recorded[r] != consumed[r]) begin
      fail($sformatf("ring %0d recorded %0d of %0d", r, recorded[r], consumed[r]));
    end
  endtask

  function automatic int ring_jobs_in_flight(int unsigned r);
    int count;
    count = 0;
    foreach (flight[i]) if (flight[i].ring == r) count++;
    return count;
  endfunction

  function automatic bit ring_idle(int unsigned r);
    int open_jobs;
    open_jobs = 0;
    foreach (flight[i]) if (flight[i].ring == r) open_jobs++;
    return !ring_status[r].busy && !ring_aborting[r] && beat_queue[r].size() == 0
           && rec_open(r) == 0 && open_jobs == 0
           && (to_submit[r] == 0 || !enabled[r] || error_state[r])
           && (fetched[r] == submitted[r] || !enabled[r] || error_state[r]);
  endfunction

  task automatic wait_idle(bit [RINGS-1:0] rings);
    int unsigned quiet;
    quiet = 0;
    while (quiet < IDLE_CYCLES) begin
      bit all_idle;
      @(negedge clk_i);
      all_idle = 1'b1;
      for (int r = 0; r < RINGS; r++) begin
        if (rings[r] && !ring_idle(r)) all_idle = 1'b0;
      end
      quiet = all_idle ? quiet + 1 : 0;
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        for (int r = 0; r < RINGS; r++) begin
          $display("um_jobq_tb: ring %0d busy %0d aborting %0d sub %0d fetched %0d cons %0d rec %0d pub %0d",
                   r, ring_status[r].busy, ring_aborting[r], submitted[r], fetched[r],
                   consumed[r], recorded[r], published[r]);
        end
        $fatal(1, "um_jobq_tb: watchdog, no progress for %0d cycles in phase %s",
               WATCHDOG_CYCLES, phase_name);
      end
    end
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(negedge clk_i);
  endtask

  task automatic start_ring(int unsigned r);
    @(negedge clk_i);
    clear_ring_model(r);
    ring_cfg[r].sq_prod = '0;
    ring_cfg[r].cq_cons = '0;
    ring_cfg[r].enable = 1'b1;
    enabled[r] = 1'b1;
    ring_start[r] = 1'b1;
    index_check_hold = 4;
    @(negedge clk_i);
    ring_start[r] = 1'b0;
  endtask

  // Hold back the outcome of the oldest job of a ring in flight until the ring aborts
  task automatic hold_ring_head(int unsigned r);
    bit found;
    found = 1'b0;
    while (!found) begin
      foreach (flight[i]) begin
        if (flight[i].ring == r && (!found || flight[i].index < head_index[r])) begin
          head_index[r] = flight[i].index;
          found = 1'b1;
        end
      end
      if (!found) wait_cycles(1);
    end
    hold_head[r] = 1'b1;
  endtask

  task automatic abort_ring(int unsigned r);
    @(negedge clk_i);
    ring_abort[r] = 1'b1;
    ring_cfg[r].enable = 1'b0;
    enabled[r] = 1'b0;
    aborted[r] = 1'b1;
    @(negedge clk_i);
    ring_abort[r] = 1'b0;
  endtask

  task automatic begin_phase(string name);
    phase_name = name;
    phase_errors = errors;
    $display("um_jobq_tb: phase %s starts at cycle %0d", name, cycle);
  endtask

  task automatic end_phase();
    for (int r = 0; r < RINGS; r++) check_ring(r);
    close_phase($sformatf("%0d jobs, %0d records", jobs_total, records_total));
  endtask

  // Compare an index register of a ring with the count of the bench
  function automatic void check_index(int unsigned r, string name, logic [15:0] seen,
                                      logic [15:0] count, string source);
    if (seen != count) fail($sformatf("ring %0d %s %0d, %s %0d", r, name, seen, source, count));
  endfunction

  // Submit and consume every ring in full, at the given pressure
  task automatic full_traffic(int unsigned pressure);
    set_knobs(pressure);
    submit_pct = 100;
    consume_pct = 100;
  endtask

  task automatic set_knobs(int unsigned pressure);
    desc_ready_pct = 100 - pressure / 2;
    job_ready_pct = 100 - pressure;
    rec_ready_pct = 100 - pressure;
    submit_pct = 60;
    consume_pct = 40;
    beat_error_pct = 0;
    bad_desc_pct = 25;
    fin_latency = 150;
    rec_latency = 60;
    desc_latency = 30;
    rec_error_delay = 0;
    fin_window = 0;
  endtask

  task automatic submit_all(int unsigned count);
    for (int r = 0; r < RINGS; r++) begin
      if (enabled[r]) to_submit[r] += count;
    end
  endtask

  // Reset for some cycles, or with no cycles for 3 ns inside a low phase of the clock
  task automatic reset_unit(int unsigned cycles);
    @(negedge clk_i);
    if (cycles == 0) #1;
    rst_ni = 1'b0;
    flight.delete();
    for (int r = 0; r < RINGS; r++) begin
      clear_ring_model(r);
      enabled[r] = 1'b0;
      hold_cq[r] = 1'b0;
      stop_cq[r] = 1'b0;
      hold_head[r] = 1'b0;
      for (int s = 0; s < NUM_STATUS; s++) begin
        expected_events[r][s] = 0;
        seen_events[r][s] = 0;
      end
      ring_cfg[r].enable = 1'b0;
      ring_cfg[r].sq_prod = '0;
      ring_cfg[r].cq_cons = '0;
    end
    ring_start = '0;
    ring_abort = '0;
    index_check_hold = cycles + 4;
    if (cycles == 0) #3;
    wait_cycles(cycles);
    rst_ni = 1'b1;
  endtask

  // Start four backlogged rings with weights 1 to 4 and no quota
  task automatic start_backlog();
    full_traffic(0);
    bad_desc_pct = 0;
    fin_latency = 20;
    rec_latency = 4;
    desc_latency = 2;
    for (int r = 0; r < RINGS; r++) begin
      start_spaced(r, 7, 7, 40'h00_4000_0000, 40'h00_5000_0000, r + 1, 0);
    end
    submit_all(100000);
  endtask

  // Count fetched descriptors over a window and compare them with the weight shares
  task automatic measure_shares(int unsigned warm, int unsigned length);
    int unsigned total;
    int unsigned weight_sum;
    wait_cycles(warm);
    for (int r = 0; r < RINGS; r++) desc_count[r] = 0;
    share_counting = 1'b1;
    for (int unsigned c = 0; c < length; c++) begin
      @(negedge clk_i);
      for (int r = 0; r < RINGS; r++) begin
        if (16'(submitted[r] - fetched[r]) < 16'(DESC_BURST_MAX)) backlog_lost++;
      end
    end
    share_counting = 1'b0;
    total = 0;
    weight_sum = 0;
    for (int r = 0; r < RINGS; r++) begin
      total += desc_count[r];
      weight_sum += ring_cfg[r].weight;
    end
    for (int r = 0; r < RINGS; r++) begin
      real expected;
      real bound;
      expected = real'(total) * ring_cfg[r].weight / weight_sum;
      bound = 16.0 * ring_cfg[r].weight + 112.0;
      $display("um_jobq_tb: ring %0d weight %0d fetched %0d descriptors, share %.3f, expected %.1f +- %.0f",
               r, ring_cfg[r].weight, desc_count[r], real'(desc_count[r]) / total, expected,
               bound);
      if (real'(desc_count[r]) > expected + bound || real'(desc_count[r]) < expected - bound) begin
        fail($sformatf("ring %0d fetched %0d descriptors, weight share %.1f", r, desc_count[r],
                       expected));
      end
    end
    if (total < 1000) fail($sformatf("only %0d descriptors in the share window", total));
    if (backlog_lost != 0) begin
      $display("um_jobq_tb: %0d ring-cycles with fewer than 8 descriptors waiting", backlog_lost);
    end
    for (int r = 0; r < RINGS; r++) to_submit[r] = 0;
    wait_idle('1);
    backlog_lost = 0;
  endtask

  // Write quotas at random under traffic, lowering some below the entries held
  task automatic quota_writes();
    int unsigned quota [RINGS];
    full_traffic(20);
    fin_latency = 300;
    fin_window = 32;
    for (int r = 0; r < RINGS; r++) begin
      start_spaced(r, 6, 6, 40'h00_6000_0000, 40'h00_7000_0000, 1 + r % 2, (r % 2 == 0) ? 24 : 0);
      quota[r] = ring_cfg[r].quota;
    end
    quota_over_cycles = 0;
    quota_lowered = 0;
    submit_all(100000);
    for (int step = 0; step < 60; step++) begin
      int unsigned r;
      int unsigned value;
      int unsigned others;
      wait_cycles(60 + $urandom_range(120));
      r = $urandom_range(RINGS - 1);
      others = 0;
      for (int k = 0; k < RINGS; k++) if (k != r) others += quota[k];
      unique case ($urandom_range(3))
        0: value = 0;
        1: value = 1 + $urandom_range(3);
        2: value = (tb_held(r) > 2) ? tb_held(r) / 2 : 1;
        default: value = 8 + $urandom_range(40);
      endcase
      // Keep the sum within the table, as the register file does
      if (others + value > JOB_ENTRIES) value = JOB_ENTRIES - others;
      if (value != 0 && value < tb_held(r)) quota_lowered++;
      @(negedge clk_i);
      quota[r] = value;
      ring_cfg[r].quota = 8'(value);
    end
    for (int r = 0; r < RINGS; r++) to_submit[r] = 0;
    wait_idle('1);
    $display("um_jobq_tb: %0d quotas lowered below the entries held, %0d ring-cycles above a quota",
             quota_lowered, quota_over_cycles);
    if (quota_lowered == 0 || quota_over_cycles == 0) begin
      fail("no quota was lowered below the entries of its ring");
    end
    for (int r = 0; r < RINGS; r++) ring_cfg[r].quota = '0;
  endtask

  // Send records fast against a slow store unit, and fail one burst of ring 1
  task automatic record_bursts();
    full_traffic(0);
    bad_desc_pct = 10;
    fin_latency = 10;
    rec_latency = 100;
    max_rec_in_flight = 0;
    rec_same_ring_overlap = 0;
    rec_out_of_turn = 0;
    rec_after_error = 0;
    for (int r = 0; r < RINGS; r++) begin
      start_spaced(r, 6, 6, 40'h00_8000_0000, 40'h00_9000_0fa0, 1, 0);
    end
    submit_all(100000);
    wait_cycles(1500);

    // Leave ring 1 alone, so that its bursts queue behind the failed one
    for (int r = 0; r < RINGS; r++) if (r != 1) to_submit[r] = 0;
    wait_idle(4'b1101);
    rec_error_delay = 150;
    inject_rec_error[1] = 1;
    while (!error_state[1] && cycle - last_progress < WATCHDOG_CYCLES) @(negedge clk_i);
    to_submit[1] = 0;
    wait_idle('1);
    $display("um_jobq_tb: up to %0d record bursts in flight, %0d behind one of their ring, %0d done out of turn, %0d after a failure",
             max_rec_in_flight, rec_same_ring_overlap, rec_out_of_turn, rec_after_error);
    if (max_rec_in_flight < REC_IN_FLIGHT) fail("never four record bursts in flight");
    if (rec_same_ring_overlap == 0) fail("never two record bursts of one ring in flight");
    if (rec_out_of_turn == 0) fail("no record burst finished out of turn");
    if (rec_after_error == 0) fail("no burst in flight behind a failed one");
    if (!error_state[1]) fail("ring 1 did not enter its error state");
    check_ring(1);
    start_ring(1);
    for (int r = 0; r < RINGS; r++) if (r != 1) check_ring(r);
  endtask

  // Fail a record burst of ring 1 while the collector takes records of ring 1
  task automatic failure_in_collection();
    full_traffic(0);
    bad_desc_pct = 0;
    fin_latency = 20;
    fin_window = 32;
    rec_latency = 10;
    abandons = 0;
    to_submit[1] = 300;
    wait_cycles(600);
    fail_on_take = 1'b1;
    inject_rec_error[1] = 1;
    while (!error_state[1] && cycle - last_progress < WATCHDOG_CYCLES) @(negedge clk_i);
    fail_on_take = 1'b0;
    to_submit[1] = 0;
    wait_idle('1);
    $display("um_jobq_tb: %0d collections met a failed record burst", abandons);
    if (abandons == 0) fail("no collection met a failed record burst of its ring");
    if (!error_state[1]) fail("ring 1 did not enter its error state");
    check_ring(1);
    start_ring(1);
  endtask

  // Wait until a ring with descriptors left has filled its completion ring and ended
  // every job
  task automatic wait_room_idle(int unsigned r);
    int unsigned quiet;
    longint      start;
    quiet = 0;
    start = cycle;
    while (quiet < IDLE_CYCLES) begin
      @(negedge clk_i);
      if (!ring_status[r].busy && ring_jobs_in_flight(r) == 0 && rec_open(r) == 0
          && beat_queue[r].size() == 0
          && 16'(published[r] - ring_cfg[r].cq_cons) == 16'(1 << ring_cfg[r].cq_log2_size)) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (cycle - start > WATCHDOG_CYCLES) begin
        $fatal(1, "um_jobq_tb: ring %0d never came to rest with a full completion ring", r);
      end
    end
  endtask

  // Stop consuming ring 0 while the other rings run, every quota 0
  task automatic full_ring_shared();
    set_knobs(20);
    submit_pct = 100;
    fin_latency = 200;

    // Stop the consumer before the start, so that no old CQ_PROD is written back
    hold_cq[0] = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      start_spaced(r, 7, (r == 0) ? 4 : 7, 40'h00_a000_0000, 40'h00_b000_0000, 1, 0);
    end
    submit_all(400);
    wait_idle(4'b1110);
    wait_room_idle(0);
    $display("um_jobq_tb: ring 0 stops with %0d of %0d records unconsumed and %0d entries, %0d bursts filled its room",
             16'(published[0] - ring_cfg[0].cq_cons), 1 << ring_cfg[0].cq_log2_size, tb_held(0),
             room_grants[0]);
    if (tb_held(0) != 0) fail($sformatf("ring 0 holds %0d entries with a full completion ring",
                                        tb_held(0)));
    if (16'(published[0] - ring_cfg[0].cq_cons) != 16'(1 << ring_cfg[0].cq_log2_size)) begin
      fail("ring 0 completion ring did not fill");
    end
    if (to_submit[0] == 0) fail("ring 0 ran out of descriptors before its completion ring filled");
    for (int r = 1; r < RINGS; r++) begin
      if (to_submit[r] != 0 || fetched[r] != submitted[r]) begin
        fail($sformatf("ring %0d stalled behind ring 0", r));
      end
    end
    hold_cq[0] = 1'b0;
    wait_idle('1);
  endtask

  // Write an old CQ_CONS on ring 1 while the others run, then repair it
  task automatic stale_cq_cons();
    int unsigned grants_before;
    set_knobs(20);
    submit_pct = 100;
    fin_latency = 100;
    for (int r = 0; r < RINGS; r++) begin
      start_spaced(r, 7, 6, 40'h00_c000_0000, 40'h00_d000_0000, 1, 0);
    end
    submit_all(100000);
    wait_cycles(800);
    @(negedge clk_i);
    hold_cq[1] = 1'b1;
    ring_cfg[1].cq_cons = ring_status[1].cq_prod + 16'h0100;
    cq_stale[1] = 1'b1;
    cq_stale_cycle[1] = cycle;
    grants_before = grants[1];
    wait_cycles(3000);
    $display("um_jobq_tb: ring 1 took %0d bursts after the stale CQ_CONS, %0d jobs in flight, others fetched %0d %0d %0d",
             grants[1] - grants_before, 16'(fetched[1] - published[1]), fetched[0], fetched[2],
             fetched[3]);
    for (int r = 0; r < RINGS; r++) if (r != 1) to_submit[r] = 0;
    wait_idle(4'b1101);
    @(negedge clk_i);
    cq_stale[1] = 1'b0;
    ring_cfg[1].cq_cons = ring_status[1].cq_prod;
    hold_cq[1] = 1'b0;
    to_submit[1] = 0;
    wait_idle('1);
  endtask

  // Rings of 2 and 4 records against bursts of up to eight descriptors
  task automatic small_completion_rings();
    set_knobs(10);
    submit_pct = 100;
    fin_latency = 40;
    rec_latency = 10;
    configure_ring(0, 5, 1, 40'h00_e000_0000, 40'h00_e800_0000, 1, 0);
    configure_ring(1, 5, 2, 40'h00_e100_0000, 40'h00_e900_0000, 2, 0);
    configure_ring(2, 5, 5, 40'h00_e200_0000, 40'h00_ea00_0000, 1, 0);
    configure_ring(3, 5, 1, 40'h00_e300_0000, 40'h00_eb00_0000, 1, 4);
    for (int r = 0; r < RINGS; r++) start_ring(r);
    submit_all(150);
    wait_idle('1);
    $display("um_jobq_tb: largest bursts %0d %0d %0d %0d with completion rings of 2, 4, 32 and 2",
             max_burst[0], max_burst[1], max_burst[2], max_burst[3]);
    if (max_burst[0] > 2 || max_burst[1] > 4 || max_burst[3] > 2) fail("burst beyond the room");
    if (max_burst[2] < 8) fail("ring 2 never fetched a full burst");
  endtask

  // Disable ring 0 and abort ring 1 while both wait for completion-ring room
  task automatic leave_while_waiting();
    longint start;
    set_knobs(20);
    submit_pct = 100;
    fin_latency = 150;
    hold_cq[0] = 1'b1;
    hold_cq[1] = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      start_spaced(r, 7, (r < 2) ? 3 : 7, 40'h00_f000_0000, 40'h00_f800_0000, 1, 0);
    end
    submit_all(300);
    start = cycle;
    while (16'(fetched[0] - ring_cfg[0].cq_cons) != 16'd8
           || 16'(fetched[1] - ring_cfg[1].cq_cons) != 16'd8) begin
      @(negedge clk_i);
      if (cycle - start > WATCHDOG_CYCLES) begin
        $fatal(1, "um_jobq_tb: rings 0 and 1 never filled their completion rings (%0d %0d %0d %0d %0d %0d)",
               fetched[0], ring_cfg[0].cq_cons, submitted[0], fetched[1], ring_cfg[1].cq_cons,
               submitted[1]);
      end
    end
    wait_cycles($urandom_range(200));
    abort_ring(1);
    @(negedge clk_i);
    ring_cfg[0].enable = 1'b0;
    enabled[0] = 1'b0;
    start = cycle;
    wait_idle('1);
    $display("um_jobq_tb: rings 0 and 1 idle %0d cycles after disable and abort, %0d and %0d records unconsumed",
             cycle - start, 16'(published[0] - ring_cfg[0].cq_cons),
             16'(published[1] - ring_cfg[1].cq_cons));
    for (int r = 0; r < 2; r++) begin
      if (tb_held(r) != 0) fail($sformatf("ring %0d still holds %0d entries", r, tb_held(r)));
      if (ring_aborting[r]) fail($sformatf("ring %0d still aborting", r));
    end
    hold_cq[0] = 1'b0;
    hold_cq[1] = 1'b0;
    wait_idle('1);
  endtask

  // Run ring 0 past the 16-bit index wrap with CQ_CONS held just below it. The ring
  // must then fill its completion ring across the wrap, within WRAP_BOUND cycles.
  localparam int unsigned WRAP_JOBS = 65600;
  localparam int unsigned WRAP_HOLD = 'hfff0;
  localparam int unsigned WRAP_BOUND = 2000;

  task automatic index_wrap();
    int unsigned size;
    int unsigned target;
    int unsigned quiet;
    longint      start;
    longint      held;
    full_traffic(0);
    bad_desc_pct = 5;
    fin_latency = 8;
    rec_latency = 2;
    desc_latency = 2;
    for (int r = 1; r < RINGS; r++) to_submit[r] = 0;
    configure_ring(0, 6, 6, 40'h01_0000_0000, 40'h01_0008_0000, 1, 0);

    // Stop the consumer over the start, so that no old CQ_PROD is written back
    hold_cq[0] = 1'b1;
    start_ring(0);
    wait_cycles(2);
    hold_cq[0] = 1'b0;
    size = 1 << ring_cfg[0].cq_log2_size;
    target = WRAP_HOLD + size;
    cq_stop[0] = um_ring_idx_t'(WRAP_HOLD);
    stop_cq[0] = 1'b1;
    to_submit[0] = WRAP_JOBS;

    // Consume promptly up to the hold index
    start = cycle;
    while (ring_cfg[0].cq_cons != um_ring_idx_t'(WRAP_HOLD)) begin
      @(negedge clk_i);
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        $fatal(1, "um_jobq_tb: watchdog, ring 0 stopped at %0d records before CQ_CONS %h",
               published[0], um_ring_idx_t'(WRAP_HOLD));
      end
    end
    held = cycle;
    $display("um_jobq_tb: CQ_CONS held at %h after %0d cycles, %0d records published",
             ring_cfg[0].cq_cons, held - start, published[0]);

    // Expect a full completion ring past the wrap
    quiet = 0;
    while (quiet < IDLE_CYCLES && cycle - held <= WRAP_BOUND) begin
      @(negedge clk_i);
      if (published[0] == target && ring_status[0].cq_prod == um_ring_idx_t'(target)
          && !ring_status[0].busy && rec_open(0) == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    $display("um_jobq_tb: ring 0 CQ_PROD %h with CQ_CONS %h, %0d records, %0d fetched, %0d cycles after the hold",
             ring_status[0].cq_prod, ring_cfg[0].cq_cons, published[0], fetched[0], cycle - held);
    if (quiet < IDLE_CYCLES) begin
      fail($sformatf("ring 0 CQ_PROD %h, expected %h within %0d cycles of CQ_CONS %h",
                     ring_status[0].cq_prod, um_ring_idx_t'(target), WRAP_BOUND,
                     um_ring_idx_t'(WRAP_HOLD)));
    end

    // Release the consumer and drain
    stop_cq[0] = 1'b0;
    wait_idle('1);
    if (published[0] != WRAP_JOBS) begin
      fail($sformatf("ring 0 published %0d of %0d records", published[0], WRAP_JOBS));
    end
  endtask

  // Entries a ring holds as seen at the ports: requested descriptors less freed entries
  function automatic int unsigned tb_held(int unsigned r);
    int unsigned pending;
    pending = (desc_req_valid && !desc_req_ready && desc_req.ring == um_ring_t'(r)) ?
              desc_req.beats : 0;
    return desc_total[r] + pending - freed_total[r];
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("um_jobq_tb: seed %0d", seed);
    cycle = 0;
    last_progress = 0;
    errors = 0;
    phases_passed = 0;
    phases_failed = 0;
    records_total = 0;
    jobs_total = 0;
    rec_errors_injected = 0;
    rec_error_pulses = 0;
    max_fins_per_cycle = 0;
    index_check_hold = 8;
    ring_cfg = '0;
    ring_start = '0;
    ring_abort = '0;
    // Give the asynchronous reset a falling edge, because the unit may start from any state
    rst_ni = 1'b1;
    #1;
    rst_ni = 1'b0;
    for (int s = 0; s < NUM_STATUS; s++) status_seen[s] = 0;
    for (int r = 0; r < RINGS; r++) grants[r] = 0;
    set_knobs(30);
    set_windows();
    reset_unit(5);

    // Rings near 4 KB boundaries and with small completion rings
    configure_ring(0, 4, 4, 40'h00_1000_0f00, 40'h00_2000_0fc0, 1, 8);
    configure_ring(1, 6, 6, 40'h00_1100_0000, 40'h00_2100_0000, 2, 16);
    configure_ring(2, 5, 3, 40'h00_1200_0fc0, 40'h00_2200_0000, 3, 4);
    configure_ring(3, 3, 5, 40'h00_1300_0000, 40'h00_2300_0f00, 0, 0);

    begin_phase("basic");
    for (int r = 0; r < RINGS; r++) start_ring(r);
    submit_all(300);
    wait_idle('1);
    $display("um_jobq_tb: descriptor bursts per ring %0d %0d %0d %0d (weights 1 2 3 0)",
             grants[0], grants[1], grants[2], grants[3]);
    end_phase();

    begin_phase("descriptor read errors");
    beat_error_pct = 5;
    set_knobs(50);
    beat_error_pct = 5;
    submit_all(200);
    wait_idle('1);
    beat_error_pct = 0;
    end_phase();

    begin_phase("full completion rings");
    set_knobs(20);
    for (int r = 0; r < RINGS; r++) ring_cfg[r].quota = 8'((r < 2) ? 16 : 8);
    hold_cq[0] = 1'b1;
    hold_cq[1] = 1'b1;
    submit_all(200);
    wait_idle(4'b1100);
    $display("um_jobq_tb: rings 2 and 3 drained while 0 and 1 hold %0d and %0d unpublished",
             consumed[0] - published[0], consumed[1] - published[1]);
    hold_cq[0] = 1'b0;
    hold_cq[1] = 1'b0;
    wait_idle('1);
    end_phase();

    begin_phase("abort");
    set_knobs(30);
    fin_latency = 300;
    submit_all(200);
    wait_cycles(300);
    job_ready_pct = 0;
    wait_cycles(500);
    $display("um_jobq_tb: ring 1 aborts with %0d valid jobs queued for dispatch",
             pass_queue[1].size());
    abort_ring(1);
    wait_cycles(20);
    job_ready_pct = 70;
    fin_window = 64;
    hold_ring_head(2);
    wait_cycles(200);
    $display("um_jobq_tb: ring 0 aborts with %0d jobs in flight", ring_jobs_in_flight(0));
    abort_ring(0);
    wait_cycles(200);
    begin
      int unsigned behind;
      behind = 0;
      for (int unsigned i = head_index[2] + 1; i < consumed[2]; i++) begin
        if (book[2][i].finished || (book[2][i].resolved && book[2][i].check_status != ST_OK)) begin
          behind++;
        end
      end
      $display("um_jobq_tb: ring 2 aborts with %0d jobs done behind job index %0d, %0d unpublished",
               behind, head_index[2], consumed[2] - published[2]);
      if (behind == 0) fail("ring 2 holds no finished job behind its head at the abort");
    end
    abort_ring(2);
    wait_cycles(50);
    hold_head[2] = 1'b0;
    wait_idle('1);
    end_phase();

    begin_phase("re-enable after abort");
    check_ring(0);
    check_ring(1);
    check_ring(2);
    start_ring(0);
    start_ring(1);
    start_ring(2);
    set_knobs(30);
    submit_all(150);
    wait_idle('1);
    end_phase();

    begin_phase("record write error");
    set_knobs(30);
    rec_latency = 150;
    submit_all(200);
    wait_cycles(500);
    inject_rec_error[2] = 1;
    wait_cycles(300);
    inject_rec_error[3] = 1;
    wait_cycles(100);
    abort_ring(3);
    wait_idle('1);
    if (rec_error_pulses != rec_errors_injected) begin
      fail($sformatf("%0d record error pulses for %0d failed bursts", rec_error_pulses,
                     rec_errors_injected));
    end
    end_phase();

    begin_phase("re-enable after error");
    start_ring(2);
    start_ring(3);
    set_knobs(40);
    submit_all(150);
    wait_idle('1);
    end_phase();

    begin_phase("repeated record errors");
    for (int round = 0; round < 8; round++) begin
      set_knobs(10);
      fin_latency = 30;
      rec_latency = 20;
      submit_all(60);
      wait_cycles(150 + 20 * round);
      inject_rec_error[2] = 1;
      wait_idle('1);
      check_ring(2);
      start_ring(2);
    end
    end_phase();

    begin_phase("reset in mid-traffic");
    submit_all(200);
    wait_cycles(700);
    reset_unit(4);
    for (int r = 0; r < RINGS; r++) start_ring(r);
    set_knobs(30);
    submit_all(150);
    wait_idle('1);
    end_phase();

    begin_phase("reset without a clock edge in mid-traffic");
    submit_all(200);
    wait_cycles(700);
    reset_unit(0);
    for (int r = 0; r < RINGS; r++) start_ring(r);
    set_knobs(30);
    submit_all(150);
    wait_idle('1);
    end_phase();

    // Weights 1:2:3:4, every ring backlogged, grants limited by the request port
    begin_phase("weighted shares at the request port");
    start_backlog();
    // Make grants the bottleneck, so that no ring waits on its own reads
    desc_ready_pct = 3;
    measure_shares(1500, 8000);
    end_phase();

    // Long descriptor reads, so that rings with credit wait on their own reads
    begin_phase("weighted shares with slow descriptor reads");
    start_backlog();
    desc_latency = 300;
    measure_shares(1500, 10000);
    end_phase();

    begin_phase("quota writes under traffic");
    quota_writes();
    end_phase();

    begin_phase("record bursts in flight");
    record_bursts();
    end_phase();

    begin_phase("record burst failing during a collection");
    failure_in_collection();
    end_phase();

    // Abort a ring with many long jobs out, so that outcomes gather on all three ports
    begin_phase("outcomes on three ports");
    for (int attempt = 0; attempt < 4 && max_fins_per_cycle < 3; attempt++) begin
      set_knobs(0);
      bad_desc_pct = 0;
      fin_latency = 600;
      fin_window = 64;
      submit_all(60);
      wait_cycles(400);
      abort_ring(0);
      wait_idle('1);
      check_ring(0);
      start_ring(0);
    end
    end_phase();

    begin_phase("heavy backpressure");
    set_knobs(80);
    fin_latency = 40;
    rec_latency = 10;
    bad_desc_pct = 50;
    submit_all(150);
    wait_idle('1);
    end_phase();

    begin_phase("full completion ring with shared entries");
    full_ring_shared();
    end_phase();

    begin_phase("stale completion consumer index");
    stale_cq_cons();
    end_phase();

    begin_phase("completion rings smaller than a burst");
    small_completion_rings();
    end_phase();

    begin_phase("disable and abort while waiting for room");
    leave_while_waiting();
    end_phase();

    begin_phase("index wrap");
    index_wrap();
    end_phase();

    $display("um_jobq_tb: %0d jobs dispatched, %0d records, %0d failed record bursts, up to %0d outcomes in one cycle",
             jobs_total, records_total, rec_errors_injected, max_fins_per_cycle);
    for (int s = 0; s < NUM_STATUS; s++) begin
      $display("um_jobq_tb: status %0d in %0d records", s, status_seen[s]);
    end
    begin_phase("summary");
    if (max_fins_per_cycle < 3) fail("three outcomes never arrived in one cycle");
    end_phase();
    report_phases();
    $finish;
  end

endmodule
