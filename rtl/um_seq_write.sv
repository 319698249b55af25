// Write half of a step

module um_seq_write
  import um_pkg::*;
  import um_step_pkg::*;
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

  always_comb begin
    um_group_t group;
    um_pe_idx_t vbase;
    um_pe_idx_t bbase;
    um_pe_idx_t pe;
    um_bank_t bank_s;
    um_bank_t bank_t;
    um_word_t word_s;
    um_word_t word_t;
    logic [2:0] col;
    logic [2:0] row;
    logic [2:0] diag;

    group = '0;
    vbase = '0;
    bbase = '0;
    pe = '0;
    bank_s = '0;
    bank_t = '0;
    word_s = '0;
    word_t = '0;
    col = '0;
    row = '0;
    diag = '0;
    write_o = '0;
    write_o.valid = step_i.valid && (step_i.kind != STEP_STORE);
    write_o.ctx = step_i.ctx;
    write_o.kind = step_i.kind;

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

    if (step_i.kind == STEP_COMPUTE) begin
      for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
        group = step_i.group[g];
        vbase = step_i.vbase[g][PE_IDX_W-1:0];
        bbase = step_i.bbase[g][PE_IDX_W-1:0];
        if (3'(g) < step_i.count) begin
          word_s = elem_word(group.s[2:1], step_i.layout.quarter, step_i.layout.wide);
          word_t = elem_word(group.t[2:1], step_i.layout.quarter, step_i.layout.wide);

          // Pivot column
          // C2R leaves the element real. R2Z leaves the pivot and clears row t.
          bank_s = elem_bank(group.s, group.k, step_i.layout.wide);
          bank_t = elem_bank(group.t, group.k, step_i.layout.wide);
          write_o.bank[MEM_V][bank_s].word = word_s;
          write_o.bank[MEM_V][bank_s].re = from_pe(WS_X, 1'b0, vbase);
          if (group.kind == GROUP_C2R) begin
            write_o.bank[MEM_V][bank_s].im = SEL_ZERO;
          end else begin
            write_o.bank[MEM_V][bank_t].word = word_t;
            write_o.bank[MEM_V][bank_t].re   = SEL_ZERO;
            write_o.bank[MEM_V][bank_t].im   = SEL_ZERO;
          end

          // Active columns in place
          for (int unsigned j = 0; j < ORDER_MAX - 1; j++) begin
            col = group.k + 3'(j) + 3'd1;
            if (32'(group.k) + j + 1 < 32'(step_i.layout.order)) begin
              bank_s = elem_bank(group.s, col, step_i.layout.wide);
              bank_t = elem_bank(group.t, col, step_i.layout.wide);
              write_o.bank[MEM_V][bank_s].word = word_s;
              if (group.kind == GROUP_C2R) begin
                pe = vbase + PE_IDX_W'(j) + 4'd1;
                write_o.bank[MEM_V][bank_s].re = from_pe(WS_X, 1'b0, pe);
                write_o.bank[MEM_V][bank_s].im = from_pe(WS_Y, 1'b0, pe);
              end else begin
                pe = vbase + PE_IDX_W'(2 * j) + 4'd1;
                write_o.bank[MEM_V][bank_t].word = word_t;
                write_o.bank[MEM_V][bank_s].re = from_pe(WS_X, 1'b0, pe);
                write_o.bank[MEM_V][bank_t].re = from_pe(WS_Y, 1'b0, pe);
                write_o.bank[MEM_V][bank_s].im = from_pe(WS_X, 1'b0, pe + 4'd1);
                write_o.bank[MEM_V][bank_t].im = from_pe(WS_Y, 1'b0, pe + 4'd1);
              end
            end
          end

          // Basis columns in place
          for (int unsigned i = 0; i < ORDER_MAX; i++) begin
            if (i < 32'(step_i.layout.order)) begin
              bank_s = elem_bank(3'(i), group.s, step_i.layout.wide);
              bank_t = elem_bank(3'(i), group.t, step_i.layout.wide);
              word_s = elem_word(2'(i >> 1), step_i.layout.quarter, step_i.layout.wide);
              write_o.bank[MEM_L][bank_s].word = word_s;
              if (group.kind == GROUP_C2R) begin
                pe = bbase + PE_IDX_W'(i);
                write_o.bank[MEM_L][bank_s].re = from_pe(WS_X, 1'b1, pe);
                write_o.bank[MEM_L][bank_s].im = from_pe(WS_Y, 1'b1, pe);
              end else begin
                pe = bbase + PE_IDX_W'(2 * i);
                write_o.bank[MEM_L][bank_t].word = word_s;
                write_o.bank[MEM_L][bank_s].re = from_pe(WS_X, 1'b1, pe);
                write_o.bank[MEM_L][bank_t].re = from_pe(WS_Y, 1'b1, pe);
                write_o.bank[MEM_L][bank_s].im = from_pe(WS_X, 1'b1, pe + 4'd1);
                write_o.bank[MEM_L][bank_t].im = from_pe(WS_Y, 1'b1, pe + 4'd1);
              end
            end
          end
        end
      end
    end
  end

endmodule
