// GMD control definitions

package um_gmd_pkg;

  import um_pkg::*;
  import um_step_pkg::*;

  // Equalization limits
  localparam int unsigned GMD_TOL_SHIFT = 13;
  localparam int unsigned GMD_TOL_BOUND_W = FIX_FRAC - GMD_TOL_SHIFT;
  localparam int unsigned GMD_SLOTS = 4;
  localparam int unsigned GMD_ROUND_W = 5;

  typedef logic [ORDER_MAX-1:0] um_gmd_nodes_t;
  typedef logic [GMD_SLOTS-1:0] um_gmd_slots_t;
  typedef logic [GMD_ROUND_W-1:0] um_gmd_round_t;

  // Scalar writes of one writeback, one per bank
  typedef struct packed {
    um_gmd_src_e            src;
    logic [SCALAR_HI_W-1:0] hi;
    um_flt_t                data;
  } um_gmd_write_t;

  typedef struct packed {
    logic                             valid;
    um_ctx_id_t                       ctx;
    um_gmd_write_t [SCALAR_BANKS-1:0] scalar;
    um_wb_value_t [NUM_BANKS-1:0]     value;
  } um_gmd_snoop_t;

  // Exponents of the superdiagonal elements (k, k + 1)
  typedef logic [ORDER_MAX-2:0][FLT_EXP_W-1:0] um_gmd_super_t;

  // Writes that have reached the copies
  typedef struct packed {
    um_ctx_id_t              ctx;
    logic [SCALAR_BANKS-1:0] g;
    um_gmd_nodes_t           t0;
    um_gmd_slots_t           s1;
    um_gmd_slots_t           s2;
  } um_gmd_copied_t;

  // V_k writes with their tolerance bits
  typedef struct packed {
    um_ctx_id_t    ctx;
    um_gmd_nodes_t v;
    um_gmd_nodes_t settled;
  } um_gmd_settled_t;

  // Entry that serves as the target t
  typedef enum logic [1:0] {
    GMD_T0 = 2'd0,
    GMD_T1 = 2'd1,
    GMD_T4 = 2'd2
  } um_gmd_target_e;

  // Payload of a round plan
  localparam int unsigned GMD_SET_LSB = 0;
  localparam int unsigned GMD_TARGET_LSB = 8;

  // Decision a context waits for next
  typedef enum logic [1:0] {
    GMD_AT_RANK  = 2'd0,
    GMD_AT_FIRST = 2'd1,
    GMD_AT_START = 2'd2,
    GMD_AT_ROUND = 2'd3
  } um_gmd_stage_e;

  // Node entries T0 and T1 of each slot, nodes 2j + 1 and 2j + 2 of slot j
  localparam logic [GMD_SLOTS-1:0][SCALAR_IDX_W-1:0] GMD_SLOT_T0 = um_seq_gmd_pkg::GMD_NODE_T0;
  localparam logic [GMD_SLOTS-1:0][SCALAR_IDX_W-1:0] GMD_SLOT_T1 = um_seq_gmd_pkg::GMD_NODE_T1;

  // Nodes 1 to N - 1
  function automatic um_gmd_nodes_t order_nodes(um_order_t order);
    um_gmd_nodes_t nodes;
    for (int unsigned k = 0; k < ORDER_MAX; k++) begin
      nodes[k] = (k >= 1) && (k < 32'(order));
    end
    return nodes;
  endfunction

  // Nodes of one parity
  function automatic um_gmd_nodes_t parity_nodes(logic odd);
    return odd ? um_gmd_nodes_t'(8'b1010_1010) : um_gmd_nodes_t'(8'b0101_0100);
  endfunction

  // Slots that hold a node of the set
  function automatic um_gmd_slots_t node_slots(um_gmd_nodes_t nodes);
    um_gmd_slots_t slots;
    for (int unsigned j = 0; j < GMD_SLOTS; j++) begin
      slots[j] = nodes[2*j+1] || ((2 * j + 2 < ORDER_MAX) && nodes[(2*j+2)%ORDER_MAX]);
    end
    return slots;
  endfunction

endpackage
