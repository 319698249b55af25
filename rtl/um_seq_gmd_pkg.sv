// GMD groups and sequence

package um_seq_gmd_pkg;

  import um_pkg::*;
  import um_step_pkg::*;
  import um_step_desc_pkg::*;

  // Scalar entries of GMD
  function automatic logic [SCALAR_IDX_W-1:0] log_entry(logic [2:0] i);
    return {2'b01, i + 3'd1};
  endfunction

  function automatic logic [SCALAR_IDX_W-1:0] y_entry(logic [2:0] k);
    return {2'b01, k};
  endfunction

  // Node entries T0, T1 and T3 of slot j, which nodes 2j + 1 and 2j + 2 share,
  // and T2 of node 2j + 1
  localparam logic [3:0][SCALAR_IDX_W-1:0] GMD_NODE_T0 = {5'd26, 5'd24, 5'd18, 5'd16};
  localparam logic [3:0][SCALAR_IDX_W-1:0] GMD_NODE_T1 = {5'd28, 5'd17, 5'd21, 5'd20};
  localparam logic [3:0][SCALAR_IDX_W-1:0] GMD_NODE_T3 = {5'd30, 5'd19, 5'd23, 5'd22};
  localparam logic [3:0][SCALAR_IDX_W-1:0] GMD_NODE_T2 = {5'd31, 5'd29, 5'd27, 5'd25};

  // Entry T0, T1, T2, T3 or T4 of node k
  // The banks are chosen so that nodes 1 and 3, 5 and 7, and 4 and 6 can
  // share a step in every node group.
  function automatic logic [SCALAR_IDX_W-1:0] node_entry(logic [2:0] k, int unsigned which);
    logic [1:0] slot;
    slot = 2'((k - 3'd1) >> 1);
    case (which)
      0: return GMD_NODE_T0[slot];
      1: return GMD_NODE_T1[slot];
      2: return k[0] ? GMD_NODE_T2[slot] : {2'b00, k};
      3: return GMD_NODE_T3[slot];
      default: return y_entry(k);
    endcase
  endfunction

  // Levels of the mean tree
  function automatic logic [2:0] tree_levels(logic [3:0] order);
    if (order <= 4'd2) return 3'd1;
    if (order <= 4'd4) return 3'd2;
    return 3'd3;
  endfunction

  // SCALE operation of the last level when N is not a power of two
  function automatic um_pe_op_e scale_op(logic [3:0] order);
    case (order)
      4'd5:    return PE_SCALE5;
      4'd7:    return PE_SCALE7;
      default: return PE_SCALE3;
    endcase
  endfunction

  // Entry of node j at level l of the mean tree, leaves at level 0
  function automatic logic [SCALAR_IDX_W-1:0] mean_entry(logic [2:0] level, logic [2:0] j,
                                                         logic [3:0] order);
    if (level == tree_levels(order)) return '0;
    case (level)
      3'd0: return log_entry(j);
      3'd1: return 5'd1 + {2'b00, j};
      default: return 5'd5 + {2'b00, j};
    endcase
  endfunction

  // Basis lanes that rotate columns k - 1 and k of L or P, both parts of every row
  typedef um_blane_t [NUM_BPE-1:0] um_blanes_t;

  function automatic um_blanes_t column_pair_lanes(um_opd_e memory, logic [2:0] k,
                                                   logic [3:0] order);
    um_blanes_t lanes;
    lanes = '0;
    for (int unsigned i = 0; i < ORDER_MAX; i++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        if (i < 32'(order)) begin
          lanes[2*i+part].valid = 1'b1;
          lanes[2*i+part].dsrc = DSRC_LOCK;
          lanes[2*i+part].x = opd_elem(memory, 3'(i), k - 3'd1, part[0]);
          lanes[2*i+part].y = opd_elem(memory, 3'(i), k, part[0]);
        end
      end
    end
    return lanes;
  endfunction

  // Operations, operands and destinations of a GMD group
  function automatic um_group_desc_t gmd_desc(um_group_t group, logic [3:0] order);
    um_group_desc_t    desc;
    logic [2:0]  k;
    logic [2:0]  c;
    logic [3:0]  index;
    logic [3:0]  count;
    logic [3:0]  width;
    logic [SCALAR_IDX_W-1:0] t0, t1, t2, t3, t4, target;
    logic [7:0] set;
    desc = '0;
    k = group.k;
    c = group.s;
    t0 = node_entry(k, 0);
    t1 = node_entry(k, 1);
    t2 = node_entry(k, 2);
    t3 = node_entry(k, 3);
    t4 = node_entry(k, 4);
    case (group.kind)
      // Column c of row k real, column c of P
      GROUP_RC2R: begin
        desc.v[0] = lane_op(PE_CVEC, opd_elem(OPD_V, k, c, 1'b0), opd_elem(OPD_V, k, c, 1'b1), '0);
        desc.v[0].xd = opd_elem(OPD_V, k, c, 1'b0);
        desc.clear = opd_elem(OPD_V, k, c, 1'b1);
        desc.clear_im = 1'b1;
        for (int unsigned l = 1; l < ORDER_MAX; l++) begin
          index = {1'b0, k} + 4'(l);
          if (index < order) begin
            desc.v[l] = lane_op(
                PE_CROT,
                opd_elem(
                    OPD_V, index[2:0], c, 1'b0
                ),
                opd_elem(
                    OPD_V, index[2:0], c, 1'b1
                ),
                '0
            );
            desc.v[l].xd = desc.v[l].x;
            desc.v[l].yd = desc.v[l].y;
          end
        end
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          if (i < 32'(order)) begin
            desc.b[i] = '{
                valid: 1'b1,
                zpass: 1'b0,
                dsrc: DSRC_LOCK,
                dir_entry: '0,
                mirror: 1'b0,
                x: opd_elem(OPD_P, 3'(i), c, 1'b0),
                y: opd_elem(OPD_P, 3'(i), c, 1'b1)
            };
          end
        end
      end

      // Column t of row k nulled against column s, columns s and t of P
      GROUP_RR2Z: begin
        desc.v[0] = lane_op(PE_CVEC, opd_elem(OPD_V, k, group.s, 1'b0),
                            opd_elem(OPD_V, k, group.t, 1'b0), '0);
        desc.v[0].xd = desc.v[0].x;
        desc.clear = opd_elem(OPD_V, k, group.t, 1'b0);
        desc.clear_re = 1'b1;
        desc.clear_im = 1'b1;
        for (int unsigned l = 1; l < NUM_VPE; l++) begin
          index = {1'b0, k} + 4'((l + 1) / 2);
          if (index < order) begin
            desc.v[l] = lane_op(
                PE_CROT,
                opd_elem(
                    OPD_V, index[2:0], group.s, l % 2 == 0
                ),
                opd_elem(
                    OPD_V, index[2:0], group.t, l % 2 == 0
                ),
                '0
            );
            desc.v[l].xd = desc.v[l].x;
            desc.v[l].yd = desc.v[l].y;
          end
        end
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          for (int unsigned part = 0; part < 2; part++) begin
            if (i < 32'(order)) begin
              desc.b[2*i+part] = '{
                  valid: 1'b1,
                  zpass: 1'b0,
                  dsrc: DSRC_LOCK,
                  dir_entry: '0,
                  mirror: 1'b0,
                  x: opd_elem(OPD_P, 3'(i), group.s, part[0]),
                  y: opd_elem(OPD_P, 3'(i), group.t, part[0])
              };
            end
          end
        end
      end

      // Log of G_i
      GROUP_HLOG: begin
        desc.v[0] = lane_op(PE_HLOG, opd_entry(log_entry(k)), '0, '0);
        desc.v[0].zd = opd_entry(log_entry(k));
      end

      // Level k of the mean tree, an absent child read as zero
      GROUP_GMT: begin
        width = 4'((32'(order) + (1 << (k - 1)) - 1) >> (k - 1));
        for (int unsigned j = 0; j < 4; j++) begin
          if (2 * j < 32'(width)) begin
            desc.v[j] = lane_op(PE_PRE, opd_entry(mean_entry(k - 3'd1, 3'(2 * j), order)), '0, '0);
            if (2 * j + 1 < 32'(width)) begin
              desc.v[j].y = opd_entry(mean_entry(k - 3'd1, 3'(2 * j + 1), order));
            end
            desc.v[j].half = 1'b1;
            desc.v[j].xd   = opd_entry(mean_entry(k, 3'(j), order));
            desc.v[j].tag  = (k == tree_levels(order)) ? GMD_SRC_MEAN : GMD_SRC_NONE;
            if (k == tree_levels(order) && (order & (order - 4'd1)) != '0) begin
              desc.v[j].op   = scale_op(order);
              desc.v[j].half = 1'b0;
            end
          end
        end
      end

      // m - u_i to V_(i+1), 2m to Y_0
      GROUP_GMW: begin
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          if (i + 1 < 32'(order)) begin
            desc.v[i] = lane_op(PE_PRE, opd_entry('0), opd_entry(log_entry(3'(i))), '0);
            desc.v[i].yd = opd_entry(5'(i + 1));
          end else if (i + 1 == 32'(order)) begin
            desc.v[i] = lane_op(PE_PRE, opd_entry('0), opd_entry('0), '0);
            desc.v[i].xd = opd_entry(y_entry(3'd0));
          end
        end
      end

      // Prefix level of distance k
      GROUP_GMP: begin
        for (int unsigned l = 0; l < ORDER_MAX; l++) begin
          index = {1'b0, k} + 4'(l);
          if (index != '0 && index < order) begin
            desc.v[l] = lane_op(PE_PRE, opd_entry({1'b0, index}), opd_entry(5'(l)), '0);
            desc.v[l].xd = opd_entry({1'b0, index});
            desc.v[l].tag = GMD_SRC_GMP;
          end
        end
      end

      // Block SVD of node k
      GROUP_EQA: begin
        desc.v[0] = lane_op(PE_PRE, opd_elem(OPD_V, k - 3'd1, k - 3'd1, 1'b0),
                            opd_elem(OPD_V, k, k, 1'b0), '0);
        desc.v[0].xd = opd_entry(t0);
        desc.v[0].yd = opd_entry(t1);
      end
      GROUP_EQB: begin
        desc.v[0] = lane_op(PE_CVEC, opd_entry(t0), opd_elem(OPD_V, k - 3'd1, k, 1'b0), '0);
        desc.v[0].xd = opd_entry(t0);
        desc.v[0].zd = opd_entry(t2);
        desc.v[1] = lane_op(PE_CVEC, opd_entry(t1), opd_elem(OPD_V, k - 3'd1, k, 1'b0), '0);
        desc.v[1].xd = opd_entry(t1);
        desc.v[1].zd = opd_entry(t3);
      end
      GROUP_EQC: begin
        desc.v[0] = lane_op(PE_PRE, opd_entry(t0), opd_entry(t1), '0);
        desc.v[0].half = 1'b1;
        desc.v[0].xd = opd_entry(t0);
        desc.v[0].yd = opd_entry(t1);
        desc.v[0].tag = GMD_SRC_EQC;
        desc.v[1] = lane_op(PE_PRE, opd_entry(t2), opd_entry(t3), '0);
        desc.v[1].half = 1'b1;
        desc.v[1].xd = opd_entry(t2);
      end
      GROUP_EQT: begin
        desc.v[0] = lane_op(PE_HEXP, opd_entry(5'(k - 3'd1)), '0, '0);
        desc.v[0].xd = opd_entry(t4);
        desc.v[0].tag = GMD_SRC_EQT;
      end

      // Move the first diagonal element of node k to its target
      GROUP_EQD: begin
        target = (group.s == 3'd0) ? t0 : (group.s == 3'd1) ? t1 : t4;
        desc.v[0] = lane_op(PE_PRE, opd_entry(target), opd_entry(t1), '0);
        desc.v[0].xd = opd_entry(t0);
        desc.v[0].yd = opd_entry(t1);
        desc.v[1] = lane_op(PE_PRE, opd_entry(t0), opd_entry(target), '0);
        desc.v[1].xd = opd_entry(t3);
        desc.v[1].yd = opd_entry(t4);
      end
      GROUP_EQE: begin
        desc.v[0] = lane_op(PE_HGM, opd_entry(t0), opd_entry(t1), '0);
        desc.v[0].xd = opd_entry(t0);
        desc.v[1] = lane_op(PE_HGM, opd_entry(t3), opd_entry(t4), '0);
        desc.v[1].xd = opd_entry(t3);
      end
      GROUP_EQF: begin
        desc.v[0] = lane_op(PE_CROTA, opd_entry(t0), opd_entry(t3), opd_entry(t2));
        desc.v[0].xd = opd_entry(t0);
        desc.v[0].yd = opd_entry(t3);
      end

      // Columns k - 1 and k of rows 0 to k and of P
      GROUP_EQR: begin
        desc.v[0] = lane_op(PE_CVEC, opd_entry(t0), opd_entry(t3), '0);
        for (int unsigned i = 0; i < ORDER_MAX; i++) begin
          if (i <= 32'(k)) begin
            desc.v[i+1] = lane_op(PE_CROT, opd_elem(OPD_V, 3'(i), k - 3'd1, 1'b0),
                                  opd_elem(OPD_V, 3'(i), k, 1'b0), '0);
            desc.v[i+1].xd = desc.v[i+1].x;
            desc.v[i+1].yd = desc.v[i+1].y;
          end
        end
        desc.b = column_pair_lanes(OPD_P, k, order);
      end

      // Rows k - 1 and k from column k - 1 on, columns k - 1 and k of L
      GROUP_EQL: begin
        desc.v[0] = lane_op(
            PE_CVEC,
            opd_elem(
                OPD_V, k - 3'd1, k - 3'd1, 1'b0
            ),
            opd_elem(
                OPD_V, k, k - 3'd1, 1'b0
            ),
            '0
        );
        desc.v[0].xd = desc.v[0].x;
        desc.v[0].xs = opd_entry({2'b00, k});
        desc.clear = opd_elem(OPD_V, k, k - 3'd1, 1'b0);
        desc.clear_re = 1'b1;
        desc.clear_im = 1'b1;
        for (int unsigned l = 1; l <= ORDER_MAX; l++) begin
          index = {1'b0, k} + 4'(l - 1);
          if (index != '0 && index < order) begin
            desc.v[l] = lane_op(
                PE_CROT,
                opd_elem(
                    OPD_V, k - 3'd1, index[2:0], 1'b0
                ),
                opd_elem(
                    OPD_V, k, index[2:0], 1'b0
                ),
                '0
            );
            desc.v[l].xd = desc.v[l].x;
            desc.v[l].yd = desc.v[l].y;
          end
        end
        desc.b = column_pair_lanes(OPD_L, k, order);
      end

      // Node update after the round
      GROUP_EQU0: begin
        desc.v[0] = lane_op(PE_HLOG, opd_entry({2'b00, k}), '0, '0);
        desc.v[0].zd = opd_entry({2'b00, k});
      end
      GROUP_EQU1: begin
        desc.v[0] = lane_op(PE_PRE, opd_entry(y_entry(k - 3'd1)), opd_entry({2'b00, k}), '0);
        desc.v[0].yd = opd_entry({2'b00, k});
        desc.v[0].tag = GMD_SRC_EQU1;
      end
      GROUP_EQY: begin
        set   = {1'b0, group.t, group.s, 1'b0};
        count = '0;
        for (int unsigned j = 1; j < ORDER_MAX; j++) begin
          if (set[j]) begin
            desc.v[count] = lane_op(PE_PRE, opd_entry('0), opd_entry(5'(j)), '0);
            desc.v[count].xd = opd_entry(y_entry(3'(j)));
            count = count + 4'd1;
          end
        end
      end
      default: ;
    endcase
    return desc;
  endfunction

  function automatic um_group_use_t gmd_use(logic valid, um_group_t group, logic [3:0] order,
                                            logic wide);
    return desc_use(valid, gmd_desc(group, order), wide, 1'b0);
  endfunction

  // Last nulled offset of the R2Z tree over a list of the given length
  function automatic logic [2:0] tree_last(logic [3:0] length);
    logic [2:0] nulled;
    nulled = '0;
    for (int unsigned pair = 0; pair < ORDER_MAX; pair++) begin
      if (TREE_TABLE[length][pair][6]) begin
        nulled = TREE_TABLE[length][pair][2:0];
      end
    end
    return nulled;
  endfunction

  // Left group of GMD that writes b_kk for the last time, and so G_k
  function automatic logic g_write(um_group_t group, logic [3:0] order);
    logic [2:0] last_row;
    last_row = 3'(order - 4'd1);
    case (group.kind)
      GROUP_C2R: return group.k == last_row && group.s == last_row;
      GROUP_R2Z:
      return group.s == group.k && group.t == group.k + tree_last(order - {1'b0, group.k});
      default: return 1'b0;
    endcase
  endfunction

  // Parts of the equalization in issue order
  // Parts 0 to 7 are round 1 after the mean tree, 9 to 14 the second half of
  // every round and 16 to 21 the first half of every later round. Parts 8,
  // 15 and 22 are decisions.
  // Parts 9 to 13 run their nodes in one order, highest first. A group then
  // waits only for groups issued no later than its own node's group of the
  // level before (EQL(k) also for EQR of every higher node), so a level does
  // not wait for the last group of the level before. EQY needs no group of
  // the second half, so it goes last and can share the last EQL step.
  localparam int unsigned PARTS = 23;
  localparam logic [4:0] PART_ROUND = 5'd9;
  localparam logic [4:0] PART_START = 5'd15;
  localparam logic [4:0] PART_NEXT = 5'd16;

  typedef enum logic [1:0] {
    SET_ONE      = 2'd0,
    SET_ACTIVE   = 2'd1,
    SET_PREVIOUS = 2'd2,
    SET_STOP     = 2'd3
  } um_set_e;

  typedef struct packed {
    um_group_kind_e kind;
    um_set_e        set;
    logic           down;
    logic [2:0]     arg;
  } um_part_t;

  function automatic um_part_t part_info(logic [4:0] part);
    case (part)
      5'd0: return '{kind: GROUP_GMW, set: SET_ONE, down: 1'b0, arg: 3'd0};
      5'd1: return '{kind: GROUP_EQA, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      5'd2: return '{kind: GROUP_GMP, set: SET_ONE, down: 1'b0, arg: 3'd1};
      5'd3: return '{kind: GROUP_EQB, set: SET_ACTIVE, down: 1'b1, arg: 3'd0};
      5'd4: return '{kind: GROUP_GMP, set: SET_ONE, down: 1'b0, arg: 3'd2};
      5'd5: return '{kind: GROUP_EQC, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      5'd6: return '{kind: GROUP_GMP, set: SET_ONE, down: 1'b0, arg: 3'd4};
      5'd7: return '{kind: GROUP_EQT, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      5'd9: return '{kind: GROUP_EQD, set: SET_ACTIVE, down: 1'b1, arg: 3'd0};
      5'd10: return '{kind: GROUP_EQE, set: SET_ACTIVE, down: 1'b1, arg: 3'd0};
      5'd11: return '{kind: GROUP_EQF, set: SET_ACTIVE, down: 1'b1, arg: 3'd0};
      5'd12: return '{kind: GROUP_EQR, set: SET_ACTIVE, down: 1'b1, arg: 3'd0};
      5'd13: return '{kind: GROUP_EQL, set: SET_ACTIVE, down: 1'b1, arg: 3'd0};
      5'd14: return '{kind: GROUP_EQY, set: SET_ONE, down: 1'b0, arg: 3'd0};
      5'd16: return '{kind: GROUP_EQU0, set: SET_PREVIOUS, down: 1'b0, arg: 3'd0};
      5'd17: return '{kind: GROUP_EQA, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      5'd18: return '{kind: GROUP_EQU1, set: SET_PREVIOUS, down: 1'b0, arg: 3'd0};
      5'd19: return '{kind: GROUP_EQB, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      5'd20: return '{kind: GROUP_EQC, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      5'd21: return '{kind: GROUP_EQT, set: SET_ACTIVE, down: 1'b0, arg: 3'd0};
      default: return '{kind: GROUP_C2R, set: SET_STOP, down: 1'b0, arg: 3'd0};
    endcase
  endfunction

  // Nodes 1 to N - 1
  function automatic logic [7:0] node_mask(logic [3:0] order);
    logic [7:0] nodes;
    for (int unsigned k = 0; k < ORDER_MAX; k++) begin
      nodes[k] = (k >= 1) && (k < 32'(order));
    end
    return nodes;
  endfunction

  // Nodes of EQY: every even node in round 1, else the previous set, up to N - 2
  function automatic logic [7:0] eqy_set(um_gen_t state, logic [3:0] order);
    return (state.first ? 8'b0101_0100 : state.previous) & node_mask(order - 4'd1);
  endfunction

  // Nodes a part runs on, bit 0 alone for a single group
  function automatic logic [7:0] part_set(logic [4:0] part, um_gen_t state, logic [3:0] order);
    um_part_t info;
    info = part_info(part);
    case (info.set)
      SET_ACTIVE: return state.active & node_mask(order);
      SET_PREVIOUS: return state.previous & node_mask(order);
      SET_ONE: begin
        if (info.kind == GROUP_EQY) return {7'd0, eqy_set(state, order) != '0};
        return {7'd0, {1'b0, info.arg} < order};
      end
      default: return '0;
    endcase
  endfunction

  // First node of a set in the given direction, and the node after k
  function automatic logic [2:0] set_first(logic [7:0] set, logic down);
    logic [2:0] node;
    logic       seen;
    node = '0;
    seen = 1'b0;
    for (int unsigned j = 0; j < ORDER_MAX; j++) begin
      if (set[j] && (down || !seen)) begin
        node = 3'(j);
        seen = 1'b1;
      end
    end
    return node;
  endfunction

  function automatic logic [3:0] set_after(logic [7:0] set, logic down, logic [2:0] k);
    logic [3:0] found;
    found = '0;
    for (int unsigned j = 0; j < ORDER_MAX; j++) begin
      if (set[j] && !down && j > 32'(k) && !found[3]) begin
        found = {1'b1, 3'(j)};
      end
      if (set[j] && down && j < 32'(k)) begin
        found = {1'b1, 3'(j)};
      end
    end
    return found;
  endfunction

  // State at the first group of the first non-empty part from a given part on
  function automatic um_gen_t gen_seek(um_gen_t state, logic [4:0] from, logic [3:0] order);
    um_gen_t        next;
    logic           found;
    logic     [7:0] set;
    um_part_t       info;
    next  = state;
    found = 1'b0;
    for (int unsigned p = 0; p < PARTS; p++) begin
      info = part_info(5'(p));
      set  = part_set(5'(p), state, order);
      if (!found && p >= 32'(from)) begin
        if (info.set == SET_STOP) begin
          found = 1'b1;
          next.part = 5'(p);
          next.seg = (5'(p) == PART_START) ? SEG_START : SEG_ROUND;
        end else if (set != '0) begin
          found = 1'b1;
          next.part = 5'(p);
          next.seg = SEG_EQUALIZE;
          next.k = set_first(set, info.down);
        end
      end
    end
    return next;
  endfunction

  // Group of the equalization state
  function automatic um_group_t gmd_part_group(um_gen_t state, logic [3:0] order);
    um_part_t info;
    um_group_t group;
    logic [7:0] set;
    logic [1:0] slot;
    info  = part_info(state.part);
    group = '{kind: info.kind, k: state.k, s: '0, t: '0};
    slot  = 2'((state.k - 3'd1) >> 1);
    case (info.kind)
      GROUP_GMP: group.k = info.arg;
      GROUP_EQD: group.s = {1'b0, state.target[2*slot+:2]};
      GROUP_EQY: begin
        set = eqy_set(state, order);
        group.k = '0;
        group.s = set[3:1];
        group.t = set[6:4];
      end
      default:   ;
    endcase
    return group;
  endfunction

  // Next group of a GMD segment and the state after it
  function automatic um_gen_step_t gmd_gen_step(um_gen_t state, logic [3:0] order);
    um_gen_step_t       result;
    logic         [2:0] last_row;
    logic         [3:0] length;
    logic         [6:0] entry;
    logic         [7:0] set;
    logic         [3:0] after;
    logic         [2:0] column;
    um_part_t           info;
    last_row = 3'(order - 4'd1);
    length = order - {1'b0, state.k};
    entry = TREE_TABLE[length][state.pair];
    result = '0;
    result.next = state;
    case (state.seg)
      // RC2R columns of right step k
      // With an odd count of three or more, column k + 1 goes last, because
      // the tree pairs the columns after it first and carries it.
      SEG_BIDIAG: begin
        result.valid = 1'b1;
        column = state.row;
        if (length[0] == 1'b0 && {1'b0, state.k} + 4'd4 <= order) begin
          column = (state.row == last_row) ? state.k + 3'd1 : state.row + 3'd1;
        end
        result.group = '{kind: GROUP_RC2R, k: state.k, s: column, t: column};
        if (state.row != last_row) begin
          result.next.row = state.row + 3'd1;
        end else if ({1'b0, state.k} + 4'd3 <= order) begin
          result.next.seg  = SEG_RTREE;
          result.next.pair = '0;
        end else begin
          result.next.seg = SEG_C2R;
          result.next.k   = state.k + 3'd1;
          result.next.row = state.k + 3'd1;
        end
      end

      // RR2Z tree over the columns after k
      SEG_RTREE: begin
        entry = TREE_TABLE[length-4'd1][state.pair];
        result.valid = 1'b1;
        result.group = '{
            kind: GROUP_RR2Z,
            k: state.k,
            s: state.k + 3'd1 + entry[5:3],
            t: state.k + 3'd1 + entry[2:0]
        };
        if (!entry[6]) begin
          result.next.pair = state.pair + 3'd1;
        end else begin
          result.next.seg = SEG_C2R;
          result.next.k   = state.k + 3'd1;
          result.next.row = state.k + 3'd1;
        end
      end

      // Logs of the diagonal and the mean tree
      SEG_LOG: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_HLOG, k: state.row, s: '0, t: '0};
        if (state.row != last_row) begin
          result.next.row = state.row + 3'd1;
        end else begin
          result.next.seg = SEG_MEAN;
          result.next.k   = 3'd1;
        end
      end
      SEG_MEAN: begin
        result.valid = 1'b1;
        result.group = '{kind: GROUP_GMT, k: state.k, s: '0, t: '0};
        if (state.k != tree_levels(order)) begin
          result.next.k = state.k + 3'd1;
        end else begin
          result.next = gen_seek(state, '0, order);
        end
      end

      // Equalization, part by part
      SEG_EQUALIZE: begin
        info = part_info(state.part);
        set = part_set(state.part, state, order);
        after = set_after(set, info.down, state.k);
        result.valid = 1'b1;
        result.group = gmd_part_group(state, order);
        if (info.set != SET_ONE && after[3]) begin
          result.next.k = after[2:0];
        end else begin
          result.next = gen_seek(state, state.part + 5'd1, order);
        end
      end
      default: begin
        result.valid = 1'b0;
      end
    endcase
    return result;
  endfunction

  // State after a GMD answer: the rank test passed, a round planned or a
  // round started
  function automatic um_gen_t gen_gmd_answer(um_gen_t state, logic [DEC_PAYLOAD_W-1:0] payload,
                                             logic [3:0] order);
    um_gen_t next;
    next = state;
    case (state.seg)
      SEG_RANK: begin
        next.seg = SEG_LOG;
        next.row = '0;
        next.active = 8'b1010_1010 & node_mask(order);
        next.previous = '0;
        next.target = '0;
        next.first = 1'b1;
      end
      SEG_ROUND: begin
        next.active = payload[7:0];
        next.target = payload[15:8];
        next = gen_seek(next, PART_ROUND, order);
      end
      default: begin
        next.previous = state.active;
        next.active = payload[7:0];
        next.first = 1'b0;
        next = gen_seek(next, PART_NEXT, order);
      end
    endcase
    return next;
  endfunction

endpackage
