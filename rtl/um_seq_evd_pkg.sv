// EVD groups and sequence

package um_seq_evd_pkg;

  import um_pkg::*;
  import um_step_pkg::*;
  import um_step_desc_pkg::*;

  // Scalar entries of the shift
  localparam logic [SCALAR_IDX_W-1:0] MU_ENTRY = 5'd16;
  localparam logic [SCALAR_IDX_W-1:0] MIDPOINT_ENTRY = 5'd17;
  localparam logic [SCALAR_IDX_W-1:0] DELTA_ENTRY = 5'd18;
  localparam logic [SCALAR_IDX_W-1:0] RADIUS_ENTRY = 5'd19;

  // Fields of the window answer
  localparam int unsigned WINDOW_LO = 0;
  localparam int unsigned WINDOW_HI = 3;
  localparam int unsigned WINDOW_MASK = 6;
  localparam int unsigned WINDOW_SIDE = 13;

  // Direction entries of the reduction
  function automatic logic [DIR_IDX_W-1:0] r2z_entry(logic [2:0] t);
    return {1'b1, t};
  endfunction

  // Last nulled row of the tree over rows k + 1 to N - 1
  function automatic logic [2:0] last_nulled(logic [2:0] k, logic [3:0] order);
    logic [3:0] length;
    logic [2:0] nulled;
    length = order - {1'b0, k} - 4'd1;
    nulled = '0;
    for (int unsigned pair = 0; pair < ORDER_MAX; pair++) begin
      if (TREE_TABLE[length][pair][6]) begin
        nulled = TREE_TABLE[length][pair][2:0];
      end
    end
    return k + 3'd1 + nulled;
  endfunction

  function automatic um_opd_t v_part(logic [2:0] row, logic [2:0] col, logic im);
    return opd_elem(OPD_V, row, col, im);
  endfunction

  function automatic um_opd_t l_part(logic [2:0] row, logic [2:0] col, logic im);
    return opd_elem(OPD_L, row, col, im);
  endfunction

  function automatic um_opd_t v_re(logic [2:0] row, logic [2:0] col);
    return v_part(row, col, 1'b0);
  endfunction

  function automatic um_opd_t v_im(logic [2:0] row, logic [2:0] col);
    return v_part(row, col, 1'b1);
  endfunction

  // Rotation lane on x and y, written back in place
  function automatic um_lane_t lane_rot(um_pe_op_e op, um_opd_t x, um_opd_t y);
    um_lane_t lane;
    lane = lane_op(op, x, y, '0);
    lane.xd = x;
    lane.yd = y;
    return lane;
  endfunction

  // Stored replay of a rotation
  function automatic um_lane_t lane_replay(um_pe_op_e op, um_opd_t x, um_opd_t y,
                                           logic [DIR_IDX_W-1:0] entry, logic mirror);
    um_lane_t lane;
    lane = lane_rot(op, x, y);
    lane.dsrc = DSRC_STORE;
    lane.dir_entry = entry;
    lane.mirror = mirror;
    return lane;
  endfunction

  // Basis lane in lockstep with the group's first lane
  function automatic um_blane_t lane_basis(um_opd_t x, um_opd_t y, logic mirror, logic zpass);
    um_blane_t lane;
    lane = '0;
    lane.valid = 1'b1;
    lane.x = x;
    lane.y = y;
    lane.dsrc = DSRC_LOCK;
    lane.mirror = mirror;
    lane.zpass = zpass;
    return lane;
  endfunction

  // Operations, operands and destinations of an EVD group
  // Arguments: TC2R(s, k) and CC2R(s, k) with r in s, TR2Z and CR2Z as
  // (s, t, k), MU, WMID, WRAD and WPICK with h in k and u in s, SHIFT and
  // UNSHIFT over rows s to t, CHAIN(k) with hi in t, REPLAY(k) and DEFL(k).
  function automatic um_group_desc_t evd_desc(um_group_t group, logic [3:0] order);
    um_group_desc_t       desc;
    logic           [2:0] k;
    logic           [2:0] s;
    logic           [2:0] t;
    logic           [3:0] lane;
    logic           [3:0] index;
    logic                 last;
    desc = '0;
    k = group.k;
    s = group.s;
    t = group.t;
    last = 1'b0;
    case (group.kind)
      // Row r real at column k, column r of L mirrored
      GROUP_TC2R: begin
        desc.v[0] = lane_op(PE_CVEC, v_re(s, k), v_im(s, k), '0);
        desc.v[0].xd = v_re(s, k);
        desc.clear = v_im(s, k);
        desc.clear_im = 1'b1;
        for (int unsigned l = 1; l < ORDER_MAX; l++) begin
          index = {1'b0, k} + 4'(l);
          if (index < order) begin
            desc.v[l] = lane_rot(PE_CROTZ, v_re(s, index[2:0]), v_im(s, index[2:0]));
          end
        end
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          if (i < 32'(order)) begin
            desc.b[i] = lane_basis(l_part(3'(i), s, 1'b0), l_part(3'(i), s, 1'b1), 1'b1, 1'b1);
          end
        end
        desc.dir_wr = 1'b1;
        desc.dir_wr_entry = {1'b0, s};
      end

      // Row t nulled against row s at column k, columns s and t of L
      GROUP_TR2Z: begin
        desc.v[0] = lane_op(PE_CVEC, v_re(s, k), v_re(t, k), '0);
        desc.v[0].xd = v_re(s, k);
        desc.clear = v_re(t, k);
        desc.clear_re = 1'b1;
        desc.clear_im = 1'b1;
        for (int unsigned l = 1; l < NUM_VPE; l++) begin
          index = {1'b0, k} + 4'((l + 1) / 2);
          if (index < order) begin
            desc.v[l] = lane_rot(PE_CROTZ, v_part(s, index[2:0], l % 2 == 0),
                                 v_part(t, index[2:0], l % 2 == 0));
          end
        end
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          for (int unsigned part = 0; part < 2; part++) begin
            if (i < 32'(order)) begin
              desc.b[2*i+part] =
                  lane_basis(l_part(3'(i), s, part[0]), l_part(3'(i), t, part[0]), 1'b0, 1'b1);
            end
          end
        end
        desc.dir_wr = 1'b1;
        desc.dir_wr_entry = r2z_entry(t);
      end

      // Column r from row k + 1 replayed mirrored, row k of column r set
      // The last step clears Im v_rr, which its rotation would leave at
      // rounding level.
      GROUP_CC2R: begin
        last = (32'(k) + 2 == 32'(order));
        for (int unsigned l = 0; l < ORDER_MAX - 1; l++) begin
          index = {1'b0, k} + 4'(l + 1);
          if (index < order) begin
            desc.v[l] =
                lane_replay(PE_CROTZ, v_re(index[2:0], s), v_im(index[2:0], s), {1'b0, s}, 1'b1);
            if (last && index[2:0] == s) begin
              desc.v[l].yd = '0;
            end
          end
        end
        if (last) begin
          desc.clear = v_im(s, s);
          desc.clear_im = 1'b1;
        end
        if (s == k + 3'd1) begin
          lane = 4'(order - {1'b0, k} - 4'd1);
          desc.v[lane] = lane_op(PE_COPY, v_re(s, k), '0, '0);
          desc.v[lane].xd = v_re(k, s);
          desc.v[lane].yd = v_im(k, s);
        end else begin
          desc.clear = v_re(k, s);
          desc.clear_re = 1'b1;
          desc.clear_im = 1'b1;
        end
      end

      // Columns s and t from row k + 1 replayed, Im v_tt cleared
      // The last pair also clears Im v_ss. The descriptor has one cleared
      // element, so a copy of zero writes it.
      GROUP_CR2Z: begin
        last = (s == k + 3'd1) && (t == last_nulled(k, order));
        for (int unsigned l = 0; l < 2 * (ORDER_MAX - 1); l++) begin
          index = {1'b0, k} + 4'(l / 2 + 1);
          if (index < order) begin
            desc.v[l] = lane_replay(
                PE_CROTZ,
                v_part(
                    index[2:0], s, l % 2 == 1
                ),
                v_part(
                    index[2:0], t, l % 2 == 1
                ),
                r2z_entry(
                    t
                ),
                1'b0
            );
            if (l % 2 == 1 && index[2:0] == t) begin
              desc.v[l].yd = '0;
            end
            if (l % 2 == 1 && index[2:0] == s && last) begin
              desc.v[l].xd = '0;
            end
          end
        end
        desc.clear = v_im(t, t);
        desc.clear_im = 1'b1;
        if (last) begin
          lane = 4'(2 * (32'(order) - 32'(k) - 1));
          desc.v[lane] = lane_op(PE_COPY, '0, '0, '0);
          desc.v[lane].xd = v_im(s, s);
        end
      end

      // Shift terms
      GROUP_MU: begin
        desc.v[0] = lane_op(PE_COPY, v_re(k, k), '0, '0);
        desc.v[0].xd = opd_entry(MU_ENTRY);
      end
      GROUP_WMID: begin
        desc.v[0] = lane_op(PE_PRE, v_re(k - 3'd1, k - 3'd1), v_re(k, k), '0);
        desc.v[0].half = 1'b1;
        desc.v[0].xd = opd_entry(MIDPOINT_ENTRY);
        desc.v[0].yd = opd_entry(DELTA_ENTRY);
      end
      GROUP_WRAD: begin
        desc.v[0] = lane_op(PE_CVEC, opd_entry(DELTA_ENTRY), v_re(k, k - 3'd1), '0);
        desc.v[0].xd = opd_entry(RADIUS_ENTRY);
      end
      GROUP_WPICK: begin
        desc.v[0] = lane_op(PE_PRE, opd_entry(MIDPOINT_ENTRY), opd_entry(RADIUS_ENTRY), '0);
        if (s[0]) begin
          desc.v[0].xd = opd_entry(MU_ENTRY);
        end else begin
          desc.v[0].yd = opd_entry(MU_ENTRY);
        end
      end

      // Diagonal rows s to t less or plus mu
      GROUP_SHIFT, GROUP_UNSHIFT: begin
        for (int unsigned l = 0; l < ORDER_MAX; l++) begin
          index = {1'b0, s} + 4'(l);
          if (index <= {1'b0, t}) begin
            desc.v[l] = lane_op(PE_PRE, v_re(index[2:0], index[2:0]), opd_entry(MU_ENTRY), '0);
            if (group.kind == GROUP_SHIFT) begin
              desc.v[l].yd = v_re(index[2:0], index[2:0]);
            end else begin
              desc.v[l].xd = v_re(index[2:0], index[2:0]);
            end
          end
        end
      end

      // QR step on rows k and k + 1, columns k and k + 1 of L
      // The fill-in at (k, k + 2) is discarded.
      GROUP_CHAIN: begin
        desc.v[0] = lane_op(PE_CVEC, v_re(k, k), v_re(k + 3'd1, k), '0);
        desc.v[0].xd = v_re(k, k);
        desc.clear = v_re(k + 3'd1, k);
        desc.clear_re = 1'b1;
        desc.v[1] = lane_rot(PE_CROT, v_re(k, k + 3'd1), v_re(k + 3'd1, k + 3'd1));
        if ({1'b0, k} + 4'd2 <= {1'b0, t}) begin
          desc.v[2] = lane_op(PE_CROT, '0, v_re(k + 3'd1, k + 3'd2), '0);
          desc.v[2].yd = v_re(k + 3'd1, k + 3'd2);
        end
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          for (int unsigned part = 0; part < 2; part++) begin
            if (i < 32'(order)) begin
              desc.b[2*i+part] = lane_basis(l_part(3'(i), k, part[0]),
                                            l_part(3'(i), k + 3'd1, part[0]), 1'b0, 1'b0);
            end
          end
        end
        desc.dir_wr = 1'b1;
        desc.dir_wr_entry = {1'b0, k};
      end

      // RQ product on columns k and k + 1, e_k to both off-diagonal places
      GROUP_REPLAY: begin
        desc.v[0] = lane_replay(PE_CROT, v_re(k, k), v_re(k, k + 3'd1), {1'b0, k}, 1'b0);
        desc.v[0].yd = '0;
        desc.v[1] = lane_replay(PE_CROT, '0, v_re(k + 3'd1, k + 3'd1), {1'b0, k}, 1'b0);
        desc.v[1].xd = v_re(k + 3'd1, k);
        desc.v[1].xs = v_re(k, k + 3'd1);
      end

      // Deflated pair cleared, the upper one by a copy of zero
      GROUP_DEFL: begin
        desc.clear = v_re(k + 3'd1, k);
        desc.clear_re = 1'b1;
        desc.clear_im = 1'b1;
        desc.v[0] = lane_op(PE_COPY, '0, '0, '0);
        desc.v[0].xd = v_re(k, k + 3'd1);
        desc.v[0].yd = v_im(k, k + 3'd1);
      end
      default: ;
    endcase
    return desc;
  endfunction

  function automatic um_group_use_t evd_use(logic valid, um_group_t group, logic [3:0] order,
                                            logic wide);
    return desc_use(valid, evd_desc(group, order), wide, 1'b1);
  endfunction

  // Next group of an EVD sequence and the state after it
  // Nothing is emitted in SEG_WINDOW and SEG_DONE, so a pack stops there.
  function automatic um_gen_step_t evd_gen_step(um_gen_t state, logic [3:0] order);
    um_gen_step_t       result;
    logic         [2:0] last_row;
    logic         [3:0] length;
    logic         [6:0] entry;
    logic         [2:0] first;
    logic         [2:0] bit_index;
    logic               paired;
    logic               split;
    last_row = 3'(order - 4'd1);
    length = order - {1'b0, state.k} - 4'd1;
    entry = TREE_TABLE[length][state.pair];
    first = state.k + 3'd1;
    paired = ({1'b0, state.k} + 4'd3 <= order);
    split = ({1'b0, state.lo} + 4'd3 < {1'b0, state.hi});
    bit_index = '0;
    for (int i = ORDER_MAX - 2; i >= 0; i--) begin
      if (state.mask[i]) begin
        bit_index = 3'(i);
      end
    end
    result = '0;
    result.next = state;
    case (state.seg)
      // Row groups of reduction step k
      SEG_TRIDIAG: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_TC2R, k: state.k, s: state.row, t: state.row};
        if (state.row != last_row) begin
          result.next.row = state.row + 3'd1;
        end else if (paired) begin
          result.next.seg  = SEG_TTREE;
          result.next.pair = '0;
        end else begin
          result.next.seg = SEG_TCOL;
          result.next.row = first;
        end
      end
      SEG_TTREE: begin
        result.valid = 1'b1;
        result.group = '{
            kind: GROUP_TR2Z,
            k: state.k,
            s: first + entry[5:3],
            t: first + entry[2:0]
        };
        if (entry[6]) begin
          result.next.seg = SEG_TCOL;
          result.next.row = first;
        end else begin
          result.next.pair = state.pair + 3'd1;
        end
      end

      // Column groups of reduction step k
      SEG_TCOL: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_CC2R, k: state.k, s: state.row, t: state.row};
        if (state.row != last_row) begin
          result.next.row = state.row + 3'd1;
        end else if (paired) begin
          result.next.seg  = SEG_CTREE;
          result.next.pair = '0;
        end else begin
          result.next.seg = SEG_WINDOW;
        end
      end
      SEG_CTREE: begin
        result.valid = 1'b1;
        result.group = '{
            kind: GROUP_CR2Z,
            k: state.k,
            s: first + entry[5:3],
            t: first + entry[2:0]
        };
        if (entry[6]) begin
          result.next.seg = SEG_TRIDIAG;
          result.next.k   = first;
          result.next.row = first + 3'd1;
        end else begin
          result.next.pair = state.pair + 3'd1;
        end
      end

      // Deflated elements in increasing order
      SEG_DEFL: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_DEFL, k: bit_index, s: '0, t: '0};
        result.next.mask[bit_index] = 1'b0;
        if (result.next.mask == '0) begin
          result.next.seg = (state.hi == '0) ? SEG_DONE : SEG_MU;
          result.next.row = '0;
        end
      end

      // Shift: mu, or the Wilkinson terms
      SEG_MU: begin
        result.valid = 1'b1;
        result.next.seg = SEG_SHIFT;
        result.next.row = '0;
        if (!state.wilkinson) begin
          result.group = '{kind: GROUP_MU, k: state.hi, s: '0, t: '0};
        end else begin
          case (state.row)
            3'd0: result.group = '{kind: GROUP_WMID, k: state.hi, s: '0, t: '0};
            3'd1: result.group = '{kind: GROUP_WRAD, k: state.hi, s: '0, t: '0};
            default:
            result.group = '{kind: GROUP_WPICK, k: state.hi, s: {2'b00, state.side}, t: '0};
          endcase
          if (state.row != 3'd2) begin
            result.next.seg = SEG_MU;
            result.next.row = state.row + 3'd1;
          end
        end
      end

      // Window less mu, in slices of four diagonal elements
      SEG_SHIFT, SEG_UNSHIFT: begin
        result.valid = 1'b1;
        result.group = '{
            kind: (state.seg == SEG_SHIFT) ? GROUP_SHIFT : GROUP_UNSHIFT,
            k: '0,
            s: state.row[0] ? state.lo + 3'd4 : state.lo,
            t: (state.row[0] || !split) ? state.hi : state.lo + 3'd3
        };
        if (split && !state.row[0]) begin
          result.next.row = 3'd1;
        end else if (state.seg == SEG_SHIFT) begin
          result.next.seg = SEG_CHAIN;
          result.next.row = state.lo;
        end else begin
          result.next.seg = SEG_WINDOW;
        end
      end

      // QR chain with the RQ replay two rows behind
      SEG_CHAIN: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_CHAIN, k: state.row, s: '0, t: state.hi};
        if (state.row == state.lo && state.row + 3'd1 != state.hi) begin
          result.next.row = state.row + 3'd1;
        end else begin
          result.next.seg = SEG_REPLAY;
          result.next.row = (state.row == state.lo) ? state.lo : state.row - 3'd1;
        end
      end
      SEG_REPLAY: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_REPLAY, k: state.row, s: '0, t: '0};
        if (state.row + 3'd1 == state.hi) begin
          result.next.seg = SEG_UNSHIFT;
          result.next.row = '0;
        end else if ({1'b0, state.row} + 4'd2 < {1'b0, state.hi}) begin
          result.next.seg = SEG_CHAIN;
          result.next.row = state.row + 3'd2;
        end else begin
          result.next.row = state.row + 3'd1;
        end
      end

      default: begin
        result.valid = 1'b0;
      end
    endcase
    return result;
  endfunction

  // Generator state of a started EVD context
  function automatic um_gen_t evd_gen_start(logic wilkinson);
    um_gen_t state;
    state = '0;
    state.mode = MODE_EVD;
    state.seg = SEG_TRIDIAG;
    state.row = 3'd1;
    state.wilkinson = wilkinson;
    return state;
  endfunction

  // State after a window answer
  // The deflated elements are cleared first. A zero hi ends the job after
  // them, and any other window starts the next iteration, which round counts.
  function automatic um_gen_t evd_gen_answer(um_gen_t state, logic [DEC_PAYLOAD_W-1:0] payload,
                                             logic [3:0] order);
    um_gen_t    next;
    logic [6:0] mask;
    next = state;
    next.lo = payload[WINDOW_LO+:3];
    next.hi = payload[WINDOW_HI+:3];
    next.side = payload[WINDOW_SIDE];
    for (int unsigned i = 0; i < ORDER_MAX - 1; i++) begin
      mask[i] = payload[WINDOW_MASK+i] && (i + 1 < 32'(order));
    end
    next.mask = mask;
    if (next.hi != '0) begin
      next.round = state.round + 6'd1;
    end
    if (mask != '0) begin
      next.seg = SEG_DEFL;
    end else if (next.hi == '0) begin
      next.seg = SEG_DONE;
    end else begin
      next.seg = SEG_MU;
      next.row = '0;
    end
    return next;
  endfunction

endpackage
