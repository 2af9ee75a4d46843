// Right shift of the slot window by a bit offset, for a narrow result
module ura_prs_shift
  import ura_pkg::*;
  import ura_prs_pkg::*;
#(
    parameter  int unsigned OUT_BITS  = URA_REC_LANE_BITS,
    localparam int unsigned SPAN_BITS = OUT_BITS + (1 << URA_PRS_OFFSET_BITS) - 1
) (
    input logic [SPAN_BITS-1:0] slot_bits,
    input logic [URA_PRS_OFFSET_BITS-1:0] offset,
    output logic [OUT_BITS-1:0] result
);

  // We shift by the high offset bits first, so each stage keeps only the bits
  // the result can still reach. This is about a fifth of the muxes of a plain
  // shift on the whole window.
  for (genvar stage = 0; stage < URA_PRS_OFFSET_BITS; stage++) begin : g_stage
    localparam int unsigned STEP = 1 << (URA_PRS_OFFSET_BITS - 1 - stage);
    localparam int unsigned IN_BITS = OUT_BITS + 2 * STEP - 1;
    localparam int unsigned KEEP_BITS = OUT_BITS + STEP - 1;

    logic [  IN_BITS-1:0] stage_in;
    logic [KEEP_BITS-1:0] stage_out;

    if (stage == 0) begin : g_first
      assign stage_in = slot_bits;
    end else begin : g_next
      assign stage_in = g_stage[stage-1].stage_out;
    end

    assign stage_out = offset[URA_PRS_OFFSET_BITS-1-stage] ? stage_in[STEP+:KEEP_BITS]
                                                           : stage_in[KEEP_BITS-1:0];
  end

  assign result = g_stage[URA_PRS_OFFSET_BITS-1].stage_out;

endmodule
