// Job queue descriptor check

module um_jobq_check
  import um_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input um_ring_cfg_t [NUM_RINGS-1:0] ring_cfg_i,

    input logic          beat_valid_i,
    input um_desc_beat_t beat_i,
    input um_job_id_t    beat_job_i,
    input logic          beat_parity_i,

    output logic       result_valid_o,
    output um_ring_t   result_ring_o,
    output um_job_id_t result_job_o,
    output logic       result_parity_o,
    output logic       result_error_o,
    output logic       result_last_o,
    output um_status_e result_status_o,
    output um_job_t    result_job_data_o
);

  localparam int unsigned SIZE_W = 11;
  localparam int unsigned HIGH_W = AXI_ADDR_W - SIZE_W;

  typedef logic [SIZE_W-1:0] size_t;

  // Bytes of one matrix rounded up to 32
  function automatic size_t matrix_bytes(logic [3:0] order, logic wide);
    size_t bytes;
    unique case ({
      wide, order
    })
      {1'b0, 4'd2} : bytes = SIZE_W'(32);
      {1'b0, 4'd3} : bytes = SIZE_W'(64);
      {1'b0, 4'd4} : bytes = SIZE_W'(64);
      {1'b0, 4'd5} : bytes = SIZE_W'(128);
      {1'b0, 4'd6} : bytes = SIZE_W'(160);
      {1'b0, 4'd7} : bytes = SIZE_W'(224);
      {1'b0, 4'd8} : bytes = SIZE_W'(256);
      {1'b1, 4'd2} : bytes = SIZE_W'(32);
      {1'b1, 4'd3} : bytes = SIZE_W'(96);
      {1'b1, 4'd4} : bytes = SIZE_W'(128);
      {1'b1, 4'd5} : bytes = SIZE_W'(224);
      {1'b1, 4'd6} : bytes = SIZE_W'(288);
      {1'b1, 4'd7} : bytes = SIZE_W'(416);
      {1'b1, 4'd8} : bytes = SIZE_W'(512);
      default:       bytes = '0;
    endcase
    return bytes;
  endfunction

  // Output region, two matrices or three for GMD
  function automatic size_t region_bytes(logic [3:0] order, logic wide, logic three);
    size_t bytes;
    unique case ({
      three, wide, order
    })
      {2'b00, 4'd2} : bytes = SIZE_W'(64);
      {2'b00, 4'd3} : bytes = SIZE_W'(128);
      {2'b00, 4'd4} : bytes = SIZE_W'(128);
      {2'b00, 4'd5} : bytes = SIZE_W'(256);
      {2'b00, 4'd6} : bytes = SIZE_W'(320);
      {2'b00, 4'd7} : bytes = SIZE_W'(448);
      {2'b00, 4'd8} : bytes = SIZE_W'(512);
      {2'b01, 4'd2} : bytes = SIZE_W'(64);
      {2'b01, 4'd3} : bytes = SIZE_W'(192);
      {2'b01, 4'd4} : bytes = SIZE_W'(256);
      {2'b01, 4'd5} : bytes = SIZE_W'(448);
      {2'b01, 4'd6} : bytes = SIZE_W'(576);
      {2'b01, 4'd7} : bytes = SIZE_W'(832);
      {2'b01, 4'd8} : bytes = SIZE_W'(1024);
      {2'b10, 4'd2} : bytes = SIZE_W'(96);
      {2'b10, 4'd3} : bytes = SIZE_W'(192);
      {2'b10, 4'd4} : bytes = SIZE_W'(192);
      {2'b10, 4'd5} : bytes = SIZE_W'(384);
      {2'b10, 4'd6} : bytes = SIZE_W'(480);
      {2'b10, 4'd7} : bytes = SIZE_W'(672);
      {2'b10, 4'd8} : bytes = SIZE_W'(768);
      {2'b11, 4'd2} : bytes = SIZE_W'(96);
      {2'b11, 4'd3} : bytes = SIZE_W'(288);
      {2'b11, 4'd4} : bytes = SIZE_W'(384);
      {2'b11, 4'd5} : bytes = SIZE_W'(672);
      {2'b11, 4'd6} : bytes = SIZE_W'(864);
      {2'b11, 4'd7} : bytes = SIZE_W'(1248);
      {2'b11, 4'd8} : bytes = SIZE_W'(1536);
      default:        bytes = '0;
    endcase
    return bytes;
  endfunction

  // Reserved descriptor bits are ignored and the tag is stored by the caller
  /* verilator lint_off UNUSEDSIGNAL */
  um_desc_t   desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       in_wide;
  logic       gmd;
  size_t      in_size;
  size_t      out_size;

  // Register the descriptor and its checks
  logic       valid_q;
  um_ring_t   ring_q;
  um_job_id_t job_q;
  logic       parity_q;
  logic       error_q;
  logic       last_q;
  um_job_t    job_data_q;
  logic       bad_mode_q;
  logic       bad_order_q;
  logic       bad_iter_q;
  logic       misaligned_q;
  logic       in_carry_q;
  size_t      in_end_low_q;
  logic       out_carry_q;
  size_t      out_end_low_q;

  assign desc = um_desc_t'(beat_i.data);
  assign in_wide = (desc.in_fmt == 2'(IN_B32));
  assign gmd = (desc.mode == 4'(MODE_GMD));
  assign in_size = matrix_bytes(desc.order, in_wide);
  assign out_size = region_bytes(desc.order, desc.out_fmt, gmd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= beat_valid_i;
    end
  end

  // Load every cycle and let valid_q qualify the result. An enable would hang
  // some 250 loads on the beat valid port, which arrives late.
  always_ff @(posedge clk_i) begin
    ring_q <= beat_i.ring;
    job_q <= beat_job_i;
    parity_q <= beat_parity_i;
    error_q <= beat_i.error;
    last_q <= beat_i.last;
    job_data_q <= '0;
    job_data_q.job <= beat_job_i;
    job_data_q.ring <= beat_i.ring;
    job_data_q.mode <= um_mode_e'(desc.mode);
    job_data_q.order <= desc.order;
    job_data_q.in_fmt <= um_in_fmt_e'(desc.in_fmt);
    job_data_q.out_fmt <= um_out_fmt_e'(desc.out_fmt);
    job_data_q.shift_sel <= um_shift_e'(desc.shift_sel);
    job_data_q.iter_cap <= desc.iter_cap;
    job_data_q.block_exp <= desc.block_exp;
    job_data_q.in_addr <= desc.in_addr;
    job_data_q.out_addr <= desc.out_addr;
    bad_mode_q <= (desc.mode > 4'(MODE_GMD)) || (desc.in_fmt == 2'd3);
    bad_order_q <= (desc.order < 4'(ORDER_MIN)) || (desc.order > 4'(ORDER_MAX));
    bad_iter_q <= (desc.mode == 4'(MODE_EVD))
                  && ((desc.iter_cap == '0) || (desc.iter_cap > 7'(ITER_CAP_MAX)));
    misaligned_q <= (desc.in_addr[4:0] != '0) || (desc.out_addr[4:0] != '0);
    {in_carry_q, in_end_low_q} <= (SIZE_W + 1)'(desc.in_addr[SIZE_W-1:0]) + (SIZE_W + 1)'(in_size);
    {out_carry_q, out_end_low_q} <= (SIZE_W + 1)'(desc.out_addr[SIZE_W-1:0])
                                    + (SIZE_W + 1)'(out_size);
  end

  // Keep the upper limit bits less one per ring. The window is locked while its
  // ring is enabled or busy, so this register is settled before any beat arrives.
  logic [HIGH_W-1:0] limit_high_less_q[NUM_RINGS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        limit_high_less_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        limit_high_less_q[r] <= ring_cfg_i[r].win_limit[AXI_ADDR_W-1:SIZE_W] - 1'b1;
      end
    end
  end

  // Compare a range end with the limit from its upper address bits, the carry out of
  // the lower sum and the lower sum, so that no long carry follows the beat
  function automatic logic end_beyond(logic [HIGH_W-1:0] high, logic carry, size_t low,
                                      logic [HIGH_W-1:0] limit_high,
                                      logic [HIGH_W-1:0] limit_high_less, size_t limit_low);
    if (carry) begin
      return (high >= limit_high) || ((high == limit_high_less) && (low > limit_low));
    end
    return (high > limit_high) || ((high == limit_high) && (low > limit_low));
  endfunction

  // Compare against the window of every ring and select the result by ring
  // last, so that the ring register steers one bit and not the window's bounds
  logic [NUM_RINGS-1:0] outside_ring;
  logic                 outside;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_window
    um_addr_t win_base;
    um_addr_t win_limit;
    logic     in_beyond;
    logic     out_beyond;

    assign win_base = ring_cfg_i[r].win_base;
    assign win_limit = ring_cfg_i[r].win_limit;
    assign in_beyond = end_beyond(
        job_data_q.in_addr[AXI_ADDR_W-1:SIZE_W],
        in_carry_q,
        in_end_low_q,
        win_limit[AXI_ADDR_W-1:SIZE_W],
        limit_high_less_q[r],
        win_limit[SIZE_W-1:0]
    );
    assign out_beyond = end_beyond(
        job_data_q.out_addr[AXI_ADDR_W-1:SIZE_W],
        out_carry_q,
        out_end_low_q,
        win_limit[AXI_ADDR_W-1:SIZE_W],
        limit_high_less_q[r],
        win_limit[SIZE_W-1:0]
    );
    assign outside_ring[r] = (job_data_q.in_addr < win_base) || in_beyond
                             || (job_data_q.out_addr < win_base) || out_beyond;
  end

  assign outside = outside_ring[ring_q];

  // Pick the first failing check
  always_comb begin
    if (error_q) begin
      result_status_o = ST_DESC_ERROR;
    end else if (bad_mode_q) begin
      result_status_o = ST_BAD_MODE;
    end else if (bad_order_q) begin
      result_status_o = ST_BAD_ORDER;
    end else if (bad_iter_q) begin
      result_status_o = ST_BAD_ITER_CAP;
    end else if (misaligned_q) begin
      result_status_o = ST_MISALIGNED;
    end else if (outside) begin
      result_status_o = ST_WINDOW;
    end else begin
      result_status_o = ST_OK;
    end
  end

  assign result_valid_o = valid_q;
  assign result_ring_o = ring_q;
  assign result_job_o = job_q;
  assign result_parity_o = parity_q;
  assign result_error_o = error_q;
  assign result_last_o = last_q;

  assign result_job_data_o = job_data_q;

endmodule
