// One field extractor of the parser
module ura_prs_field
  import ura_pkg::*;
  import ura_prs_pkg::*;
(
    input logic [URA_PRS_REACH_BITS-1:0] slot_bits,
    input logic [URA_PRS_LEN_BASE_BITS-1:0] len_base,
    input logic [URA_PRS_LEN_FIELD_BITS-1:0] len_field,
    input ura_prs_field_t field,
    output logic [URA_REC_LANE_BITS-1:0] lane
);

  logic [URA_REC_LANE_BITS-1:0] shifted;
  logic [URA_REC_LANE_BITS-1:0] width_mask;
  logic [URA_PRS_ROOM_BITS-1:0] base_room;
  logic [URA_PRS_ROOM_BITS-1:0] room;
  logic [URA_REC_LANE_BITS-1:0] room_mask;

  // Shift and width
  ura_prs_shift #(
      .OUT_BITS(URA_REC_LANE_BITS)
  ) u_shift (
      .slot_bits(slot_bits),
      .offset(field.offset),
      .result(shifted)
  );

  assign width_mask = {URA_REC_LANE_BITS{1'b1}} >> (~field.width_m1);

  // Bits past the end of the slot read as zero, so a record never shows stale
  // FIFO bytes or bytes of the next slot. The room left after the offset is
  // formed from the length base first, because the length field comes late.
  assign base_room = URA_PRS_ROOM_BITS'({len_base, 3'b000}) - URA_PRS_ROOM_BITS'(field.offset);
  assign room = base_room + URA_PRS_ROOM_BITS'({len_field, 3'b000});

  always_comb begin
    if (room[URA_PRS_ROOM_BITS-1]) begin
      room_mask = '0;
    end else if (room[URA_PRS_ROOM_BITS-2:URA_PRS_WIDTH_BITS-1] != '0) begin
      room_mask = '1;
    end else begin
      room_mask = ~({URA_REC_LANE_BITS{1'b1}} << room[URA_PRS_WIDTH_BITS-2:0]);
    end
  end

  assign lane = field.en ? (shifted & width_mask & room_mask) : '0;

endmodule
