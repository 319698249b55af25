// Issue half of a step

module um_seq_issue
  import um_pkg::*;
  import um_step_pkg::*;
  import um_step_desc_pkg::*;
  import um_seq_gen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Selected step
    input um_flight_t step_i,

    // Issue half, three cycles later
    output logic           valid_o,
    output um_step_issue_t issue_o
);

  `include "um_assert.svh"

  localparam int unsigned OPERANDS = 3 * NUM_VPE + 2 * NUM_BPE;

  typedef struct packed {
    um_ctx_id_t    ctx;
    um_step_kind_e kind;
    um_step_idx_t  index;
    logic          last;
    um_layout_t    layout;
  } head_t;

  logic                                         head_valid_q;
  head_t                                        head_q;
  logic                                         place_valid_q;
  head_t                                        place_q;
  um_vpe_lane_t   [MAX_GROUPS-1:0][NUM_VPE-1:0] vlane_d;
  um_vpe_lane_t   [MAX_GROUPS-1:0][NUM_VPE-1:0] vlane_q;
  um_bpe_lane_t   [MAX_GROUPS-1:0][NUM_BPE-1:0] blane_d;
  um_bpe_lane_t   [MAX_GROUPS-1:0][NUM_BPE-1:0] blane_q;
  um_pe_count_t   [MAX_GROUPS-1:0]              vbase_q;
  um_pe_count_t   [MAX_GROUPS-1:0]              bbase_q;
  um_vpe_lane_t   [   NUM_VPE-1:0]              vpe;
  um_bpe_lane_t   [   NUM_BPE-1:0]              bpe;
  um_vpe_lane_t   [   NUM_VPE-1:0]              vpe_q;
  um_bpe_lane_t   [   NUM_BPE-1:0]              bpe_q;
  logic                                         place_conflict;
  um_lane_src_t   [  OPERANDS-1:0]              operand;
  um_step_issue_t                               issue_d;
  logic                                         read_conflict;
  logic                                         valid_q;
  um_step_issue_t                               issue_q;
  logic           [MAX_GROUPS-1:0]              unused_desc;
  logic                                         unused_decide;

  assign unused_decide = step_i.decide;

  function automatic logic src_in_mem(um_src_kind_e kind, int unsigned mem);
    case (mem)
      0:       return kind == SRC_V;
      1:       return kind == SRC_L;
      default: return kind == SRC_P;
    endcase
  endfunction

  // Describe each group lane by lane
  always_comb begin
    um_group_desc_t desc;
    logic           active;
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      active = step_i.valid && (step_i.kind == STEP_COMPUTE) && (3'(g) < step_i.count);
      desc   = '0;
      if (active) begin
        desc = step_desc(step_i.group[g], step_i.map, step_i.layout.order, step_i.gmd);
      end
      unused_desc[g] = ^{desc.clear, desc.clear_re, desc.clear_im, desc.dir_wr, desc.dir_wr_entry};
      for (int unsigned l = 0; l < NUM_VPE; l++) begin
        vlane_d[g][l] = desc_vlane(desc.v[l], step_i.vbase[g][PE_IDX_W-1:0], step_i.layout.wide);
        blane_d[g][l] = desc_blane(desc.b[l], step_i.vbase[g][PE_IDX_W-1:0], step_i.layout.wide);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= step_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q.ctx <= step_i.ctx;
    head_q.kind <= step_i.kind;
    head_q.index <= step_i.index;
    head_q.last <= step_i.last;
    head_q.layout <= step_i.layout;
    vlane_q <= vlane_d;
    blane_q <= blane_d;
    vbase_q <= step_i.vbase;
    bbase_q <= step_i.bbase;
  end

  // Place the lanes of each group from its PE bases
  logic [MAX_GROUPS-1:0][NUM_VPE-1:0] vlive;
  logic [MAX_GROUPS-1:0][NUM_BPE-1:0] blive;
  logic                               vconflict;
  logic                               bconflict;

  always_comb begin
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      for (int unsigned l = 0; l < NUM_VPE; l++) begin
        vlive[g][l] = vlane_q[g][l].ctrl.valid;
      end
      for (int unsigned l = 0; l < NUM_BPE; l++) begin
        blive[g][l] = blane_q[g][l].ctrl.valid;
      end
    end
  end

  um_seq_place #(
      .lane_t(um_vpe_lane_t),
      .LANES (NUM_VPE)
  ) u_vplace (
      .lane_i    (vlane_q),
      .live_i    (vlive),
      .base_i    (vbase_q),
      .pe_o      (vpe),
      .conflict_o(vconflict)
  );

  um_seq_place #(
      .lane_t(um_bpe_lane_t),
      .LANES (NUM_BPE)
  ) u_bplace (
      .lane_i    (blane_q),
      .live_i    (blive),
      .base_i    (bbase_q),
      .pe_o      (bpe),
      .conflict_o(bconflict)
  );

  assign place_conflict = vconflict || bconflict;

  // Register the placed PEs
  // The base bits steer every lane of their group, so the read decode gets a
  // cycle of its own behind the shift.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_valid_q <= 1'b0;
    end else begin
      place_valid_q <= head_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    place_q <= head_q;
    vpe_q   <= vpe;
    bpe_q   <= bpe;
  end

  // List every operand of the placed PEs
  always_comb begin
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      operand[3*p]   = vpe_q[p].x;
      operand[3*p+1] = vpe_q[p].y;
      operand[3*p+2] = vpe_q[p].z;
    end
    for (int unsigned p = 0; p < NUM_BPE; p++) begin
      operand[3*NUM_VPE+2*p]   = bpe_q[p].x;
      operand[3*NUM_VPE+2*p+1] = bpe_q[p].y;
    end
  end

  // Bank, scalar and direction reads of the operands
  // Several operands can read one element or entry, always at the same word,
  // so the row pairs are ORed. A second word in one bank is flagged.
  always_comb begin
    logic [    NUM_MEMS-1:0][   NUM_BANKS-1:0]                bank_en;
    logic [    NUM_MEMS-1:0][   LANE_HI_W-1:0][NUM_BANKS-1:0] hi_one;
    logic [    NUM_MEMS-1:0][   LANE_HI_W-1:0][NUM_BANKS-1:0] hi_zero;
    logic [SCALAR_BANKS-1:0]                                  scalar_en;
    logic [   LANE_HI_W-1:0][SCALAR_BANKS-1:0]                scalar_one;
    logic [   LANE_HI_W-1:0][SCALAR_BANKS-1:0]                scalar_zero;
    logic [   DIR_BANKS-1:0]                                  dir_en;
    logic [    DIR_HI_W-1:0][   DIR_BANKS-1:0]                dir_one;
    logic [    DIR_HI_W-1:0][   DIR_BANKS-1:0]                dir_zero;
    logic [   NUM_BANKS-1:0]                                  bank_hot;
    logic [SCALAR_BANKS-1:0]                                  scalar_hot;
    logic [   DIR_BANKS-1:0]                                  dir_hot;
    logic                                                     store;
    bank_en = '0;
    hi_one = '0;
    hi_zero = '0;
    scalar_en = '0;
    scalar_one = '0;
    scalar_zero = '0;
    dir_en = '0;
    dir_one = '0;
    dir_zero = '0;
    store = place_valid_q && (place_q.kind == STEP_STORE);

    // Decode each operand to its bank
    for (int unsigned o = 0; o < OPERANDS; o++) begin
      bank_hot   = NUM_BANKS'(1) << operand[o].src.bank;
      scalar_hot = SCALAR_BANKS'(1) << operand[o].src.bank[SCALAR_BANK_W-1:0];
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        if (src_in_mem(operand[o].src.kind, m)) begin
          bank_en[m] |= bank_hot;
          for (int unsigned h = 0; h < LANE_HI_W; h++) begin
            hi_one[m][h] |= operand[o].hi[h] ? bank_hot : '0;
            hi_zero[m][h] |= operand[o].hi[h] ? '0 : bank_hot;
          end
        end
      end
      if (operand[o].src.kind == SRC_SCALAR) begin
        scalar_en |= scalar_hot;
        for (int unsigned h = 0; h < LANE_HI_W; h++) begin
          scalar_one[h] |= operand[o].hi[h] ? scalar_hot : '0;
          scalar_zero[h] |= operand[o].hi[h] ? '0 : scalar_hot;
        end
      end
    end

    // Stored directions of the value and basis PEs
    for (int unsigned p = 0; p < NUM_VPE + NUM_BPE; p++) begin
      logic                 replay;
      logic [DIR_IDX_W-1:0] entry;
      if (p < NUM_VPE) begin
        replay = vpe_q[p%NUM_VPE].ctrl.valid && (vpe_q[p%NUM_VPE].ctrl.dsrc == DSRC_STORE);
        entry  = vpe_q[p%NUM_VPE].dir_entry;
      end else begin
        replay = bpe_q[p%NUM_BPE].ctrl.valid && (bpe_q[p%NUM_BPE].ctrl.dsrc == DSRC_STORE);
        entry  = bpe_q[p%NUM_BPE].dir_entry;
      end
      dir_hot = replay ? DIR_BANKS'(1) << entry[DIR_BANK_W-1:0] : '0;
      dir_en |= dir_hot;
      for (int unsigned h = 0; h < DIR_HI_W; h++) begin
        dir_one[h] |= entry[DIR_BANK_W+h] ? dir_hot : '0;
        dir_zero[h] |= entry[DIR_BANK_W+h] ? '0 : dir_hot;
      end
    end

    read_conflict = 1'b0;
    for (int unsigned h = 0; h < LANE_HI_W; h++) begin
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        read_conflict |= (hi_one[m][h] & hi_zero[m][h]) != '0;
      end
      read_conflict |= (scalar_one[h] & scalar_zero[h]) != '0;
    end
    for (int unsigned h = 0; h < DIR_HI_W; h++) begin
      read_conflict |= (dir_one[h] & dir_zero[h]) != '0;
    end

    issue_d = '0;
    issue_d.ctx = place_q.ctx;
    issue_d.kind = place_q.kind;
    issue_d.index = place_q.index;
    issue_d.last = place_q.last;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        logic [LANE_HI_W-1:0] pair;
        for (int unsigned h = 0; h < LANE_HI_W; h++) begin
          pair[h] = hi_one[m][h][b];
        end
        // Zero the word of a bank that is not read
        // Each bank then has an address register of its own, which synthesis
        // cannot merge with the other banks' into one net to every macro.
        issue_d.bank[m][b].en = bank_en[m][b];
        issue_d.bank[m][b].word = place_q.layout.wide
            ? {place_q.layout.quarter[QUARTER_W-1:LANE_HI_W], pair} : place_q.layout.quarter;
        if (!bank_en[m][b]) begin
          issue_d.bank[m][b].word = '0;
        end

        // Store steps read the same word of every bank
        if (store) begin
          issue_d.bank[m][b].en   = 1'b1;
          issue_d.bank[m][b].word = place_q.layout.quarter | WORD_W'(place_q.index);
        end
      end
    end
    for (int unsigned c = 0; c < SCALAR_BANKS; c++) begin
      issue_d.scalar[c].en = scalar_en[c];
      for (int unsigned h = 0; h < SCALAR_HI_W; h++) begin
        issue_d.scalar[c].hi[h] = scalar_one[h][c];
      end
    end
    for (int unsigned k = 0; k < DIR_BANKS; k++) begin
      issue_d.dir[k].en = dir_en[k];
      for (int unsigned h = 0; h < DIR_HI_W; h++) begin
        issue_d.dir[k].hi[h] = dir_one[h][k];
      end
    end

    // PE controls and operand sources
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      issue_d.vpe[p].ctrl = vpe_q[p].ctrl;
      issue_d.vpe[p].x = vpe_q[p].x.src;
      issue_d.vpe[p].y = vpe_q[p].y.src;
      issue_d.vpe[p].z = vpe_q[p].z.src;
      issue_d.vpe[p].dir_bank = vpe_q[p].dir_entry[DIR_BANK_W-1:0];
    end
    for (int unsigned p = 0; p < NUM_BPE; p++) begin
      issue_d.bpe[p].ctrl = bpe_q[p].ctrl;
      issue_d.bpe[p].x = bpe_q[p].x.src;
      issue_d.bpe[p].y = bpe_q[p].y.src;
      issue_d.bpe[p].dir_bank = bpe_q[p].dir_entry[DIR_BANK_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      issue_q <= '0;
    end else begin
      valid_q <= place_valid_q;
      issue_q <= issue_d;
    end
  end

  assign valid_o = valid_q;
  assign issue_o = issue_q;

  // Every PE and every read port serves one operand word
  `UM_ASSERT(issue_one_pe, head_valid_q |-> !place_conflict)
  `UM_ASSERT(issue_one_word, place_valid_q |-> !read_conflict)

endmodule
