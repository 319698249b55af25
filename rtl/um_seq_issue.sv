// Issue half of a step

module um_seq_issue
  import um_pkg::*;
  import um_step_pkg::*;
(
    input  um_flight_t     step_i,
    output um_step_issue_t issue_o,
    output logic           conflict_o
);

  always_comb begin
    logic       [NUM_BANKS-1:0] vclaimed;
    logic       [NUM_BANKS-1:0] lclaimed;
    logic       [NUM_BANKS-1:0] vgroup;
    logic       [NUM_BANKS-1:0] lgroup;
    um_group_t                  group;
    um_pe_idx_t                 vbase;
    um_pe_idx_t                 bbase;
    um_pe_idx_t                 pe;
    um_bank_t                   bank_s;
    um_bank_t                   bank_t;
    logic       [          2:0] col;

    group = '0;
    vbase = '0;
    bbase = '0;
    pe = '0;
    bank_s = '0;
    bank_t = '0;
    col = '0;
    vgroup = '0;
    lgroup = '0;
    issue_o = '0;
    issue_o.ctx = step_i.ctx;
    issue_o.kind = step_i.kind;
    issue_o.index = step_i.index;
    issue_o.last = step_i.last;
    conflict_o = 1'b0;
    vclaimed = '0;
    lclaimed = '0;

    // Read one row pair of every bank
    if (step_i.valid && step_i.kind == STEP_STORE) begin
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          issue_o.bank[m][b].en   = 1'b1;
          issue_o.bank[m][b].word = step_i.layout.quarter | WORD_W'(step_i.index);
        end
      end
    end

    if (step_i.valid && step_i.kind == STEP_COMPUTE) begin
      for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
        group  = step_i.group[g];
        vbase  = step_i.vbase[g][PE_IDX_W-1:0];
        bbase  = step_i.bbase[g][PE_IDX_W-1:0];
        vgroup = '0;
        lgroup = '0;
        if (3'(g) < step_i.count) begin
          // Pivot vectoring
          bank_s = elem_bank(group.s, group.k, step_i.layout.wide);
          bank_t = elem_bank(group.t, group.k, step_i.layout.wide);
          issue_o.vpe[vbase].ctrl = '{
              valid: 1'b1,
              op: PE_CVEC,
              dsrc: DSRC_LOCK,
              dir_pe: '0,
              mirror: 1'b0,
              half: 1'b0
          };
          issue_o.vpe[vbase].x = '{kind: SRC_V, bank: bank_s, im: 1'b0};
          if (group.kind == GROUP_C2R) begin
            issue_o.vpe[vbase].y = '{kind: SRC_V, bank: bank_s, im: 1'b1};
          end else begin
            issue_o.vpe[vbase].y = '{kind: SRC_V, bank: bank_t, im: 1'b0};
          end
          issue_o.bank[MEM_V][bank_s] = '{
              en: 1'b1,
              word: elem_word(group.s[2:1], step_i.layout.quarter, step_i.layout.wide)
          };
          vgroup[bank_s] = 1'b1;
          if (group.kind == GROUP_R2Z) begin
            issue_o.bank[MEM_V][bank_t] = '{
                en: 1'b1,
                word: elem_word(group.t[2:1], step_i.layout.quarter, step_i.layout.wide)
            };
            vgroup[bank_t] = 1'b1;
          end

          // Lockstep rotations of the active columns
          for (int unsigned j = 0; j < ORDER_MAX - 1; j++) begin
            col = group.k + 3'(j) + 3'd1;
            if (32'(group.k) + j + 1 < 32'(step_i.layout.order)) begin
              bank_s = elem_bank(group.s, col, step_i.layout.wide);
              bank_t = elem_bank(group.t, col, step_i.layout.wide);
              issue_o.bank[MEM_V][bank_s] = '{
                  en: 1'b1,
                  word: elem_word(group.s[2:1], step_i.layout.quarter, step_i.layout.wide)
              };
              vgroup[bank_s] = 1'b1;
              if (group.kind == GROUP_C2R) begin
                pe = vbase + PE_IDX_W'(j) + 4'd1;
                issue_o.vpe[pe].ctrl = '{
                    valid: 1'b1,
                    op: PE_CROT,
                    dsrc: DSRC_LOCK,
                    dir_pe: vbase,
                    mirror: 1'b0,
                    half: 1'b0
                };
                issue_o.vpe[pe].x = '{kind: SRC_V, bank: bank_s, im: 1'b0};
                issue_o.vpe[pe].y = '{kind: SRC_V, bank: bank_s, im: 1'b1};
              end else begin
                issue_o.bank[MEM_V][bank_t] = '{
                    en: 1'b1,
                    word: elem_word(group.t[2:1], step_i.layout.quarter, step_i.layout.wide)
                };
                vgroup[bank_t] = 1'b1;
                for (int unsigned part = 0; part < 2; part++) begin
                  pe = vbase + PE_IDX_W'(2 * j + part) + 4'd1;
                  issue_o.vpe[pe].ctrl = '{
                      valid: 1'b1,
                      op: PE_CROT,
                      dsrc: DSRC_LOCK,
                      dir_pe: vbase,
                      mirror: 1'b0,
                      half: 1'b0
                  };
                  issue_o.vpe[pe].x = '{kind: SRC_V, bank: bank_s, im: part[0]};
                  issue_o.vpe[pe].y = '{kind: SRC_V, bank: bank_t, im: part[0]};
                end
              end
            end
          end

          // Basis columns
          // C2R replays its directions mirrored on column s. R2Z rotates the
          // pair of columns (s, t) as it rotates the rows.
          for (int unsigned i = 0; i < ORDER_MAX; i++) begin
            if (i < 32'(step_i.layout.order)) begin
              bank_s = elem_bank(3'(i), group.s, step_i.layout.wide);
              bank_t = elem_bank(3'(i), group.t, step_i.layout.wide);
              issue_o.bank[MEM_L][bank_s] = '{
                  en: 1'b1,
                  word: elem_word(2'(i >> 1), step_i.layout.quarter, step_i.layout.wide)
              };
              lgroup[bank_s] = 1'b1;
              if (group.kind == GROUP_C2R) begin
                pe = bbase + PE_IDX_W'(i);
                issue_o.bpe[pe].ctrl = '{
                    valid: 1'b1,
                    dsrc: DSRC_LOCK,
                    dir_pe: vbase,
                    mirror: 1'b1
                };
                issue_o.bpe[pe].x = '{kind: SRC_L, bank: bank_s, im: 1'b0};
                issue_o.bpe[pe].y = '{kind: SRC_L, bank: bank_s, im: 1'b1};
              end else begin
                issue_o.bank[MEM_L][bank_t] = '{
                    en: 1'b1,
                    word: elem_word(2'(i >> 1), step_i.layout.quarter, step_i.layout.wide)
                };
                lgroup[bank_t] = 1'b1;
                for (int unsigned part = 0; part < 2; part++) begin
                  pe = bbase + PE_IDX_W'(2 * i + part);
                  issue_o.bpe[pe].ctrl = '{
                      valid: 1'b1,
                      dsrc: DSRC_LOCK,
                      dir_pe: vbase,
                      mirror: 1'b0
                  };
                  issue_o.bpe[pe].x = '{kind: SRC_L, bank: bank_s, im: part[0]};
                  issue_o.bpe[pe].y = '{kind: SRC_L, bank: bank_t, im: part[0]};
                end
              end
            end
          end
        end

        // Flag a bank claimed by two groups
        conflict_o |= ((vgroup & vclaimed) != '0) || ((lgroup & lclaimed) != '0);
        vclaimed |= vgroup;
        lclaimed |= lgroup;
      end
    end
  end

endmodule
