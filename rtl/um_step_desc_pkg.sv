// Group descriptions and step expansion

package um_step_desc_pkg;

  import um_pkg::*;
  import um_step_pkg::*;

  // Groups described lane by lane, as GMD and EVD use them
  // A destination of kind OPD_ZERO is not written. A lane that rotates with
  // dsrc DSRC_LOCK follows the group's first lane, and one with DSRC_STORE
  // replays direction entry dir_entry. The basis lanes rotate their own
  // elements in place. dir_wr stores the first lane's direction word in
  // entry dir_wr_entry.
  typedef enum logic [2:0] {
    OPD_ZERO = 3'd0,
    OPD_V    = 3'd1,
    OPD_L    = 3'd2,
    OPD_P    = 3'd3,
    OPD_S    = 3'd4
  } um_opd_e;

  typedef struct packed {
    um_opd_e                 kind;
    logic [2:0]              row;
    logic [2:0]              col;
    logic                    im;
    logic [SCALAR_IDX_W-1:0] entry;
  } um_opd_t;

  // xs is a second, scalar destination of x_o. The tag goes with every
  // scalar write of the lane.
  typedef struct packed {
    logic                 valid;
    um_pe_op_e            op;
    logic                 half;
    um_gmd_src_e          tag;
    um_opd_t              x;
    um_opd_t              y;
    um_opd_t              z;
    um_opd_t              xd;
    um_opd_t              xs;
    um_opd_t              yd;
    um_opd_t              zd;
    um_dsrc_e             dsrc;
    logic [DIR_IDX_W-1:0] dir_entry;
    logic                 mirror;
  } um_lane_t;

  typedef struct packed {
    logic    valid;
    um_opd_t x;
    um_opd_t y;
    logic    zpass;
    um_dsrc_e dsrc;
    logic [DIR_IDX_W-1:0] dir_entry;
    logic    mirror;
  } um_blane_t;

  typedef struct packed {
    um_lane_t [NUM_VPE-1:0]  v;
    um_blane_t [NUM_BPE-1:0] b;
    um_opd_t                 clear;
    logic                    clear_re;
    logic                    clear_im;
    logic                    dir_wr;
    logic [DIR_IDX_W-1:0]    dir_wr_entry;
  } um_group_desc_t;

  function automatic logic gmd_group(um_group_kind_e kind);
    return kind inside {[GROUP_RC2R : GROUP_EQY]};
  endfunction

  function automatic logic evd_group(um_group_kind_e kind);
    return kind inside {[GROUP_TC2R : GROUP_DEFL]};
  endfunction

  // Groups that a descriptor describes
  function automatic logic desc_group(um_group_kind_e kind);
    return gmd_group(kind) || evd_group(kind);
  endfunction

  function automatic um_opd_t opd_elem(um_opd_e kind, logic [2:0] row, logic [2:0] col, logic im);
    return '{kind: kind, row: row, col: col, im: im, entry: '0};
  endfunction

  function automatic um_opd_t opd_entry(logic [SCALAR_IDX_W-1:0] entry);
    return '{kind: OPD_S, row: '0, col: '0, im: 1'b0, entry: entry};
  endfunction

  // Lane of one operation on x, y and z
  function automatic um_lane_t lane_op(um_pe_op_e op, um_opd_t x, um_opd_t y, um_opd_t z);
    um_lane_t lane;
    lane = '0;
    lane.valid = 1'b1;
    lane.op = op;
    lane.x = x;
    lane.y = y;
    lane.z = z;
    return lane;
  endfunction

  // Banks, elements and entries of one operand or destination
  // With left_bits, a left-basis element takes the pending bit of the value
  // element with the same row and column, which orders an EVD group after
  // every earlier group on those columns. GMD needs no such bit, because two
  // of its groups on one left-basis column r also share a value element of
  // row r, and the bit would chain the EQL groups of a round.
  function automatic um_group_use_t opd_use(um_opd_t opd, logic wide, logic left_bits);
    um_group_use_t usage;
    usage = '0;
    case (opd.kind)
      OPD_V:   usage.vbanks[elem_bank(opd.row, opd.col, wide)] = 1'b1;
      OPD_L:   usage.lbanks[elem_bank(opd.row, opd.col, wide)] = 1'b1;
      OPD_P:   usage.pbanks[elem_bank(opd.row, opd.col, wide)] = 1'b1;
      OPD_S: begin
        usage.sbanks[opd.entry[SCALAR_BANK_W-1:0]] = 1'b1;
        usage.stouch[opd.entry] = 1'b1;
      end
      default: ;
    endcase
    if (opd.kind inside {OPD_V, OPD_P} || (opd.kind == OPD_L && left_bits)) begin
      usage.touch[{opd.row, opd.col}] = 1'b1;
    end
    return usage;
  endfunction

  function automatic um_group_use_t use_merge(um_group_use_t a, um_group_use_t b);
    um_group_use_t joined;
    joined = a;
    joined.vbanks |= b.vbanks;
    joined.lbanks |= b.lbanks;
    joined.pbanks |= b.pbanks;
    joined.sbanks |= b.sbanks;
    joined.dbanks |= b.dbanks;
    joined.touch |= b.touch;
    joined.stouch |= b.stouch;
    joined.dtouch |= b.dtouch;
    return joined;
  endfunction

  // Direction entry that a group reads or writes
  function automatic um_group_use_t dir_use(logic [DIR_IDX_W-1:0] entry);
    um_group_use_t usage;
    usage = '0;
    usage.dbanks[entry[DIR_BANK_W-1:0]] = 1'b1;
    usage.dtouch[entry] = 1'b1;
    return usage;
  endfunction

  // Number of valid lanes, added as a balanced tree
  function automatic um_pe_count_t lane_count(logic [NUM_VPE-1:0] valid);
    logic [3:0][2:0] quad;
    for (int unsigned q = 0; q < 4; q++) begin
      quad[q] = (3'(valid[4*q]) + 3'(valid[4*q+1])) + (3'(valid[4*q+2]) + 3'(valid[4*q+3]));
    end
    return (um_pe_count_t'(quad[0]) + um_pe_count_t'(quad[1]))
         + (um_pe_count_t'(quad[2]) + um_pe_count_t'(quad[3]));
  endfunction

  // Everything a described group uses
  function automatic um_group_use_t desc_use(logic valid, um_group_desc_t desc, logic wide,
                                             logic left_bits);
    um_group_use_t usage;
    logic [NUM_VPE-1:0] vvalid;
    logic [NUM_BPE-1:0] bvalid;
    usage = '0;
    for (int unsigned p = 0; p < NUM_VPE; p++) begin
      vvalid[p] = desc.v[p].valid;
      if (desc.v[p].valid) begin
        usage = use_merge(usage, opd_use(desc.v[p].x, wide, left_bits));
        usage = use_merge(usage, opd_use(desc.v[p].y, wide, left_bits));
        usage = use_merge(usage, opd_use(desc.v[p].z, wide, left_bits));
        usage = use_merge(usage, opd_use(desc.v[p].xd, wide, left_bits));
        usage = use_merge(usage, opd_use(desc.v[p].xs, wide, left_bits));
        usage = use_merge(usage, opd_use(desc.v[p].yd, wide, left_bits));
        usage = use_merge(usage, opd_use(desc.v[p].zd, wide, left_bits));
        if (desc.v[p].dsrc == DSRC_STORE) begin
          usage = use_merge(usage, dir_use(desc.v[p].dir_entry));
        end
      end
    end
    for (int unsigned p = 0; p < NUM_BPE; p++) begin
      bvalid[p] = desc.b[p].valid;
      if (desc.b[p].valid) begin
        usage = use_merge(usage, opd_use(desc.b[p].x, wide, left_bits));
        usage = use_merge(usage, opd_use(desc.b[p].y, wide, left_bits));
        if (desc.b[p].dsrc == DSRC_STORE) begin
          usage = use_merge(usage, dir_use(desc.b[p].dir_entry));
        end
      end
    end
    usage = use_merge(usage, opd_use(desc.clear, wide, left_bits));
    if (desc.dir_wr) begin
      usage = use_merge(usage, dir_use(desc.dir_wr_entry));
    end
    usage.vpes  = lane_count(vvalid);
    usage.bpes  = lane_count(bvalid);
    usage.valid = valid;
    return usage;
  endfunction

  // Expanded steps
  // Lanes and destinations are the registered forms between the expansion
  // stages after select. An operand or destination keeps the row pair of its
  // element, or the upper bits of its scalar entry, in hi.
  localparam int unsigned LANE_HI_W = 2;

  typedef struct packed {
    um_src_t              src;
    logic [LANE_HI_W-1:0] hi;
  } um_lane_src_t;

  typedef struct packed {
    um_vop_t              ctrl;
    um_lane_src_t         x;
    um_lane_src_t         y;
    um_lane_src_t         z;
    logic [DIR_IDX_W-1:0] dir_entry;
  } um_vpe_lane_t;

  typedef struct packed {
    um_bop_t              ctrl;
    um_lane_src_t         x;
    um_lane_src_t         y;
    logic [DIR_IDX_W-1:0] dir_entry;
  } um_bpe_lane_t;

  typedef struct packed {
    um_opd_e              kind;
    um_bank_t             bank;
    logic [LANE_HI_W-1:0] hi;
    logic                 im;
  } um_dest_t;

  typedef struct packed {
    um_dest_t    xd;
    um_dest_t    xs;
    um_dest_t    yd;
    um_dest_t    zd;
    um_gmd_src_e tag;
  } um_vpe_dest_t;

  typedef struct packed {
    um_dest_t x;
    um_dest_t y;
  } um_bpe_dest_t;

  // Clears and direction write of one group
  typedef struct packed {
    um_dest_t             clear;
    logic                 clear_re;
    logic                 clear_im;
    logic                 dir_wr;
    logic [DIR_IDX_W-1:0] dir_wr_entry;
    um_pe_idx_t           dir_pe;
  } um_group_extra_t;

  // Source of an operand
  function automatic um_lane_src_t opd_lane_src(um_opd_t opd, logic wide);
    um_lane_src_t lane_src;
    lane_src = '0;
    case (opd.kind)
      OPD_V, OPD_L, OPD_P: begin
        lane_src.src.kind = (opd.kind == OPD_V) ? SRC_V : (opd.kind == OPD_L) ? SRC_L : SRC_P;
        lane_src.src.bank = elem_bank(opd.row, opd.col, wide);
        lane_src.src.im = opd.im;
        lane_src.hi = opd.row[2:1];
      end
      OPD_S: begin
        lane_src.src.kind = SRC_SCALAR;
        lane_src.src.bank = BANK_W'(opd.entry[SCALAR_BANK_W-1:0]);
        lane_src.hi = opd.entry[SCALAR_IDX_W-1:SCALAR_BANK_W];
      end
      default: ;
    endcase
    return lane_src;
  endfunction

  // Destination of a result part
  function automatic um_dest_t opd_dest(um_opd_t opd, logic wide);
    um_dest_t dest;
    dest = '0;
    dest.kind = opd.kind;
    case (opd.kind)
      OPD_V, OPD_L, OPD_P: begin
        dest.bank = elem_bank(opd.row, opd.col, wide);
        dest.hi   = opd.row[2:1];
        dest.im   = opd.im;
      end
      OPD_S: begin
        dest.bank = BANK_W'(opd.entry[SCALAR_BANK_W-1:0]);
        dest.hi   = opd.entry[SCALAR_IDX_W-1:SCALAR_BANK_W];
      end
      default: dest.kind = OPD_ZERO;
    endcase
    return dest;
  endfunction

  // Value PE controls and operands of a described lane
  // A rotation that follows in lockstep takes its directions from the
  // group's first value PE at vbase.
  function automatic um_vpe_lane_t desc_vlane(um_lane_t lane, um_pe_idx_t vbase, logic wide);
    um_vpe_lane_t field;
    field = '0;
    if (lane.valid) begin
      field.ctrl.valid = 1'b1;
      field.ctrl.op = lane.op;
      field.ctrl.dsrc = lane.dsrc;
      field.ctrl.mirror = lane.mirror;
      field.ctrl.half = lane.half;
      if (lane.dsrc == DSRC_STORE) begin
        field.dir_entry = lane.dir_entry;
      end else if (lane.op inside {PE_CROT, PE_CROTZ}) begin
        field.ctrl.dir_pe = vbase;
      end
      field.x = opd_lane_src(lane.x, wide);
      field.y = opd_lane_src(lane.y, wide);
      field.z = opd_lane_src(lane.z, wide);
    end
    return field;
  endfunction

  function automatic um_bpe_lane_t desc_blane(um_blane_t lane, um_pe_idx_t vbase, logic wide);
    um_bpe_lane_t field;
    field = '0;
    if (lane.valid) begin
      field.ctrl.valid  = 1'b1;
      field.ctrl.dsrc   = lane.dsrc;
      field.ctrl.mirror = lane.mirror;
      field.ctrl.zpass  = lane.zpass;
      if (lane.dsrc == DSRC_STORE) begin
        field.dir_entry = lane.dir_entry;
      end else begin
        field.ctrl.dir_pe = vbase;
      end
      field.x = opd_lane_src(lane.x, wide);
      field.y = opd_lane_src(lane.y, wide);
    end
    return field;
  endfunction

  // Destinations of a described lane
  function automatic um_vpe_dest_t desc_vdest(um_lane_t lane, logic wide);
    um_vpe_dest_t dest;
    dest = '0;
    if (lane.valid) begin
      dest.xd  = opd_dest(lane.xd, wide);
      dest.xs  = opd_dest(lane.xs, wide);
      dest.yd  = opd_dest(lane.yd, wide);
      dest.zd  = opd_dest(lane.zd, wide);
      dest.tag = lane.tag;
    end
    return dest;
  endfunction

  // Basis lanes rotate their own operands in place
  function automatic um_bpe_dest_t desc_bdest(um_blane_t lane, logic wide);
    um_bpe_dest_t dest;
    dest = '0;
    if (lane.valid) begin
      dest.x = opd_dest(lane.x, wide);
      dest.y = opd_dest(lane.y, wide);
    end
    return dest;
  endfunction

  function automatic um_group_extra_t desc_extra(um_group_desc_t desc, um_pe_idx_t vbase,
                                                 logic wide);
    um_group_extra_t extra;
    extra = '0;
    extra.clear = opd_dest(desc.clear, wide);
    extra.clear_re = desc.clear_re;
    extra.clear_im = desc.clear_im;
    extra.dir_wr = desc.dir_wr;
    extra.dir_wr_entry = desc.dir_wr_entry;
    extra.dir_pe = vbase;
    return extra;
  endfunction

endpackage
