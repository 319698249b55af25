// Value PE definitions

package um_pe_value_pkg;

  import um_pkg::*;

  // Stage layout
  localparam int unsigned CHAIN = CORDIC_ITERS + PE_LOCK_LAG;
  localparam int unsigned LOCK_QUAD_STAGE = PE_QUAD_STAGE + PE_LOCK_LAG;

  // Gain kinds
  localparam int unsigned KIND_W = 3;
  localparam logic [KIND_W-1:0] KIND_PASS = 3'd0;
  localparam logic [KIND_W-1:0] KIND_CIRC = 3'd1;
  localparam logic [KIND_W-1:0] KIND_HYP = 3'd2;
  localparam logic [KIND_W-1:0] KIND_SUM = 3'd3;
  localparam logic [KIND_W-1:0] KIND_THIRDS = 3'd4;
  localparam logic [KIND_W-1:0] KIND_FIFTHS = 3'd5;
  localparam logic [KIND_W-1:0] KIND_SEVENTHS = 3'd6;

  // Zero and copy-sign flags carried through the chain
  localparam int unsigned FLAGS_W = 5;
  localparam int unsigned FLAG_ZERO_X = 0;
  localparam int unsigned FLAG_ZERO_Y = 1;
  localparam int unsigned FLAG_ZERO_Z = 2;
  localparam int unsigned FLAG_SIGN_X = 3;
  localparam int unsigned FLAG_SIGN_Y = 4;

  // Operation control along the pipeline
  typedef struct packed {
    um_pe_op_e  op;
    logic       lock;
    logic       mirror;
    um_pe_idx_t dir_pe;
    logic       half;
    logic       pass;
    logic       follow_zero;
  } um_vpe_ctrl_t;

endpackage
