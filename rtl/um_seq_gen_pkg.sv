// Sequence generator

package um_seq_gen_pkg;

  import um_pkg::*;
  import um_step_pkg::*;
  import um_step_desc_pkg::*;
  import um_seq_gmd_pkg::*;
  import um_seq_evd_pkg::*;

  // Everything a group uses, with its columns taken through the map
  // Value and right-basis elements share one pending bit per (row, column),
  // because no sequence needs them apart.
  function automatic um_group_use_t group_use(logic valid, um_group_t group, um_map_t map,
                                              logic [3:0] order, logic wide, logic gmd);
    um_group_use_t usage;
    um_col_mask_t  cols;
    if (gmd_group(group.kind)) begin
      return gmd_use(valid, group, order, wide);
    end
    if (evd_group(group.kind)) begin
      return evd_use(valid, group, order, wide);
    end
    usage = '0;
    usage.valid = valid;
    cols = map_cols(map, group_first(group.kind, group.k), order);
    usage.vpes = group_vpes(group.kind, group.k, order);
    usage.bpes = group_bpes(group.kind, order);
    usage.touch = row_elems(group.s, cols);
    case (group.kind)
      GROUP_C2R: begin
        usage.vbanks = row_banks(group.s, cols, wide);
        usage.lbanks = col_banks(group.s, order, wide);
      end
      GROUP_R2Z: begin
        usage.vbanks = row_banks(group.s, cols, wide) | row_banks(group.t, cols, wide);
        usage.lbanks = col_banks(group.s, order, wide) | col_banks(group.t, order, wide);
        usage.touch |= row_elems(group.t, cols);
      end
      GROUP_MAG, GROUP_DMAG: begin
        usage.vbanks = row_banks(group.s, cols, wide);
        usage.pbanks = row_banks(group.s, cols, wide);
      end
      GROUP_NRM: begin
        usage.pbanks = row_banks(group.s, cols, wide) | row_banks(group.t, cols, wide);
        usage.touch |= row_elems(group.t, cols);
      end
      GROUP_NRMF: begin
        usage.pbanks = row_banks(group.s, cols, wide) | row_banks(group.t, cols, wide);
        usage.sbanks = cols;
        usage.stouch = SCALARS_PER_CTX'(cols);
        usage.touch |= row_elems(group.t, cols);
      end
      GROUP_DPRE, GROUP_DHGM: begin
        usage.pbanks = row_banks(group.s, cols, wide);
        usage.sbanks = cols;
        usage.stouch = SCALARS_PER_CTX'(cols);
      end
      default: begin
        usage.valid = 1'b0;
      end
    endcase
    if (gmd && g_write(group, order)) begin
      usage.sbanks[group.k+3'd1] = 1'b1;
      usage.stouch[log_entry(group.k)] = 1'b1;
    end
    return usage;
  endfunction

  // Descriptor of a GMD or EVD group
  function automatic um_group_desc_t group_desc(um_group_t group, logic [3:0] order);
    if (evd_group(group.kind)) begin
      return evd_desc(group, order);
    end
    return gmd_desc(group, order);
  endfunction

  // Description of a QRD or sorted-QRD group, its columns taken through the map
  // The vectoring lane comes first, then the rotations of the active columns
  // in position order, two per column for R2Z with the real part first.
  // Groups of one lane per column place the lanes in position order from
  // their first position. In a GMD job, the left group that writes b_kk for
  // the last time also writes G_k.
  function automatic um_group_desc_t qrd_desc(um_group_t group, um_map_t map, logic [3:0] order,
                                              logic gmd);
    um_group_desc_t       desc;
    um_lane_t             lane;
    logic           [4:0] position;
    logic           [2:0] col;
    logic           [2:0] row;
    logic                 part;
    desc = '0;
    for (int unsigned l = 0; l < NUM_VPE; l++) begin
      // Position and part of lane l
      if (group.kind == GROUP_R2Z && l != 0) begin
        position = {2'b0, group.k} + 5'((l + 1) / 2);
        part = (l % 2 == 0);
      end else begin
        position = {2'b0, group_first(group.kind, group.k)} + 5'(l);
        part = 1'b0;
      end
      col  = map[position[2:0]];
      lane = '0;
      case (group.kind)
        GROUP_C2R: begin
          lane = lane_op(
              (l == 0) ? PE_CVEC : PE_CROT,
              opd_elem(
                  OPD_V, group.s, col, 1'b0
              ),
              opd_elem(
                  OPD_V, group.s, col, 1'b1
              ),
              '0
          );
          lane.xd = lane.x;
          lane.yd = (l == 0) ? '0 : lane.y;
        end
        GROUP_R2Z: begin
          lane = lane_op(
              (l == 0) ? PE_CVEC : PE_CROT,
              opd_elem(
                  OPD_V, group.s, col, part
              ),
              opd_elem(
                  OPD_V, group.t, col, part
              ),
              '0
          );
          lane.xd = lane.x;
          lane.yd = (l == 0) ? '0 : lane.y;
        end
        GROUP_MAG, GROUP_DMAG: begin
          lane = lane_op(PE_CVEC, opd_elem(OPD_V, group.s, col, 1'b0),
                         opd_elem(OPD_V, group.s, col, 1'b1), '0);
          lane.xd = opd_elem(OPD_P, group.s, col, 1'b0);
        end
        GROUP_NRM, GROUP_NRMF: begin
          lane = lane_op(PE_CVEC, opd_elem(OPD_P, group.s, col, 1'b0),
                         opd_elem(OPD_P, group.t, col, 1'b0), '0);
          lane.xd = (group.kind == GROUP_NRM) ? lane.x : opd_entry({2'b00, col});
        end
        GROUP_DPRE: begin
          lane = lane_op(PE_PRE, opd_entry({2'b00, col}), opd_elem(OPD_P, group.s, col, 1'b0), '0);
          lane.xd = lane.y;
          lane.yd = opd_elem(OPD_P, group.s, col, 1'b1);
        end
        GROUP_DHGM: begin
          lane = lane_op(PE_HGM, opd_elem(OPD_P, group.s, col, 1'b0),
                         opd_elem(OPD_P, group.s, col, 1'b1), '0);
          lane.xd = opd_entry({2'b00, col});
        end
        default: ;
      endcase
      if (position < {1'b0, order}) begin
        desc.v[l] = lane;
      end
    end

    // Pivot element of C2R and R2Z
    if (group.kind inside {GROUP_C2R, GROUP_R2Z}) begin
      desc.clear =
          opd_elem(OPD_V, (group.kind == GROUP_R2Z) ? group.t : group.s, map[group.k], 1'b0);
      desc.clear_re = (group.kind == GROUP_R2Z);
      desc.clear_im = 1'b1;
    end
    if (gmd && g_write(group, order)) begin
      desc.v[0].xs  = opd_entry(log_entry(group.k));
      desc.v[0].tag = GMD_SRC_G;
    end

    // Left basis, mirrored for C2R, one lane per row or per row and part
    for (int unsigned l = 0; l < NUM_BPE; l++) begin
      row  = (group.kind == GROUP_C2R) ? 3'(l) : 3'(l / 2);
      part = (group.kind == GROUP_R2Z) && (l % 2 == 1);
      if (group.kind == GROUP_C2R && l < ORDER_MAX && 32'(l) < 32'(order)) begin
        desc.b[l] = '{
            valid: 1'b1,
            x: opd_elem(OPD_L, row, group.s, 1'b0),
            y: opd_elem(OPD_L, row, group.s, 1'b1),
            zpass: 1'b0,
            dsrc: DSRC_LOCK,
            dir_entry: '0,
            mirror: 1'b1
        };
      end
      if (group.kind == GROUP_R2Z && l / 2 < 32'(order)) begin
        desc.b[l] = '{
            valid: 1'b1,
            x: opd_elem(OPD_L, row, group.s, part),
            y: opd_elem(OPD_L, row, group.t, part),
            zpass: 1'b0,
            dsrc: DSRC_LOCK,
            dir_entry: '0,
            mirror: 1'b0
        };
      end
    end
    return desc;
  endfunction

  // Description of any group of a step
  function automatic um_group_desc_t step_desc(um_group_t group, um_map_t map, logic [3:0] order,
                                               logic gmd);
    if (desc_group(group.kind)) begin
      return group_desc(group, order);
    end
    return qrd_desc(group, map, order, gmd);
  endfunction

  // Segments that the GMD generator runs
  function automatic logic gmd_seg(um_seg_e seg);
    return seg inside {SEG_BIDIAG, SEG_RTREE, SEG_LOG, SEG_MEAN, SEG_EQUALIZE};
  endfunction

  // Next group of a sequence and the state after it
  // Nothing is emitted in SEG_DECIDE and SEG_DONE, so a pack stops there.
  function automatic um_gen_step_t gen_step(um_gen_t state, logic [3:0] order);
    um_gen_step_t       result;
    logic         [2:0] last_row;
    logic         [3:0] length;
    logic         [6:0] entry;
    logic               sorted;
    logic               gmd;
    last_row = 3'(order - 4'd1);
    length = order - {1'b0, state.k};
    entry = TREE_TABLE[length][state.pair];
    sorted = (state.mode == MODE_SQRD);
    gmd = (state.mode == MODE_GMD);
    result = '0;
    result.next = state;
    if (gmd_seg(state.seg)) begin
      return gmd_gen_step(state, order);
    end
    if (state.mode == MODE_EVD) begin
      return evd_gen_step(state, order);
    end
    case (state.seg)
      // Magnitudes of row r
      SEG_MAG: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_MAG, k: 3'd0, s: state.row, t: state.row};
        if (state.row == last_row) begin
          result.next.seg  = SEG_NORM;
          result.next.pair = '0;
        end else begin
          result.next.row = state.row + 3'd1;
        end
      end

      // Norm tree over all rows, the last pair writing the scalar file
      SEG_NORM: begin
        entry = TREE_TABLE[order][state.pair];
        result.valid = 1'b1;
        result.group = '{
            kind: entry[6] ? GROUP_NRMF : GROUP_NRM,
            k: 3'd0,
            s: entry[5:3],
            t: entry[2:0]
        };
        if (entry[6]) begin
          result.next.seg = SEG_DECIDE;
          result.next.k   = '0;
        end else begin
          result.next.pair = state.pair + 3'd1;
        end
      end

      // C2R rows of column step k
      SEG_C2R: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_C2R, k: state.k, s: state.row, t: state.row};
        if (state.row != last_row) begin
          result.next.row = state.row + 3'd1;
        end else if (state.k == last_row) begin
          result.next.seg = gmd ? SEG_RANK : SEG_DONE;
        end else begin
          result.next.seg  = SEG_TREE;
          result.next.pair = '0;
        end
      end

      // R2Z tree of column step k
      SEG_TREE: begin
        result.valid = 1'b1;
        result.group = '{
            kind: GROUP_R2Z,
            k: state.k,
            s: state.k + entry[5:3],
            t: state.k + entry[2:0]
        };
        if (!entry[6]) begin
          result.next.pair = state.pair + 3'd1;
        end else if (sorted && {1'b0, state.k} + 4'd3 <= order) begin
          result.next.seg = SEG_DMAG;
        end else if (gmd) begin
          result.next.seg = SEG_BIDIAG;
          result.next.row = state.k + 3'd1;
        end else begin
          result.next.seg = SEG_C2R;
          result.next.k   = state.k + 3'd1;
          result.next.row = state.k + 3'd1;
        end
      end

      // Norm downdate of the columns after position k
      SEG_DMAG: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_DMAG, k: state.k, s: state.k, t: state.k};
        result.next.seg = SEG_DPRE;
      end
      SEG_DPRE: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_DPRE, k: state.k, s: state.k, t: state.k};
        result.next.seg = SEG_DHGM;
      end
      SEG_DHGM: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_DHGM, k: state.k, s: state.k, t: state.k};
        result.next.seg = SEG_DECIDE;
        result.next.k = state.k + 3'd1;
      end

      default: begin
        result.valid = 1'b0;
      end
    endcase
    return result;
  endfunction

  // Groups of a step taken in order while PEs, banks, elements and entries allow
  // Groups are taken without gaps, so the PE sums and the claimed masks are
  // prefixes over the candidates and need no chain through the fit result.
  typedef struct packed {
    logic [2:0]                    count;
    um_pe_count_t [MAX_GROUPS-1:0] vbase;
    um_pe_count_t [MAX_GROUPS-1:0] bbase;
    um_elem_mask_t                 touch;
    um_scalar_mask_t               stouch;
    um_dir_mask_t                  dtouch;
  } um_fit_t;

  function automatic um_fit_t fit_groups(um_group_use_t [MAX_GROUPS-1:0] usage);
    um_fit_t                            fit;
    logic            [    PE_COUNT_W:0] vsum;
    logic            [    PE_COUNT_W:0] bsum;
    logic            [   NUM_BANKS-1:0] vclaimed;
    logic            [   NUM_BANKS-1:0] lclaimed;
    logic            [   NUM_BANKS-1:0] pclaimed;
    logic            [SCALAR_BANKS-1:0] sclaimed;
    logic            [   DIR_BANKS-1:0] dclaimed;
    um_elem_mask_t                      written;
    um_scalar_mask_t                    swritten;
    um_dir_mask_t                       dwritten;
    logic                               open;
    fit = '0;
    vsum = '0;
    bsum = '0;
    vclaimed = '0;
    lclaimed = '0;
    pclaimed = '0;
    sclaimed = '0;
    dclaimed = '0;
    written = '0;
    swritten = '0;
    dwritten = '0;
    open = 1'b1;
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      logic [PE_COUNT_W:0] vnext;
      logic [PE_COUNT_W:0] bnext;
      vnext = vsum + (PE_COUNT_W + 1)'(usage[g].vpes);
      bnext = bsum + (PE_COUNT_W + 1)'(usage[g].bpes);
      open = open && usage[g].valid
          && (vnext <= (PE_COUNT_W + 1)'(NUM_VPE))
          && (bnext <= (PE_COUNT_W + 1)'(NUM_BPE))
          && ((usage[g].vbanks & vclaimed) == '0)
          && ((usage[g].lbanks & lclaimed) == '0)
          && ((usage[g].pbanks & pclaimed) == '0)
          && ((usage[g].sbanks & sclaimed) == '0)
          && ((usage[g].dbanks & dclaimed) == '0)
          && ((usage[g].touch & written) == '0)
          && ((usage[g].stouch & swritten) == '0)
          && ((usage[g].dtouch & dwritten) == '0);
      if (open) begin
        fit.vbase[g] = vsum[PE_COUNT_W-1:0];
        fit.bbase[g] = bsum[PE_COUNT_W-1:0];
        fit.touch |= usage[g].touch;
        fit.stouch |= usage[g].stouch;
        fit.dtouch |= usage[g].dtouch;
        fit.count = 3'(g + 1);
      end
      vsum = vnext;
      bsum = bnext;
      vclaimed |= usage[g].vbanks;
      lclaimed |= usage[g].lbanks;
      pclaimed |= usage[g].pbanks;
      sclaimed |= usage[g].sbanks;
      dclaimed |= usage[g].dbanks;
      written |= usage[g].touch;
      swritten |= usage[g].stouch;
      dwritten |= usage[g].dtouch;
    end
    return fit;
  endfunction

  // Decision segments, where a pack stops and the context asks
  function automatic logic seg_decides(um_seg_e seg);
    return seg inside {SEG_DECIDE, SEG_RANK, SEG_ROUND, SEG_START, SEG_WINDOW};
  endfunction

  // Generator state of a started context
  // A GMD job with a zero line runs as sorted QRD from the start.
  function automatic um_gen_t gen_start(um_mode_e mode, logic zero_line = 1'b0,
                                        logic wilkinson = 1'b0);
    um_gen_t state;
    if (mode == MODE_EVD) begin
      return evd_gen_start(wilkinson);
    end
    state = '0;
    state.mode = (mode == MODE_GMD && zero_line) ? MODE_SQRD : mode;
    state.seg = (state.mode == MODE_SQRD) ? SEG_MAG : SEG_C2R;
    return state;
  endfunction

  // Generator state after a pivot choice
  function automatic um_gen_t gen_resume(um_gen_t state);
    um_gen_t next;
    next = state;
    next.seg = SEG_C2R;
    next.row = state.k;
    next.pair = '0;
    return next;
  endfunction

endpackage
