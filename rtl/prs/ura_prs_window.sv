// Byte shift of the joined payloads down to the slot position
module ura_prs_window
  import ura_pkg::*;
  import ura_prs_pkg::*;
(
    input logic [URA_PRS_WINDOW_BITS-1:0] joined_bits,
    input logic [URA_PRS_SELECT_COPIES-1:0] shift_select,
    output logic [URA_PRS_REACH_BITS-1:0] window_bits
);

  // Each stage keeps only the bytes the window can still reach. Every group of
  // four output bytes of a stage takes its select from its own register copy
  // of the slot position, so no select drives more than 32 multiplexers and
  // none waits for a buffer tree.
  for (genvar stage = 0; stage < URA_PRS_POS_BITS; stage++) begin : g_stage
    localparam int unsigned STEP = 1 << (URA_PRS_POS_BITS - 1 - stage);
    localparam int unsigned KEEP_BYTES = ura_prs_stage_bytes(stage);
    localparam int unsigned IN_BITS = (KEEP_BYTES + STEP) * 8;
    localparam int unsigned BASE = ura_prs_select_base(stage);

    logic [KEEP_BYTES+STEP-1:0][7:0] stage_in;
    /* verilator lint_off UNUSEDSIGNAL */  // the last byte reaches one bit past the window
    logic [KEEP_BYTES-1:0][7:0] stage_out;
    /* verilator lint_on UNUSEDSIGNAL */

    if (stage == 0) begin : g_first
      assign stage_in = IN_BITS'(joined_bits);
    end else begin : g_next
      assign stage_in = IN_BITS'(g_stage[stage-1].stage_out);
    end

    for (genvar index = 0; index < KEEP_BYTES; index++) begin : g_byte
      assign stage_out[index] = shift_select[BASE+index/URA_PRS_GROUP_BYTES] ? stage_in[index+STEP]
                                                                             : stage_in[index];
    end
  end

  assign window_bits = URA_PRS_REACH_BITS'(g_stage[URA_PRS_POS_BITS-1].stage_out);

endmodule
