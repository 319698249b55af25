// Placement of group lanes onto the PEs

module um_seq_place
  import um_step_pkg::*;
#(
    parameter type         lane_t = logic,
    parameter int unsigned LANES  = 16
) (
    // Lanes of each group, with the lanes in use
    input lane_t        [MAX_GROUPS-1:0][LANES-1:0] lane_i,
    input logic         [MAX_GROUPS-1:0][LANES-1:0] live_i,
    input um_pe_count_t [MAX_GROUPS-1:0]            base_i,

    // Lanes on the PEs, and a PE taken twice or a lane past the last PE
    output lane_t [LANES-1:0] pe_o,
    output logic              conflict_o
);

  // Place the lanes of each group from its PE base
  // The packer gives every group its own PE range, so each PE takes the OR
  // of the lanes that land on it, and no group needs a priority over another.
  always_comb begin
    lane_t [  LANES-1:0] shift;
    logic  [2*LANES-1:0] hit;
    logic  [  LANES-1:0] taken;
    pe_o = '0;
    taken = '0;
    conflict_o = 1'b0;
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      shift = lane_i[g];
      hit   = {{LANES{1'b0}}, live_i[g]};

      // Shift by one bit of the base per level
      for (int unsigned i = 0; i < PE_COUNT_W; i++) begin
        if (base_i[g][i]) begin
          shift = shift << ($bits(lane_t) << i);
          hit   = hit << (1 << i);
        end
      end
      pe_o |= shift;

      // Flag a PE taken twice or a lane past the last PE
      conflict_o |= ((hit[LANES-1:0] & taken) != '0) || (hit[2*LANES-1:LANES] != '0);
      taken |= hit[LANES-1:0];
    end
  end

endmodule
