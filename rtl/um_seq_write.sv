// Write half of a step

module um_seq_write
  import um_pkg::*;
  import um_step_pkg::*;
  import um_seq_gmd_pkg::*;
  import um_seq_gen_pkg::*;
(
    input  um_flight_t     step_i,
    output um_step_write_t write_o
);

  logic unused_last;
  assign unused_last = step_i.last;

  localparam um_wsel_t SEL_ZERO = '{en: 1'b1, src: WS_ZERO, basis: 1'b0, pe: '0};
  localparam um_wsel_t SEL_ONE = '{en: 1'b1, src: WS_ONE, basis: 1'b0, pe: '0};
  localparam um_wsel_t SEL_LOAD = '{en: 1'b1, src: WS_LOAD, basis: 1'b0, pe: '0};

  function automatic um_wsel_t from_pe(um_wsrc_e source, logic basis, um_pe_idx_t pe);
    return '{en: 1'b1, src: source, basis: basis, pe: pe};
  endfunction

  // One write of a group: a bank of one memory, or a scalar bank
  typedef struct packed {
    logic        hit;
    um_mem_e     mem;
    logic        scalar;
    um_bank_t    bank;
    um_bank_wr_t value;
  } term_t;

  // Writes of the value or right-basis row r at slot i of a group
  // Slot i is position first + i. The vectoring PE is the group's first PE,
  // and the rotations follow in position order.
  function automatic term_t row_term(um_group_t group, um_pe_idx_t vbase, logic [2:0] slot,
                                     logic nulled, um_map_t map, um_layout_t layout);
    term_t            term;
    logic       [2:0] first;
    logic       [2:0] position;
    logic       [2:0] row;
    logic       [2:0] col;
    um_pe_idx_t       pe;
    term = '0;
    first = group_first(group.kind, group.k);
    position = first + slot;
    row = nulled ? group.t : group.s;
    col = map[position];
    term.hit = (32'(first) + 32'(slot) < 32'(layout.order));
    term.mem = MEM_P;
    term.bank = elem_bank(row, col, layout.wide);
    term.value.word = elem_word(row[2:1], layout.quarter, layout.wide);
    pe = vbase + PE_IDX_W'(slot);
    case (group.kind)
      // C2R leaves the pivot element real
      GROUP_C2R: begin
        term.hit &= !nulled;
        term.mem = MEM_V;
        term.value.re = from_pe(WS_X, 1'b0, pe);
        term.value.im = (slot == '0) ? SEL_ZERO : from_pe(WS_Y, 1'b0, pe);
      end

      // R2Z leaves the pivot real and clears row t of the pivot column
      GROUP_R2Z: begin
        term.mem = MEM_V;
        pe = vbase + PE_IDX_W'({slot, 1'b0}) - 4'd1;
        if (slot == '0) begin
          term.value.re = nulled ? SEL_ZERO : from_pe(WS_X, 1'b0, vbase);
          term.value.im = nulled ? SEL_ZERO : '0;
        end else begin
          term.value.re = from_pe(nulled ? WS_Y : WS_X, 1'b0, pe);
          term.value.im = from_pe(nulled ? WS_Y : WS_X, 1'b0, pe + 4'd1);
        end
      end

      // Norms to P
      GROUP_MAG, GROUP_NRM, GROUP_DMAG: begin
        term.hit &= !nulled;
        term.value.re = from_pe(WS_X, 1'b0, pe);
      end
      GROUP_DPRE: begin
        term.hit &= !nulled;
        term.value.re = from_pe(WS_X, 1'b0, pe);
        term.value.im = from_pe(WS_Y, 1'b0, pe);
      end

      // Norms to the scalar file, entry c in bank c
      GROUP_NRMF, GROUP_DHGM: begin
        term.hit &= !nulled;
        term.scalar = 1'b1;
        term.bank = BANK_W'(col);
        term.value.im = from_pe(WS_X, 1'b0, pe);
      end

      default: term.hit = 1'b0;
    endcase
    return term;
  endfunction

  // Writes of left-basis row i, in column s or t of a group
  function automatic term_t basis_term(um_group_kind_e kind, logic [2:0] s, logic [2:0] t,
                                       um_pe_idx_t bbase, logic [2:0] row, logic second,
                                       um_layout_t layout);
    term_t      term;
    um_pe_idx_t pe;
    term = '0;
    term.hit = (32'(row) < 32'(layout.order))
            && ((kind == GROUP_C2R && !second) || kind == GROUP_R2Z);
    term.mem = MEM_L;
    term.bank = elem_bank(row, second ? t : s, layout.wide);
    term.value.word = elem_word(row[2:1], layout.quarter, layout.wide);
    if (kind == GROUP_C2R) begin
      pe = bbase + PE_IDX_W'(row);
      term.value.re = from_pe(WS_X, 1'b1, pe);
      term.value.im = from_pe(WS_Y, 1'b1, pe);
    end else begin
      pe = bbase + PE_IDX_W'({row, 1'b0});
      term.value.re = from_pe(second ? WS_Y : WS_X, 1'b1, pe);
      term.value.im = from_pe(second ? WS_Y : WS_X, 1'b1, pe + 4'd1);
    end
    return term;
  endfunction

  // Write of one GMD destination
  function automatic term_t gmd_term(um_opd_t opd, um_wsel_t sel, logic wide, um_quarter_t quarter);
    term_t term;
    term = '0;
    term.hit = (opd.kind != OPD_ZERO);
    term.mem = (opd.kind == OPD_L) ? MEM_L : (opd.kind == OPD_P) ? MEM_P : MEM_V;
    term.scalar = (opd.kind == OPD_S);
    term.bank = term.scalar ? BANK_W'(opd.entry[SCALAR_BANK_W-1:0]) :
        elem_bank(opd.row, opd.col, wide);
    term.value.word = term.scalar ? um_word_t'(opd.entry[SCALAR_IDX_W-1:SCALAR_BANK_W]) :
        elem_word(opd.row[2:1], quarter, wide);
    if (opd.im && !term.scalar) begin
      term.value.im = sel;
    end else begin
      term.value.re = sel;
    end
    return term;
  endfunction

  // Writes of the GMD groups and the G writes of its left groups
  // A scalar write keeps its upper entry bits in the word field of the term.
  um_bank_wr_t [NUM_MEMS-1:0][NUM_BANKS-1:0] gmd_bank;
  um_scalar_wr_t [SCALAR_BANKS-1:0] gmd_scalar;

  always_comb begin
    um_group_desc_t       desc;
    um_blane_t          blane;
    term_t        [3:0] term;
    um_pe_idx_t         pe;
    um_gmd_src_e        tag;
    logic               wide;
    um_quarter_t        quarter;
    gmd_bank = '0;
    gmd_scalar = '0;
    desc = '0;
    blane = '0;
    term = '0;
    pe = '0;
    tag = GMD_SRC_NONE;
    wide = step_i.layout.wide;
    quarter = step_i.layout.quarter;
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      desc = group_desc(step_i.group[g], step_i.layout.order);
      if (step_i.kind == STEP_COMPUTE && 3'(g) < step_i.count) begin
        if (desc_group(step_i.group[g].kind)) begin
          for (int unsigned p = 0; p < NUM_VPE + NUM_BPE + 1; p++) begin
            term  = '0;
            tag   = GMD_SRC_NONE;
            blane = desc.b[p%NUM_BPE];

            // Value lanes, basis lanes, then the cleared element
            if (p < NUM_VPE && desc.v[p%NUM_VPE].valid) begin
              pe = PE_IDX_W'(step_i.vbase[g] + PE_COUNT_W'(p));
              tag = desc.v[p%NUM_VPE].tag;
              term[0] = gmd_term(desc.v[p%NUM_VPE].xd, from_pe(WS_X, 1'b0, pe), wide, quarter);
              term[1] = gmd_term(desc.v[p%NUM_VPE].yd, from_pe(WS_Y, 1'b0, pe), wide, quarter);
              term[2] = gmd_term(desc.v[p%NUM_VPE].zd, from_pe(WS_Z, 1'b0, pe), wide, quarter);
              term[3] = gmd_term(desc.v[p%NUM_VPE].xs, from_pe(WS_X, 1'b0, pe), wide, quarter);
            end else if (p >= NUM_VPE && p < NUM_VPE + NUM_BPE && blane.valid) begin
              pe = PE_IDX_W'(step_i.bbase[g] + PE_COUNT_W'(p - NUM_VPE));
              term[0] = gmd_term(blane.x, from_pe(WS_X, 1'b1, pe), wide, quarter);
              term[1] = gmd_term(blane.y, from_pe(WS_Y, 1'b1, pe), wide, quarter);
            end else if (p == NUM_VPE + NUM_BPE) begin
              if (desc.clear_re) begin
                term[0] = gmd_term(desc.clear, SEL_ZERO, wide, quarter);
                term[0].value.im = '0;
                term[0].value.re = SEL_ZERO;
              end
              if (desc.clear_im) begin
                term[1] = gmd_term(desc.clear, SEL_ZERO, wide, quarter);
                term[1].value.re = '0;
                term[1].value.im = SEL_ZERO;
              end
            end
            for (int unsigned i = 0; i < 4; i++) begin
              for (int unsigned m = 0; m < NUM_MEMS; m++) begin
                for (int unsigned b = 0; b < NUM_BANKS; b++) begin
                  if (term[i].hit && !term[i].scalar && term[i].mem == um_mem_e'(m)
                      && term[i].bank == um_bank_t'(b)) begin
                    gmd_bank[m][b] |= term[i].value;
                  end
                end
              end
              for (int unsigned c = 0; c < SCALAR_BANKS; c++) begin
                if (term[i].hit && term[i].scalar && term[i].bank == um_bank_t'(c)) begin
                  gmd_scalar[c].hi |= term[i].value.word[SCALAR_HI_W-1:0];
                  gmd_scalar[c].sel |= term[i].value.re;
                  if (i != 3) begin
                    gmd_scalar[c].tag = um_gmd_src_e'(gmd_scalar[c].tag | tag);
                  end
                end
              end
            end
          end
        end else if (step_i.gmd && g_write(step_i.group[g], step_i.layout.order)) begin
          for (int unsigned c = 0; c < SCALAR_BANKS; c++) begin
            if (step_i.group[g].k + 3'd1 == 3'(c)) begin
              gmd_scalar[c].hi |= SCALAR_HI_W'(1);
              gmd_scalar[c].sel |= from_pe(WS_X, 1'b0, step_i.vbase[g][PE_IDX_W-1:0]);
              gmd_scalar[c].tag = um_gmd_src_e'(gmd_scalar[c].tag | GMD_SRC_G);
            end
          end
        end
      end
    end
  end

  always_comb begin
    logic  [2:0] row;
    logic  [2:0] col;
    logic  [2:0] diag;
    term_t       value_term;
    term_t       left_term;

    row = '0;
    col = '0;
    diag = '0;
    value_term = '0;
    left_term = '0;
    write_o = '0;
    write_o.valid = step_i.valid && (step_i.kind != STEP_STORE);
    write_o.ctx = step_i.ctx;
    write_o.kind = step_i.kind;
    write_o.decide = step_i.valid && step_i.decide;

    // Load values and identity bases
    if (step_i.kind == STEP_LOAD) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (step_i.layout.wide) begin
          row  = {step_i.index, b[3]};
          diag = 3'(b);
          col  = diag - row;
        end else begin
          row = {1'b0, b[3:2]};
          col = {1'b0, b[1:0]};
        end
        for (int unsigned m = 0; m < NUM_MEMS; m++) begin
          write_o.bank[m][b].word = step_i.layout.quarter | WORD_W'(step_i.index);
          write_o.bank[m][b].im   = SEL_ZERO;
          if (m == 32'(MEM_V)) begin
            write_o.bank[m][b].re = SEL_LOAD;
            write_o.bank[m][b].im = SEL_LOAD;
          end else if (row == col && 4'(row) < step_i.layout.order) begin
            write_o.bank[m][b].re = SEL_ONE;
          end else begin
            write_o.bank[m][b].re = SEL_ZERO;
          end
        end
      end
    end

    // Compute writes
    // Every bank and scalar field has one AND-OR writer over the writes of
    // the groups, because the packer never lets two groups use one bank.
    if (step_i.kind == STEP_COMPUTE) begin
      for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
        if (3'(g) < step_i.count) begin
          for (int unsigned i = 0; i < ORDER_MAX; i++) begin
            for (int unsigned half = 0; half < 2; half++) begin
              value_term = row_term(
                step_i.group[g],
                step_i.vbase[g][PE_IDX_W-1:0],
                3'(i),
                half[0],
                step_i.map,
                step_i.layout
              );
              left_term = basis_term(
                step_i.group[g].kind,
                step_i.group[g].s,
                step_i.group[g].t,
                step_i.bbase[g][PE_IDX_W-1:0],
                3'(i),
                half[0],
                step_i.layout
              );
              for (int unsigned b = 0; b < NUM_BANKS; b++) begin
                if (value_term.hit && !value_term.scalar && value_term.bank == um_bank_t'(b)) begin
                  write_o.bank[value_term.mem][b] |= value_term.value;
                end
                if (left_term.hit && !left_term.scalar && left_term.bank == um_bank_t'(b)) begin
                  write_o.bank[left_term.mem][b] |= left_term.value;
                end
              end
              for (int unsigned c = 0; c < SCALAR_BANKS; c++) begin
                if (value_term.hit && value_term.scalar && value_term.bank == um_bank_t'(c)) begin
                  write_o.scalar[c].sel |= value_term.value.im;
                end
              end
            end
          end
        end
      end
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          write_o.bank[m][b] |= gmd_bank[m][b];
        end
      end
      for (int unsigned c = 0; c < SCALAR_BANKS; c++) begin
        write_o.scalar[c] |= gmd_scalar[c];
      end
    end
  end

endmodule
