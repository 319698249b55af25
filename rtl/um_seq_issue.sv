// Issue half of a step

module um_seq_issue
  import um_pkg::*;
  import um_step_pkg::*;
  import um_seq_gmd_pkg::*;
  import um_seq_gen_pkg::*;
(
    input  um_flight_t     step_i,
    output um_step_issue_t issue_o,
    output logic           conflict_o
);

  typedef logic [NUM_BANKS-1:0] bank_mask_t;

  // Value PE p of a group, or nothing outside its PE range
  // The vectoring PE comes first, then the rotations of the active columns in
  // position order (two per column for R2Z, real part first). Groups of one
  // PE per column place the PEs in position order from their first position.
  function automatic um_vpe_step_t vpe_field(um_group_t group, um_pe_idx_t vbase, um_pe_idx_t pe,
                                             um_map_t map, logic [3:0] order, logic wide);
    um_vpe_step_t       field;
    um_pe_idx_t         offset;
    um_pe_idx_t         slot;
    logic               part;
    logic         [2:0] position;
    logic         [2:0] col;
    um_bank_t           bank_s;
    um_bank_t           bank_t;
    field  = '0;
    offset = pe - vbase;
    if (pe < vbase || {1'b0, offset} >= group_vpes(group.kind, group.k, order)) begin
      return field;
    end
    slot = offset - 4'd1;
    part = 1'b0;
    case (group.kind)
      GROUP_C2R: position = (offset == '0) ? group.k : group.k + offset[2:0];
      GROUP_R2Z: begin
        position = (offset == '0) ? group.k : group.k + slot[3:1] + 3'd1;
        part = slot[0];
      end
      default:   position = group_first(group.kind, group.k) + offset[2:0];
    endcase
    col = map[position];
    bank_s = elem_bank(group.s, col, wide);
    bank_t = elem_bank(group.t, col, wide);
    field.ctrl = '{
        valid: 1'b1,
        op: PE_CVEC,
        dsrc: DSRC_LOCK,
        dir_pe: '0,
        mirror: 1'b0,
        half: 1'b0
    };
    field.x = '{kind: SRC_V, bank: bank_s, im: 1'b0};
    field.y = '{kind: SRC_V, bank: bank_s, im: 1'b1};
    case (group.kind)
      GROUP_C2R: begin
        if (offset != '0) begin
          field.ctrl.op = PE_CROT;
          field.ctrl.dir_pe = vbase;
        end
      end
      GROUP_R2Z: begin
        if (offset == '0) begin
          field.y = '{kind: SRC_V, bank: bank_t, im: 1'b0};
        end else begin
          field.ctrl.op = PE_CROT;
          field.ctrl.dir_pe = vbase;
          field.x = '{kind: SRC_V, bank: bank_s, im: part};
          field.y = '{kind: SRC_V, bank: bank_t, im: part};
        end
      end
      GROUP_NRM, GROUP_NRMF: begin
        field.x = '{kind: SRC_P, bank: bank_s, im: 1'b0};
        field.y = '{kind: SRC_P, bank: bank_t, im: 1'b0};
      end
      GROUP_DPRE: begin
        field.ctrl.op = PE_PRE;
        field.x = '{kind: SRC_SCALAR, bank: BANK_W'(col), im: 1'b0};
        field.y = '{kind: SRC_P, bank: bank_s, im: 1'b0};
      end
      GROUP_DHGM: begin
        field.ctrl.op = PE_HGM;
        field.x = '{kind: SRC_P, bank: bank_s, im: 1'b0};
        field.y = '{kind: SRC_P, bank: bank_s, im: 1'b1};
      end
      default: ;
    endcase
    return field;
  endfunction

  // Basis PE p of a group, or nothing outside its PE range
  // C2R replays its directions mirrored on column s, one PE per row. R2Z
  // rotates the pair of columns (s, t), two PEs per row.
  function automatic um_bpe_step_t bpe_field(um_group_kind_e kind, logic [2:0] s, logic [2:0] t,
                                             um_pe_idx_t vbase, um_pe_idx_t bbase, um_pe_idx_t pe,
                                             logic [3:0] order, logic wide);
    um_bpe_step_t       field;
    um_pe_idx_t         offset;
    logic         [2:0] row;
    logic               part;
    field  = '0;
    offset = pe - bbase;
    if (pe < bbase || {1'b0, offset} >= group_bpes(kind, order)) begin
      return field;
    end
    if (kind == GROUP_C2R) begin
      row  = offset[2:0];
      part = 1'b0;
    end else begin
      row  = offset[3:1];
      part = offset[0];
    end
    field.ctrl = '{
        valid: 1'b1,
        dsrc: DSRC_LOCK,
        dir_pe: vbase,
        mirror: kind == GROUP_C2R,
        zpass: 1'b0
    };
    if (kind == GROUP_C2R) begin
      field.x = '{kind: SRC_L, bank: elem_bank(row, s, wide), im: 1'b0};
      field.y = '{kind: SRC_L, bank: elem_bank(row, s, wide), im: 1'b1};
    end else begin
      field.x = '{kind: SRC_L, bank: elem_bank(row, s, wide), im: part};
      field.y = '{kind: SRC_L, bank: elem_bank(row, t, wide), im: part};
    end
    return field;
  endfunction

  // Operand source of a GMD operand
  function automatic um_src_t opd_src(um_opd_t opd, logic wide);
    um_bank_t bank;
    bank = elem_bank(opd.row, opd.col, wide);
    case (opd.kind)
      OPD_V:   return '{kind: SRC_V, bank: bank, im: opd.im};
      OPD_L:   return '{kind: SRC_L, bank: bank, im: opd.im};
      OPD_P:   return '{kind: SRC_P, bank: bank, im: opd.im};
      OPD_S:   return '{kind: SRC_SCALAR, bank: BANK_W'(opd.entry[SCALAR_BANK_W-1:0]), im: 1'b0};
      default: return '{kind: SRC_ZERO, bank: '0, im: 1'b0};
    endcase
  endfunction

  um_layout_t layout;
  logic compute;
  um_group_desc_t [MAX_GROUPS-1:0] desc;
  logic [MAX_GROUPS-1:0] gmd_active;
  logic [NUM_MEMS-1:0][NUM_BANKS-1:0] gmd_rd;
  um_word_t [NUM_MEMS-1:0][NUM_BANKS-1:0] gmd_word;
  logic [SCALAR_BANKS-1:0] gmd_srd;
  logic [SCALAR_BANKS-1:0][SCALAR_HI_W-1:0] gmd_shi;
  logic [MAX_GROUPS-1:0] active;
  bank_mask_t [MAX_GROUPS-1:0] v_s, v_t, l_s, l_t, p_s, p_t;
  logic [MAX_GROUPS-1:0][SCALAR_BANKS-1:0] scalar_rd;
  um_word_t [MAX_GROUPS-1:0] word_s, word_t;
  um_word_t [MAX_GROUPS-1:0][NUM_BANKS-1:0] lword_s, lword_t;

  logic unused_decide;
  assign unused_decide = ^{step_i.decide, step_i.gmd};

  assign layout = step_i.layout;
  assign compute = step_i.valid && (step_i.kind == STEP_COMPUTE);

  // Claim the banks of each group
  // Every bank field below has one AND-OR writer over the groups, because
  // the packer never lets two groups claim one bank.
  always_comb begin
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      um_group_t    group;
      um_col_mask_t cols;
      bank_mask_t   rows_s;
      bank_mask_t   rows_t;
      bank_mask_t   cols_s;
      bank_mask_t   cols_t;
      group = step_i.group[g];
      active[g] = compute && (3'(g) < step_i.count);
      cols = map_cols(step_i.map, group_first(group.kind, group.k), layout.order);
      rows_s = row_banks(group.s, cols, layout.wide);
      rows_t = row_banks(group.t, cols, layout.wide);
      cols_s = col_banks(group.s, layout.order, layout.wide);
      cols_t = col_banks(group.t, layout.order, layout.wide);
      v_s[g] = '0;
      v_t[g] = '0;
      l_s[g] = '0;
      l_t[g] = '0;
      p_s[g] = '0;
      p_t[g] = '0;
      scalar_rd[g] = '0;
      if (active[g]) begin
        case (group.kind)
          GROUP_C2R: begin
            v_s[g] = rows_s;
            l_s[g] = cols_s;
          end
          GROUP_R2Z: begin
            v_s[g] = rows_s;
            v_t[g] = rows_t;
            l_s[g] = cols_s;
            l_t[g] = cols_t;
          end
          GROUP_MAG, GROUP_DMAG: v_s[g] = rows_s;
          GROUP_NRM, GROUP_NRMF: begin
            p_s[g] = rows_s;
            p_t[g] = rows_t;
          end
          GROUP_DPRE: begin
            p_s[g] = rows_s;
            scalar_rd[g] = cols;
          end
          GROUP_DHGM: p_s[g] = rows_s;
          default: ;
        endcase
      end
      word_s[g] = elem_word(group.s[2:1], layout.quarter, layout.wide);
      word_t[g] = elem_word(group.t[2:1], layout.quarter, layout.wide);
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        logic [1:0] pair_s;
        logic [1:0] pair_t;
        pair_s = 2'((3'(b) - group.s) >> 1);
        pair_t = 2'((3'(b) - group.t) >> 1);
        lword_s[g][b] = elem_word(pair_s, layout.quarter, layout.wide);
        lword_t[g][b] = elem_word(pair_t, layout.quarter, layout.wide);
      end
    end
  end

  // Reads of the GMD groups
  // Several lanes can read one element or entry, always at the same word.
  always_comb begin
    um_opd_t [2:0] opd;
    gmd_rd   = '0;
    gmd_word = '0;
    gmd_srd  = '0;
    gmd_shi  = '0;
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      gmd_active[g] = active[g] && desc_group(step_i.group[g].kind);
      desc[g] = group_desc(step_i.group[g], layout.order);
      for (int unsigned p = 0; p < NUM_VPE + NUM_BPE; p++) begin
        opd = '0;
        if (p < NUM_VPE && desc[g].v[p%NUM_VPE].valid) begin
          opd = {desc[g].v[p%NUM_VPE].z, desc[g].v[p%NUM_VPE].y, desc[g].v[p%NUM_VPE].x};
        end else if (p >= NUM_VPE && desc[g].b[p%NUM_BPE].valid) begin
          opd = {um_opd_t'('0), desc[g].b[p%NUM_BPE].y, desc[g].b[p%NUM_BPE].x};
        end
        for (int unsigned o = 0; o < 3; o++) begin
          if (gmd_active[g]) begin
            case (opd[o].kind)
              OPD_V, OPD_L, OPD_P: begin
                gmd_rd[opd[o].kind-OPD_V][elem_bank(opd[o].row, opd[o].col, layout.wide)] = 1'b1;
                gmd_word[opd[o].kind-OPD_V][elem_bank(opd[o].row, opd[o].col, layout.wide)] =
                    elem_word(opd[o].row[2:1], layout.quarter, layout.wide);
              end
              OPD_S: begin
                gmd_srd[opd[o].entry[SCALAR_BANK_W-1:0]] = 1'b1;
                gmd_shi[opd[o].entry[SCALAR_BANK_W-1:0]] =
                    opd[o].entry[SCALAR_IDX_W-1:SCALAR_BANK_W];
              end
              default: ;
            endcase
          end
        end
      end
    end
  end

  // Bank reads
  always_comb begin
    um_vpe_step_t vfield;
    um_bpe_step_t bfield;
    vfield = '0;
    bfield = '0;
    issue_o = '0;
    issue_o.ctx = step_i.ctx;
    issue_o.kind = step_i.kind;
    issue_o.index = step_i.index;
    issue_o.last = step_i.last;

    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        issue_o.bank[m][b].en = step_i.valid && (step_i.kind == STEP_STORE);
        issue_o.bank[m][b].word = (step_i.valid && step_i.kind == STEP_STORE)
            ? (layout.quarter | WORD_W'(step_i.index)) : '0;
      end
      for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
        issue_o.bank[MEM_V][b].en |= v_s[g][b] | v_t[g][b];
        issue_o.bank[MEM_V][b].word |= ({WORD_W{v_s[g][b]}} & word_s[g])
                                     | ({WORD_W{v_t[g][b]}} & word_t[g]);
        issue_o.bank[MEM_P][b].en |= p_s[g][b] | p_t[g][b];
        issue_o.bank[MEM_P][b].word |= ({WORD_W{p_s[g][b]}} & word_s[g])
                                     | ({WORD_W{p_t[g][b]}} & word_t[g]);
        issue_o.bank[MEM_L][b].en |= l_s[g][b] | l_t[g][b];
        issue_o.bank[MEM_L][b].word |= ({WORD_W{l_s[g][b]}} & lword_s[g][b])
                                     | ({WORD_W{l_t[g][b]}} & lword_t[g][b]);
      end
    end
    for (int unsigned c = 0; c < SCALAR_BANKS; c++) begin
      for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
        issue_o.scalar[c].en |= scalar_rd[g][c];
      end
    end
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        issue_o.bank[m][b].en |= gmd_rd[m][b];
        issue_o.bank[m][b].word |= gmd_word[m][b];
      end
    end
    for (int unsigned c = 0; c < SCALAR_BANKS; c++) begin
      issue_o.scalar[c].en |= gmd_srd[c];
      issue_o.scalar[c].hi |= gmd_shi[c];
    end

    // PE controls and operands
    // Each PE takes the fields of the one group whose PE range holds it.
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
        if (active[g] && !gmd_active[g]) begin
          issue_o.vpe[p] |= vpe_field(
              step_i.group[g],
              step_i.vbase[g][PE_IDX_W-1:0],
              PE_IDX_W'(p),
              step_i.map,
              layout.order,
              layout.wide
          );
        end
      end
    end
    // GMD lanes from the group's PE base, rotations following its first lane
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      for (int unsigned p = 0; p < NUM_VPE; p++) begin
        if (gmd_active[g] && desc[g].v[p].valid) begin
          vfield = '{
              ctrl: '{
                  valid: 1'b1,
                  op: desc[g].v[p].op,
                  dsrc: DSRC_LOCK,
                  dir_pe: (desc[g].v[p].op == PE_CROT) ? step_i.vbase[g][PE_IDX_W-1:0] : '0,
                  mirror: 1'b0,
                  half: desc[g].v[p].half
              },
              x: opd_src(desc[g].v[p].x, layout.wide),
              y: opd_src(desc[g].v[p].y, layout.wide),
              z: opd_src(desc[g].v[p].z, layout.wide),
              dir_bank: '0
          };
          issue_o.vpe[PE_IDX_W'(step_i.vbase[g]+PE_COUNT_W'(p))] |= vfield;
        end
      end
      for (int unsigned p = 0; p < NUM_BPE; p++) begin
        if (gmd_active[g] && desc[g].b[p].valid) begin
          bfield = '{
              ctrl: '{
                  valid: 1'b1,
                  dsrc: DSRC_LOCK,
                  dir_pe: step_i.vbase[g][PE_IDX_W-1:0],
                  mirror: 1'b0,
                  zpass: 1'b0
              },
              x: opd_src(desc[g].b[p].x, layout.wide),
              y: opd_src(desc[g].b[p].y, layout.wide),
              dir_bank: '0
          };
          issue_o.bpe[PE_IDX_W'(step_i.bbase[g]+PE_COUNT_W'(p))] |= bfield;
        end
      end
    end

    for (int unsigned p = 0; p < NUM_BPE; p++) begin
      for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
        if (active[g] && !gmd_active[g]) begin
          issue_o.bpe[p] |= bpe_field(
              step_i.group[g].kind,
              step_i.group[g].s,
              step_i.group[g].t,
              step_i.vbase[g][PE_IDX_W-1:0],
              step_i.bbase[g][PE_IDX_W-1:0],
              PE_IDX_W'(p),
              layout.order,
              layout.wide
          );
        end
      end
    end
  end

  // Flag a bank claimed twice
  always_comb begin
    conflict_o = 1'b0;
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      conflict_o |= ((v_s[g] & v_t[g]) != '0) || ((l_s[g] & l_t[g]) != '0)
                 || ((p_s[g] & p_t[g]) != '0);
      for (int unsigned h = g + 1; h < MAX_GROUPS; h++) begin
        conflict_o |= (((v_s[g] | v_t[g]) & (v_s[h] | v_t[h])) != '0)
                   || (((l_s[g] | l_t[g]) & (l_s[h] | l_t[h])) != '0)
                   || (((p_s[g] | p_t[g]) & (p_s[h] | p_t[h])) != '0)
                   || ((scalar_rd[g] & scalar_rd[h]) != '0);
      end
    end
  end

endmodule
