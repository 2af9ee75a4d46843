// Logical-to-physical lane map from a lane-use mask
//
// Logical lane l is the l-th set bit of the use mask, counted from transmit
// physical lane 0, so one failed lane shifts every higher logical lane up by
// one and the spares above lane 15 fill the gap. We keep the map in registers
// and only load it while the link trains, because the rank sums are too deep
// to sit in front of the striping multiplexers.
module ura_lan_map
  import ura_pkg::*;
  import ura_lan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic map_load,
    input ura_lan_mask_t map_use_lanes,
    input ura_width_e map_width,

    output ura_lan_index_t map_physical[URA_NUM_LANES],
    output logic [URA_NUM_PHY_LANES-1:0][3:0] map_logical,
    output ura_lan_mask_t map_in_use
);

  ura_lan_index_t rank[URA_NUM_PHY_LANES];
  ura_lan_index_t width_lanes;
  ura_lan_index_t physical_next[URA_NUM_LANES];
  ura_lan_index_t physical_q[URA_NUM_LANES];
  logic [URA_NUM_PHY_LANES-1:0][3:0] logical_q;
  ura_lan_mask_t in_use_next;
  ura_lan_mask_t in_use_q;

  // Rank of each physical lane among the lanes in use
  always_comb begin
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      rank[lane] = '0;
      for (int lower = 0; lower < lane; lower++) begin
        rank[lane] = rank[lane] + ura_lan_index_t'(map_use_lanes[lower]);
      end
    end
  end

  always_comb begin
    case (map_width)
      URA_WIDTH_8: width_lanes = ura_lan_index_t'(URA_NUM_LANES / 2);
      URA_WIDTH_4: width_lanes = ura_lan_index_t'(URA_NUM_LANES / 4);
      default: width_lanes = ura_lan_index_t'(URA_NUM_LANES);
    endcase
  end

  // Lanes taken and the physical lane of each logical lane
  always_comb begin
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      in_use_next[lane] = map_use_lanes[lane] && (rank[lane] < width_lanes);
    end
    for (int logical = 0; logical < URA_NUM_LANES; logical++) begin
      physical_next[logical] = '0;
      for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
        if (in_use_next[lane] && (rank[lane] == ura_lan_index_t'(logical))) begin
          physical_next[logical] = physical_next[logical] | ura_lan_index_t'(lane);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q  <= '0;
      logical_q <= '0;
      for (int logical = 0; logical < URA_NUM_LANES; logical++) begin
        physical_q[logical] <= ura_lan_index_t'(logical);
      end
    end else if (map_load) begin
      in_use_q <= in_use_next;
      for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
        logical_q[lane] <= rank[lane][3:0];
      end
      physical_q <= physical_next;
    end
  end

  assign map_physical = physical_q;
  assign map_logical  = logical_q;
  assign map_in_use   = in_use_q;

endmodule
