// Write half of a step

module um_seq_write
  import um_pkg::*;
  import um_step_pkg::*;
  import um_step_desc_pkg::*;
  import um_seq_gen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Step in flight, three cycles before its write half is due
    input um_flight_t step_i,

    // Write half
    output um_step_write_t write_o
);

  `include "um_assert.svh"

  localparam um_wsel_t SEL_ZERO = '{en: 1'b1, src: WS_ZERO, basis: 1'b0, pe: '0};
  localparam um_wsel_t SEL_ONE = '{en: 1'b1, src: WS_ONE, basis: 1'b0, pe: '0};
  localparam um_wsel_t SEL_LOAD = '{en: 1'b1, src: WS_LOAD, basis: 1'b0, pe: '0};

  typedef struct packed {
    um_ctx_id_t    ctx;
    um_step_kind_e kind;
    um_step_idx_t  index;
    logic          decide;
    um_layout_t    layout;
  } head_t;

  // One result part and where it goes
  typedef struct packed {
    um_dest_t    dest;
    um_wsel_t    sel;
    um_gmd_src_e tag;
  } part_t;

  localparam int unsigned PARTS = 4 * NUM_VPE + 2 * NUM_BPE + 2 * MAX_GROUPS;

  logic                                          head_valid_q;
  head_t                                         head_q;
  um_vpe_dest_t    [MAX_GROUPS-1:0][NUM_VPE-1:0] vdest_d;
  um_vpe_dest_t    [MAX_GROUPS-1:0][NUM_VPE-1:0] vdest_q;
  um_bpe_dest_t    [MAX_GROUPS-1:0][NUM_BPE-1:0] bdest_d;
  um_bpe_dest_t    [MAX_GROUPS-1:0][NUM_BPE-1:0] bdest_q;
  logic            [MAX_GROUPS-1:0][NUM_VPE-1:0] vlive_d;
  logic            [MAX_GROUPS-1:0][NUM_VPE-1:0] vlive_q;
  logic            [MAX_GROUPS-1:0][NUM_BPE-1:0] blive_d;
  logic            [MAX_GROUPS-1:0][NUM_BPE-1:0] blive_q;
  um_pe_count_t    [MAX_GROUPS-1:0]              vbase_q;
  um_pe_count_t    [MAX_GROUPS-1:0]              bbase_q;
  um_group_extra_t [MAX_GROUPS-1:0]              extra_d;
  um_group_extra_t [MAX_GROUPS-1:0]              extra_q;
  logic                                          place_valid_q;
  head_t                                         place_q;
  um_group_extra_t [MAX_GROUPS-1:0]              place_extra_q;
  um_vpe_dest_t    [   NUM_VPE-1:0]              vpe_d;
  um_vpe_dest_t    [   NUM_VPE-1:0]              vpe_q;
  um_bpe_dest_t    [   NUM_BPE-1:0]              bpe_d;
  um_bpe_dest_t    [   NUM_BPE-1:0]              bpe_q;
  logic                                          place_conflict_d;
  logic                                          place_conflict_q;
  part_t           [     PARTS-1:0]              part;
  um_step_write_t                                write_d;
  logic                                          write_conflict;
  um_step_write_t                                write_q;

  function automatic um_wsel_t from_pe(um_wsrc_e source, logic basis, um_pe_idx_t pe);
    return '{en: 1'b1, src: source, basis: basis, pe: pe};
  endfunction

  logic unused_last;
  assign unused_last = step_i.last;

  function automatic logic dest_in_mem(um_opd_e kind, int unsigned mem);
    case (mem)
      0:       return kind == OPD_V;
      1:       return kind == OPD_L;
      default: return kind == OPD_P;
    endcase
  endfunction

  // Describe each group lane by lane
  always_comb begin
    um_group_desc_t desc;
    logic           active;
    extra_d = '0;
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      active = step_i.valid && (step_i.kind == STEP_COMPUTE) && (3'(g) < step_i.count);
      desc   = '0;
      if (active) begin
        desc = step_desc(step_i.group[g], step_i.map, step_i.layout.order, step_i.gmd);
        extra_d[g] = desc_extra(desc, step_i.vbase[g][PE_IDX_W-1:0], step_i.layout.wide);
      end
      for (int unsigned l = 0; l < NUM_VPE; l++) begin
        vdest_d[g][l] = desc_vdest(desc.v[l], step_i.layout.wide);
        bdest_d[g][l] = desc_bdest(desc.b[l], step_i.layout.wide);
        vlive_d[g][l] = desc.v[l].valid;
        blive_d[g][l] = desc.b[l].valid;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      place_valid_q <= 1'b0;
    end else begin
      head_valid_q  <= step_i.valid;
      place_valid_q <= head_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q.ctx <= step_i.ctx;
    head_q.kind <= step_i.kind;
    head_q.index <= step_i.index;
    head_q.decide <= step_i.decide;
    head_q.layout <= step_i.layout;
    vdest_q <= vdest_d;
    bdest_q <= bdest_d;
    vlive_q <= vlive_d;
    blive_q <= blive_d;
    vbase_q <= step_i.vbase;
    bbase_q <= step_i.bbase;
    extra_q <= extra_d;
  end

  // Place the destinations of each group from its PE bases
  logic vconflict;
  logic bconflict;

  um_seq_place #(
      .lane_t(um_vpe_dest_t),
      .LANES (NUM_VPE)
  ) u_vplace (
      .lane_i    (vdest_q),
      .live_i    (vlive_q),
      .base_i    (vbase_q),
      .pe_o      (vpe_d),
      .conflict_o(vconflict)
  );

  um_seq_place #(
      .lane_t(um_bpe_dest_t),
      .LANES (NUM_BPE)
  ) u_bplace (
      .lane_i    (bdest_q),
      .live_i    (blive_q),
      .base_i    (bbase_q),
      .pe_o      (bpe_d),
      .conflict_o(bconflict)
  );

  always_comb begin
    place_conflict_d = 1'b0;
    if (vconflict || bconflict) begin
      place_conflict_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    place_q <= head_q;
    place_extra_q <= extra_q;
    vpe_q <= vpe_d;
    bpe_q <= bpe_d;
    place_conflict_q <= place_conflict_d;
  end

  // List every result part with its select
  always_comb begin
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      part[4*p] = '{
          dest: vpe_q[p].xd,
          sel: from_pe(WS_X, 1'b0, PE_IDX_W'(p)),
          tag: vpe_q[p].tag
      };
      part[4*p+1] = '{
          dest: vpe_q[p].xs,
          sel: from_pe(WS_X, 1'b0, PE_IDX_W'(p)),
          tag: vpe_q[p].tag
      };
      part[4*p+2] = '{
          dest: vpe_q[p].yd,
          sel: from_pe(WS_Y, 1'b0, PE_IDX_W'(p)),
          tag: vpe_q[p].tag
      };
      part[4*p+3] = '{
          dest: vpe_q[p].zd,
          sel: from_pe(WS_Z, 1'b0, PE_IDX_W'(p)),
          tag: vpe_q[p].tag
      };
    end
    for (int unsigned p = 0; p < NUM_BPE; p++) begin
      part[4*NUM_VPE+2*p] = '{
          dest: bpe_q[p].x,
          sel: from_pe(WS_X, 1'b1, PE_IDX_W'(p)),
          tag: GMD_SRC_NONE
      };
      part[4*NUM_VPE+2*p+1] = '{
          dest: bpe_q[p].y,
          sel: from_pe(WS_Y, 1'b1, PE_IDX_W'(p)),
          tag: GMD_SRC_NONE
      };
    end

    // Cleared parts of each group
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      part[4*NUM_VPE+2*NUM_BPE+2*g]   = '0;
      part[4*NUM_VPE+2*NUM_BPE+2*g+1] = '0;
      if (place_extra_q[g].clear_re) begin
        part[4*NUM_VPE+2*NUM_BPE+2*g].dest = place_extra_q[g].clear;
        part[4*NUM_VPE+2*NUM_BPE+2*g].dest.im = 1'b0;
        part[4*NUM_VPE+2*NUM_BPE+2*g].sel = SEL_ZERO;
      end
      if (place_extra_q[g].clear_im) begin
        part[4*NUM_VPE+2*NUM_BPE+2*g+1].dest = place_extra_q[g].clear;
        part[4*NUM_VPE+2*NUM_BPE+2*g+1].dest.im = 1'b1;
        part[4*NUM_VPE+2*NUM_BPE+2*g+1].sel = SEL_ZERO;
      end
    end
  end

  // Bank, scalar and direction writes
  // Every bank part and scalar bank has one AND-OR writer over the parts,
  // because the packer never lets two groups use one bank. A part written
  // twice, or a bank written at two words, is flagged.
  always_comb begin
    logic [    NUM_MEMS-1:0][LANE_HI_W-1:0][NUM_BANKS-1:0] hi_one;
    logic [    NUM_MEMS-1:0][LANE_HI_W-1:0][NUM_BANKS-1:0] hi_zero;
    logic [    NUM_MEMS-1:0][NUM_BANKS-1:0]                re_taken;
    logic [    NUM_MEMS-1:0][NUM_BANKS-1:0]                im_taken;
    logic [SCALAR_BANKS-1:0]                               scalar_taken;
    logic [   DIR_BANKS-1:0]                               dir_taken;
    logic [   NUM_BANKS-1:0]                               bank_hot;
    logic [SCALAR_BANKS-1:0]                               scalar_hot;
    logic [   DIR_BANKS-1:0]                               dir_hot;
    logic [   LANE_HI_W-1:0]                               pair;
    logic [             2:0]                               row;
    logic [             2:0]                               col;
    logic [             2:0]                               diag;

    hi_one = '0;
    hi_zero = '0;
    re_taken = '0;
    im_taken = '0;
    scalar_taken = '0;
    dir_taken = '0;
    bank_hot = '0;
    scalar_hot = '0;
    dir_hot = '0;
    pair = '0;
    write_conflict = 1'b0;
    row = '0;
    col = '0;
    diag = '0;
    write_d = '0;
    write_d.valid = place_valid_q && (place_q.kind != STEP_STORE);
    write_d.ctx = place_q.ctx;
    write_d.kind = place_q.kind;
    write_d.decide = place_valid_q && place_q.decide;

    // Load values and identity bases
    if (place_q.kind == STEP_LOAD) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (place_q.layout.wide) begin
          row  = {place_q.index, b[3]};
          diag = 3'(b);
          col  = diag - row;
        end else begin
          row = {1'b0, b[3:2]};
          col = {1'b0, b[1:0]};
        end
        for (int unsigned m = 0; m < NUM_MEMS; m++) begin
          write_d.bank[m][b].word = place_q.layout.quarter | WORD_W'(place_q.index);
          write_d.bank[m][b].im   = SEL_ZERO;
          if (m == 32'(MEM_V)) begin
            write_d.bank[m][b].re = SEL_LOAD;
            write_d.bank[m][b].im = SEL_LOAD;
          end else if (row == col && 4'(row) < place_q.layout.order) begin
            write_d.bank[m][b].re = SEL_ONE;
          end else begin
            write_d.bank[m][b].re = SEL_ZERO;
          end
        end
      end
    end

    // Compute writes, each part decoded to its bank
    if (place_q.kind == STEP_COMPUTE) begin
      for (int unsigned o = 0; o < PARTS; o++) begin
        bank_hot = NUM_BANKS'(1) << part[o].dest.bank;
        for (int unsigned m = 0; m < NUM_MEMS; m++) begin
          if (dest_in_mem(part[o].dest.kind, m)) begin
            for (int unsigned h = 0; h < LANE_HI_W; h++) begin
              hi_one[m][h] |= part[o].dest.hi[h] ? bank_hot : '0;
              hi_zero[m][h] |= part[o].dest.hi[h] ? '0 : bank_hot;
            end
            if (part[o].dest.im) begin
              write_conflict |= (im_taken[m] & bank_hot) != '0;
              im_taken[m] |= bank_hot;
            end else begin
              write_conflict |= (re_taken[m] & bank_hot) != '0;
              re_taken[m] |= bank_hot;
            end
            for (int unsigned b = 0; b < NUM_BANKS; b++) begin
              if (bank_hot[b] && part[o].dest.im) begin
                write_d.bank[m][b].im |= part[o].sel;
              end
              if (bank_hot[b] && !part[o].dest.im) begin
                write_d.bank[m][b].re |= part[o].sel;
              end
            end
          end
        end

        // Scalar writes, entry bits above the bank in hi
        if (part[o].dest.kind == OPD_S) begin
          scalar_hot = SCALAR_BANKS'(1) << part[o].dest.bank[SCALAR_BANK_W-1:0];
          write_conflict |= (scalar_taken & scalar_hot) != '0;
          scalar_taken |= scalar_hot;
          for (int unsigned c = 0; c < SCALAR_BANKS; c++) begin
            if (scalar_hot[c]) begin
              write_d.scalar[c].hi |= part[o].dest.hi;
              write_d.scalar[c].sel |= part[o].sel;
              write_d.scalar[c].tag = um_gmd_src_e'(write_d.scalar[c].tag | part[o].tag);
            end
          end
        end
      end

      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        for (int unsigned h = 0; h < LANE_HI_W; h++) begin
          write_conflict |= (hi_one[m][h] & hi_zero[m][h]) != '0;
        end
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          for (int unsigned h = 0; h < LANE_HI_W; h++) begin
            pair[h] = hi_one[m][h][b];
          end
          write_d.bank[m][b].word = place_q.layout.wide
              ? {place_q.layout.quarter[QUARTER_W-1:LANE_HI_W], pair} : place_q.layout.quarter;
        end
      end

      // Direction words from the first value PE of a group
      for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
        dir_hot = place_extra_q[g].dir_wr ? DIR_BANKS'(1) << place_extra_q[g].dir_wr_entry[DIR_BANK_W-1:0] : '0;
        write_conflict |= (dir_taken & dir_hot) != '0;
        dir_taken |= dir_hot;
        for (int unsigned k = 0; k < DIR_BANKS; k++) begin
          if (dir_hot[k]) begin
            write_d.dir[k].en = 1'b1;
            write_d.dir[k].hi |= place_extra_q[g].dir_wr_entry[DIR_IDX_W-1:DIR_BANK_W];
            write_d.dir[k].pe |= place_extra_q[g].dir_pe;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= write_d;
    end
  end

  assign write_o = write_q;

  // Every PE result and every write port serves one destination
  `UM_ASSERT(write_one_pe, place_valid_q |-> !place_conflict_q)
  `UM_ASSERT(write_one_word, place_valid_q |-> !write_conflict)

endmodule
