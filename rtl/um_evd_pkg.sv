// EVD control definitions

package um_evd_pkg;

  import um_pkg::*;

  // Off-diagonal elements e_k, k = 0 to N - 2
  localparam int unsigned EVD_OFF = ORDER_MAX - 1;
  localparam int unsigned EVD_INDEX_W = 3;
  localparam int unsigned EVD_COUNT_W = 7;

  // Orders up to 4 take one quarter, larger ones four
  localparam int unsigned EVD_NARROW_MAX = 4;

  typedef logic [EVD_OFF-1:0] um_evd_mask_t;
  typedef logic [EVD_INDEX_W-1:0] um_evd_index_t;
  typedef logic [EVD_COUNT_W-1:0] um_evd_count_t;

  // Window answer payload
  localparam int unsigned EVD_LO_LSB = 0;
  localparam int unsigned EVD_HI_LSB = 3;
  localparam int unsigned EVD_MASK_LSB = 6;
  localparam int unsigned EVD_UPPER_BIT = 13;

  // Real parts of the tridiagonal of one context
  typedef struct packed {
    um_flt_t [EVD_OFF-1:0]   off;
    um_flt_t [ORDER_MAX-1:0] diag;
  } um_evd_tri_t;

  // Significand with the hidden bit, zero for a zero word
  localparam int unsigned EVD_SIG_W = FLT_FRAC_W + 1;

  function automatic logic [EVD_SIG_W-1:0] evd_significand(logic [FLT_EXP_W-1:0] exponent,
                                                           logic [FLT_FRAC_W-1:0] fraction);
    return (exponent == '0) ? '0 : {1'b1, fraction};
  endfunction

endpackage
