// AXI read engine

module um_ld_rd
  import um_pkg::*;
#(
    parameter int unsigned SLOTS = STAGE_SLOTS
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager, read address
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,

    // AXI4 manager, read data
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,

    // Descriptor fetch
    input  logic          desc_req_valid_i,
    output logic          desc_req_ready_o,
    input  um_desc_req_t  desc_req_i,
    output logic          desc_beat_valid_o,
    output um_desc_beat_t desc_beat_o,

    // Input reads, one request per staged job
    input  logic                 in_req_valid_i,
    output logic                 in_req_ready_o,
    input  um_stage_slot_t       in_req_slot_i,
    input  um_addr_t             in_req_addr_i,
    input  logic           [4:0] in_req_beats_i,

    // Input beats
    output logic           in_beat_valid_o,
    output um_stage_slot_t in_beat_slot_o,
    output um_beat_t       in_beat_data_o,
    output logic           in_beat_error_o
);

  `include "um_assert.svh"

  localparam int unsigned PAGE_W = AXI_ADDR_W - 12;
  localparam int unsigned COUNT_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int unsigned NUM_IDS = 16 + NUM_RINGS;
  localparam logic [AXI_ID_W-1:0] DESC_ID_BASE = AXI_ID_W'(16);

  typedef struct packed {
    um_stage_slot_t slot;
    um_addr_t       addr;
    logic [4:0]     beats;
  } in_req_t;

  // Queued input reads
  logic                                        in_fifo_valid;
  logic                                        in_fifo_ready;
  in_req_t                                     in_fifo_data;
  logic     [$clog2(SLOTS+1)-1:0]              in_fifo_count;

  // Request being split into bursts
  logic                                        cur_valid_q;
  logic     [       AXI_ID_W-1:0]              cur_id_q;
  um_addr_t                                    cur_addr_q;
  logic     [                4:0]              cur_len_q;
  logic     [                4:0]              cur_rest_q;
  logic     [         PAGE_W-1:0]              cur_next_page;

  // Read address register and its skid register
  logic                                        ar_valid_q;
  logic     [       AXI_ID_W-1:0]              ar_id_q;
  um_addr_t                                    ar_addr_q;
  logic     [                7:0]              ar_len_q;
  logic                                        skid_valid_q;
  logic     [       AXI_ID_W-1:0]              skid_id_q;
  um_addr_t                                    skid_addr_q;
  logic     [                7:0]              skid_len_q;

  logic     [        COUNT_W-1:0]              outstanding_q;
  logic                                        rr_desc_last_q;
  logic                                        rready_q;

  logic                                        ar_free;
  logic                                        ar_load;
  logic                                        cur_take;
  logic                                        pick_desc;
  logic                                        pick_in;
  logic     [                7:0]              to_page_end;
  logic     [                4:0]              first_len;
  logic                                        r_take;
  logic                                        r_desc;
  logic                                        r_done;

  // Final-burst flags of descriptor reads, per ring
  logic     [      NUM_RINGS-1:0]              final_push;
  logic     [      NUM_RINGS-1:0]              final_pop;
  logic     [      NUM_RINGS-1:0]              final_ready;
  logic     [      NUM_RINGS-1:0]              final_valid;
  logic     [      NUM_RINGS-1:0]              final_flag;
  logic     [      NUM_RINGS-1:0][COUNT_W-1:0] final_count;
  logic                                        r_error;

  um_fifo #(
      .WIDTH($bits(in_req_t)),
      .DEPTH(SLOTS)
  ) u_in_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(in_req_valid_i),
      .push_ready_o(in_req_ready_o),
      .push_data_i ({in_req_slot_i, in_req_addr_i, in_req_beats_i}),
      .pop_valid_o (in_fifo_valid),
      .pop_ready_i (in_fifo_ready),
      .pop_data_o  (in_fifo_data),
      .count_o     (in_fifo_count)
  );

  // Choose the next request, alternating when both wait. A request is taken
  // only into an empty register, so the AR handshake never reaches the
  // request ports in the same cycle.
  assign cur_take = rready_q && !cur_valid_q;
  assign pick_desc = cur_take && desc_req_valid_i && (!in_fifo_valid || !rr_desc_last_q);
  assign pick_in = cur_take && in_fifo_valid && !pick_desc;
  assign desc_req_ready_o = pick_desc;
  assign in_fifo_ready = pick_in;

  // Split input reads at the 4 KB boundary. The fetch unit already ends every
  // descriptor burst there, so the request port feeds the register through a
  // plain select.
  assign to_page_end = 8'd128 - {1'b0, in_fifo_data.addr[11:5]};
  assign first_len = ({3'd0, in_fifo_data.beats} > to_page_end) ? to_page_end[4:0]
                                                                : in_fifo_data.beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_id_q <= '0;
      cur_addr_q <= '0;
      cur_len_q <= '0;
      cur_rest_q <= '0;
      rr_desc_last_q <= 1'b0;
    end else begin
      if (pick_desc) begin
        cur_valid_q <= 1'b1;
        cur_id_q <= DESC_ID_BASE | AXI_ID_W'(desc_req_i.ring);
        cur_addr_q <= desc_req_i.addr;
        cur_len_q <= {1'b0, desc_req_i.beats};
        cur_rest_q <= '0;
        rr_desc_last_q <= 1'b1;
      end else if (pick_in) begin
        cur_valid_q <= 1'b1;
        cur_id_q <= AXI_ID_W'(in_fifo_data.slot);
        cur_addr_q <= in_fifo_data.addr;
        cur_len_q <= first_len;
        cur_rest_q <= in_fifo_data.beats - first_len;
        rr_desc_last_q <= 1'b0;
      end else if (ar_load) begin
        if (cur_rest_q == '0) begin
          cur_valid_q <= 1'b0;
        end else begin
          cur_addr_q <= {cur_next_page, 12'd0};
          cur_len_q  <= cur_rest_q;
          cur_rest_q <= '0;
        end
      end
    end
  end

  assign cur_next_page = cur_addr_q[AXI_ADDR_W-1:12] + PAGE_W'(1);

  // Issue a burst while fewer than 16 are outstanding. A burst leaves the
  // request register whenever the skid register is empty, and waits there while
  // the AR register is held, so that m_axi_arready_i only loads the AR and skid
  // registers and never reaches the request logic.
  assign ar_free = !ar_valid_q || m_axi_arready_i;
  assign ar_load = cur_valid_q && !skid_valid_q && (outstanding_q < COUNT_W'(AXI_MAX_OUTSTANDING));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      skid_id_q <= '0;
      skid_addr_q <= '0;
      skid_len_q <= '0;
    end else begin
      skid_valid_q <= (skid_valid_q || ar_load) && !ar_free;
      if (ar_load) begin
        skid_id_q   <= cur_id_q;
        skid_addr_q <= cur_addr_q;
        skid_len_q  <= 8'(cur_len_q) - 8'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
    end else if (ar_free) begin
      ar_valid_q <= skid_valid_q || ar_load;
      if (skid_valid_q) begin
        ar_id_q   <= skid_id_q;
        ar_addr_q <= skid_addr_q;
        ar_len_q  <= skid_len_q;
      end else if (ar_load) begin
        ar_id_q   <= cur_id_q;
        ar_addr_q <= cur_addr_q;
        ar_len_q  <= 8'(cur_len_q) - 8'd1;
      end
    end
  end

  assign m_axi_arid_o = ar_id_q;
  assign m_axi_araddr_o = ar_addr_q;
  assign m_axi_arlen_o = ar_len_q;
  assign m_axi_arsize_o = 3'd5;
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o = 3'b000;
  assign m_axi_arvalid_o = ar_valid_q;

  // Count bursts from issue to last beat
  assign r_take = m_axi_rvalid_i && m_axi_rready_o;
  assign r_done = r_take && m_axi_rlast_i;
  assign r_desc = m_axi_rid_i[AXI_ID_W-1];
  assign r_error = (m_axi_rresp_i == AXI_RESP_SLVERR) || (m_axi_rresp_i == AXI_RESP_DECERR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(ar_load) - COUNT_W'(r_done);
    end
  end

  // Space is reserved before every read, so data is always taken. The same
  // flop holds the request ports closed while in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign m_axi_rready_o = rready_q;

  // Remember which descriptor burst ends its request
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_final
    assign final_push[r] = ar_load && cur_id_q == (DESC_ID_BASE | AXI_ID_W'(r));
    assign final_pop[r]  = r_done && m_axi_rid_i == (DESC_ID_BASE | AXI_ID_W'(r));

    um_fifo #(
        .WIDTH(1),
        .DEPTH(AXI_MAX_OUTSTANDING)
    ) u_final_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(final_push[r]),
        .push_ready_o(final_ready[r]),
        .push_data_i (cur_rest_q == '0),
        .pop_valid_o (final_valid[r]),
        .pop_ready_i (final_pop[r]),
        .pop_data_o  (final_flag[r]),
        .count_o     (final_count[r])
    );
  end

  // Return descriptor beats and pass input beats on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_beat_valid_o <= 1'b0;
      desc_beat_o <= '0;
      in_beat_valid_o <= 1'b0;
      in_beat_slot_o <= '0;
      in_beat_data_o <= '0;
      in_beat_error_o <= 1'b0;
    end else begin
      desc_beat_valid_o <= r_take && r_desc;
      in_beat_valid_o   <= r_take && !r_desc;
      if (r_take && r_desc) begin
        desc_beat_o.ring  <= um_ring_t'(m_axi_rid_i);
        desc_beat_o.data  <= m_axi_rdata_i;
        desc_beat_o.error <= r_error;
        desc_beat_o.last  <= m_axi_rlast_i && final_flag[um_ring_t'(m_axi_rid_i)];
      end
      if (r_take && !r_desc) begin
        in_beat_slot_o  <= um_stage_slot_t'(m_axi_rid_i);
        in_beat_data_o  <= m_axi_rdata_i;
        in_beat_error_o <= r_error;
      end
    end
  end

  // Flag edges since reset for the look-back checks
  `UM_ASSERT_EDGES(1)

  // Read address channel
  `UM_ASSERT(rd_ar_stable,
             m_axi_arvalid_o && !m_axi_arready_i |=> !since_reset_q[1] || m_axi_arvalid_o && $stable
             ({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}))
  `UM_ASSERT(
      rd_ar_page,
      m_axi_arvalid_o |-> 13'(m_axi_araddr_o[11:0]) + (13'(m_axi_arlen_o) + 13'd1) * 13'd32 <= 13'd4096)
  `UM_ASSERT(rd_ar_aligned, m_axi_arvalid_o |-> m_axi_araddr_o[4:0] == 5'd0)
  `UM_ASSERT(
      rd_ar_id,
      m_axi_arvalid_o |-> 32'(m_axi_arid_o) < SLOTS || (m_axi_arid_o >= DESC_ID_BASE && 32'(m_axi_arid_o) < NUM_IDS))
  `UM_ASSERT(rd_outstanding_max, outstanding_q <= COUNT_W'(AXI_MAX_OUTSTANDING))
  `UM_ASSERT(rd_skid_behind_ar, skid_valid_q |-> ar_valid_q)
  `UM_ASSERT(rd_skid_fills_on_stall, ar_load && !ar_free |=> !since_reset_q[1] || skid_valid_q)
  `UM_ASSERT(rd_skid_moves_out,
             skid_valid_q && ar_free |=> !since_reset_q[1] || !skid_valid_q && ar_valid_q)
  `UM_ASSERT_KNOWN(rd_arvalid_known, m_axi_arvalid_o)

  // Requests
  `UM_ASSERT(
      rd_desc_req_stable,
      desc_req_valid_i && !desc_req_ready_o |=> !since_reset_q[1] || desc_req_valid_i && $stable
      (desc_req_i))
  `UM_ASSERT(rd_desc_req_beats,
             desc_req_valid_i |-> desc_req_i.beats != '0 && desc_req_i.beats <= 4'(DESC_BURST_MAX))
  `UM_ASSERT(rd_desc_req_aligned, desc_req_valid_i |-> desc_req_i.addr[4:0] == 5'd0)
  `UM_ASSERT(rd_desc_req_page,
             desc_req_valid_i |-> 8'(desc_req_i.addr[11:5]) + 8'(desc_req_i.beats) <= 8'd128)
  `UM_ASSERT(rd_in_req_room, in_req_valid_i |-> in_req_ready_o)
  `UM_ASSERT(rd_in_req_aligned, in_req_valid_i |-> in_req_addr_i[4:0] == 5'd0)
  `UM_ASSERT(rd_final_room, final_push != '0 |-> (final_push & ~final_ready) == '0)
  `UM_ASSERT(rd_final_known, final_pop != '0 |-> (final_pop & ~final_valid) == '0)
  `UM_ASSERT(rd_r_taken, m_axi_rvalid_i |-> m_axi_rready_o)
  `UM_ASSERT(rd_in_fifo_count, 32'(in_fifo_count) <= SLOTS)
  `UM_ASSERT(rd_final_count,
             final_count[0] + final_count[1] + final_count[2] + final_count[3] <= outstanding_q)

`ifndef SYNTHESIS
  // Bursts outstanding per read ID
  logic [COUNT_W-1:0] id_count_q[NUM_IDS];
  logic               ar_hand;

  assign ar_hand = m_axi_arvalid_o && m_axi_arready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        id_count_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_IDS; i++) begin
        id_count_q[i] <= id_count_q[i]
                       + COUNT_W'(ar_hand && 32'(m_axi_arid_o) == i)
                       - COUNT_W'(r_done && 32'(m_axi_rid_i) == i);
      end
    end
  end

  `UM_ASSERT(
      rd_r_id_known,
      m_axi_rvalid_i |-> 32'(m_axi_rid_i) < NUM_IDS && (32'(m_axi_rid_i) < SLOTS || m_axi_rid_i >= DESC_ID_BASE))
  `UM_ASSERT(rd_r_outstanding,
             m_axi_rvalid_i && 32'(m_axi_rid_i) < NUM_IDS |-> id_count_q[m_axi_rid_i] != '0)
`endif

endmodule
