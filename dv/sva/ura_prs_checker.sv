// Assertions of the receive parser
module ura_prs_checker
  import ura_pkg::*;
  import ura_prs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic lan_all_down,
    input logic rty_prs_valid_r4,
    input ura_prs_flit_t rty_prs_flit_r4,
    input logic prs_rty_room_r4,
    input logic [URA_PRS_COUNT_BITS-1:0] fifo_count_r5,
    input logic [URA_PRS_POP_BITS-1:0] fifo_pop_r5,
    input ura_prs_flit_t head_flit_r5,
    input ura_prs_flit_t next_flit_r5,
    input logic fifo_head_present_r5,
    input logic fifo_next_present_r5,
    input logic [URA_PRS_STRIP_COPIES-1:0] next_strip_r5,
    input logic fifo_head_credit_r5,
    input logic frame_r5,
    input logic slot_nop_r5,
    input logic take_r5,
    input logic nop_after_r5,
    input logic bad_slot_r5,
    input logic bad_length_r5,
    input logic frame_start_r5,
    input logic frame_state_r5,
    input logic frame_halt_r5,
    input logic [URA_PRS_POS_BITS-1:0] slot_pos_r5,
    input logic [URA_PRS_SELECT_COPIES-1:0] slot_spread_r5,
    input logic [URA_PAYLOAD_MAX_BYTES-1:0] slot_frame_hot_r5,
    input logic [URA_PAYLOAD_MAX_BYTES-1:0] slot_field_hot_r5,
    input ura_fec_e lan_all_fec_mode,
    input ura_fec_e fec_mode_r5,
    input logic [URA_PRS_FEC_GROUPS-1:0] fec_join_r5,
    input logic prs_vc_valid_r6,
    input ura_prs_evt_t prs_csr_evt,
    input ura_slot_type_e slot_type_r5
);

  localparam logic [URA_PRS_COUNT_BITS-1:0] DEPTH = URA_PRS_COUNT_BITS'(URA_PRS_FIFO_DEPTH);

  logic fifo_push;
  assign fifo_push = rty_prs_valid_r4 && prs_rty_room_r4;

  // Payload FIFO
  property write_needs_room_p;
    @(posedge clk) disable iff (!rst_n) rty_prs_valid_r4 |-> prs_rty_room_r4;
  endproperty
  assert property (write_needs_room_p)
  else $error("payload written while the FIFO is full");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_count_r5 <= DEPTH)
  else $error("payload FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) URA_PRS_COUNT_BITS'(fifo_pop_r5) <= fifo_count_r5)
  else $error("payload FIFO underflow");

  assert property (@(posedge clk) disable iff (!rst_n) prs_rty_room_r4 == (fifo_count_r5 != DEPTH))
  else $error("room is not the registered free-entry flag");

  property count_tracks_p;
    @(posedge clk) disable iff (!rst_n) !lan_all_down |=> fifo_count_r5 == $past(
        fifo_count_r5
    ) + URA_PRS_COUNT_BITS'($past(
        fifo_push
    )) - URA_PRS_COUNT_BITS'($past(
        fifo_pop_r5
    ));
  endproperty
  assert property (count_tracks_p)
  else $error("payload FIFO count does not follow pushes and pops");

  assert property (@(posedge clk) disable iff (!rst_n) lan_all_down |=> fifo_count_r5 == '0)
  else $error("payload FIFO not cleared by link down");

  assert property (@(posedge clk) disable iff (!rst_n) lan_all_down |=> frame_start_r5)
  else $error("framer not at a flit start after link down");

  // Registered presence flags and credit strip copies
  logic next_strip_expected;
  assign next_strip_expected = next_flit_r5.credit && (fifo_count_r5 > URA_PRS_COUNT_BITS'(1));

  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_head_present_r5 == (fifo_count_r5 != '0) &&
      fifo_next_present_r5 == (fifo_count_r5 > URA_PRS_COUNT_BITS'(1)))
  else $error("payload FIFO presence flags disagree with the count");

  assert property (@(posedge clk) disable iff (!rst_n)
      next_strip_r5 == {URA_PRS_STRIP_COPIES{next_strip_expected}})
  else $error("credit strip copies disagree with the next payload");

  // Order through the shifting entries
  assert property (@(posedge clk) disable iff (!rst_n)
      !lan_all_down && fifo_pop_r5 == '0 && fifo_count_r5 != '0 |=> head_flit_r5 == $past(
      head_flit_r5
  ))
  else $error("payload FIFO head changed without a pop");

  assert property (@(posedge clk) disable iff (!rst_n)
      !lan_all_down && fifo_pop_r5 == URA_PRS_POP_BITS'(1) && fifo_count_r5 > URA_PRS_COUNT_BITS'(1)
      |=> head_flit_r5 == $past(
      next_flit_r5
  ))
  else $error("payload FIFO head after one pop is not the old next flit");

  assert property (@(posedge clk) disable iff (!rst_n)
      !lan_all_down ##1 fifo_count_r5 != '0 |-> head_flit_r5.credit == $past(
      fifo_head_credit_r5
  ))
  else $error("head credit flag taken ahead does not match the head");

  // Two tagged payloads, picked at random writes. Each shows as the head or
  // the next flit by its count of entries ahead and leaves with the pop that
  // reaches it, the first before the second.
  logic [URA_PRS_COUNT_BITS-1:0] fifo_pops;
  logic pick_first_q;
  logic pick_second_q;
  logic first_in_q;
  logic first_out_q;
  logic second_in_q;
  logic [URA_PRS_COUNT_BITS-1:0] first_ahead_q;
  logic [URA_PRS_COUNT_BITS-1:0] second_ahead_q;
  ura_prs_flit_t first_flit_q;
  ura_prs_flit_t second_flit_q;
  logic first_tag;
  logic second_tag;
  logic first_pop;
  logic second_pop;

  assign fifo_pops = URA_PRS_COUNT_BITS'(fifo_pop_r5);
  assign first_tag = fifo_push && !lan_all_down && pick_first_q && !first_in_q && !first_out_q;
  assign second_tag = fifo_push && !lan_all_down && pick_second_q && (first_in_q || first_out_q)
      && !second_in_q;
  assign first_pop = first_in_q && (first_ahead_q < fifo_pops);
  assign second_pop = second_in_q && (second_ahead_q < fifo_pops);

  always_ff @(posedge clk) begin
    pick_first_q  <= ($urandom_range(3) == 0);
    pick_second_q <= ($urandom_range(3) == 0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_in_q <= 1'b0;
      first_out_q <= 1'b0;
      second_in_q <= 1'b0;
      first_ahead_q <= '0;
      second_ahead_q <= '0;
    end else if (lan_all_down || second_pop) begin
      first_in_q <= 1'b0;
      first_out_q <= 1'b0;
      second_in_q <= 1'b0;
    end else begin
      if (first_tag) begin
        first_in_q <= 1'b1;
        first_ahead_q <= fifo_count_r5 - fifo_pops;
      end else if (first_pop) begin
        first_in_q  <= 1'b0;
        first_out_q <= 1'b1;
      end else if (first_in_q) begin
        first_ahead_q <= first_ahead_q - fifo_pops;
      end
      if (second_tag) begin
        second_in_q <= 1'b1;
        second_ahead_q <= fifo_count_r5 - fifo_pops;
      end else if (second_in_q) begin
        second_ahead_q <= second_ahead_q - fifo_pops;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_tag) begin
      first_flit_q <= rty_prs_flit_r4;
    end
    if (second_tag) begin
      second_flit_q <= rty_prs_flit_r4;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      first_in_q && first_ahead_q == '0 |-> head_flit_r5 == first_flit_q)
  else $error("tagged payload is not the head when its turn comes");

  assert property (@(posedge clk) disable iff (!rst_n)
      first_in_q && first_ahead_q == URA_PRS_COUNT_BITS'(1) |-> next_flit_r5 == first_flit_q)
  else $error("tagged payload is not the next flit when one entry is ahead");

  assert property (@(posedge clk) disable iff (!rst_n)
      second_in_q && second_ahead_q == '0 |-> head_flit_r5 == second_flit_q)
  else $error("second tagged payload is not the head when its turn comes");

  assert property (@(posedge clk) disable iff (!rst_n)
      second_in_q && second_ahead_q == URA_PRS_COUNT_BITS'(1) |-> next_flit_r5 == second_flit_q)
  else $error("second tagged payload is not the next flit when one entry is ahead");

  assert property (@(posedge clk) disable iff (!rst_n) second_pop |-> first_out_q || first_pop)
  else $error("payload FIFO reordered two payloads");

  assert property (@(posedge clk) disable iff (!rst_n)
      first_in_q |-> fifo_count_r5 > first_ahead_q)
  else $error("tagged payload lost from the FIFO");

  assert property (@(posedge clk) disable iff (!rst_n)
      second_in_q |-> fifo_count_r5 > second_ahead_q)
  else $error("second tagged payload lost from the FIFO");

  // One slot per cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {frame_r5 && slot_nop_r5, take_r5, bad_slot_r5, bad_length_r5}
  ))
  else $error("more than one framing outcome in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n) (take_r5 || bad_slot_r5 || bad_length_r5) |-> frame_r5)
  else $error("slot outcome without a framed slot");

  assert property (@(posedge clk) disable iff (!rst_n) prs_vc_valid_r6 |-> $past(take_r5))
  else $error("record without a framed slot");

  // Padding after a slot
  assert property (@(posedge clk) disable iff (!rst_n) take_r5 && nop_after_r5 |->
                   fifo_pop_r5 != '0)
  else $error("slot followed by padding did not pop its payload");

  assert property (@(posedge clk) disable iff (!rst_n) take_r5 && nop_after_r5 |=> frame_start_r5)
  else $error("slot followed by padding did not finish the flit");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop_r5 == URA_PRS_POP_BITS'(2) |-> take_r5)
  else $error("two payloads popped without a framed slot");

  // Slot position and its copies
  logic [URA_PAYLOAD_MAX_BYTES-1:0] slot_hot;
  logic copies_agree;
  logic fec_expected;
  logic fec_copies_agree;

  assign slot_hot = URA_PAYLOAD_MAX_BYTES'(1) << slot_pos_r5;
  assign copies_agree = (slot_spread_r5 == ura_prs_select_spread(
      slot_pos_r5
  )) && (slot_frame_hot_r5 == slot_hot) && (slot_field_hot_r5 == slot_hot);
  assign fec_expected = (lan_all_fec_mode == URA_FEC_SSC3);
  assign fec_copies_agree = (fec_mode_r5 == lan_all_fec_mode) &&
      (fec_join_r5 == {URA_PRS_FEC_GROUPS{fec_expected}});

  assert property (@(posedge clk) disable iff (!rst_n) slot_pos_r5 < URA_PRS_POS_BITS'(URA_PAYLOAD_MAX_BYTES))
  else $error("slot position past the payload");

  assert property (@(posedge clk) disable iff (!rst_n) copies_agree)
  else $error("slot position copies disagree");

  property start_position_p;
    @(posedge clk) disable iff (!rst_n) frame_start_r5 && fifo_count_r5 != '0 |->
        slot_pos_r5 == (head_flit_r5.credit ? URA_PRS_POS_BITS'(URA_CREDIT_BYTES) : '0);
  endproperty
  assert property (start_position_p)
  else $error("slot position at a flit start is not the first slot byte");

  // The FEC mode changes only while the link is down, a cycle ahead of its copies
  property fec_copy_p;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $stable(
        lan_all_fec_mode
    ) |-> fec_copies_agree;
  endproperty
  assert property (fec_copy_p)
  else $error("FEC mode copies disagree");

  // Inside a flit the head is present and a slot starts at the slot
  // position, so a NOP is met there only at a flit start
  assert property (@(posedge clk) disable iff (!rst_n)
      !frame_start_r5 |-> fifo_count_r5 != '0 && !slot_nop_r5)
  else $error("NOP at the slot position inside a flit");

  // State and halt
  property state_on_slot_p;
    @(posedge clk) disable iff (!rst_n) !lan_all_down && (frame_state_r5 != $past(
        frame_state_r5
    )) |-> $past(
        take_r5
    ) || $past(
        lan_all_down
    );
  endproperty
  assert property (state_on_slot_p)
  else $error("parser state changed without a framed slot");

  assert property (@(posedge clk) disable iff (!rst_n) frame_halt_r5 |-> !frame_r5)
  else $error("parser consumed a slot after a protocol error");

  assert property (@(posedge clk) disable iff (!rst_n) (bad_slot_r5 || bad_length_r5) |=> frame_halt_r5 || $past(
      lan_all_down
  ))
  else $error("protocol error did not stop the parser");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {prs_csr_evt.bad_slot, prs_csr_evt.bad_length}
  ))
  else $error("two parser events at once");

  // Table entries and states used by slots taken
  covergroup cg_prs_entry @(posedge clk iff (rst_n && take_r5 && !lan_all_down));
    cp_state: coverpoint frame_state_r5 {bins state[] = {[0 : 1]};}
    cp_type: coverpoint slot_type_r5 {bins slot_type[] = {[1 : 13]};}
    x_entry: cross cp_state, cp_type;
  endgroup

  cg_prs_entry entry_used = new();

endmodule

bind ura_prs ura_prs_checker u_ura_prs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lan_all_down(lan_all_down),
    .rty_prs_valid_r4(rty_prs_valid_r4),
    .rty_prs_flit_r4(rty_prs_flit_r4),
    .prs_rty_room_r4(prs_rty_room_r4),
    .fifo_count_r5(fifo_count_r5),
    .fifo_pop_r5(fifo_pop_r5),
    .head_flit_r5(head_flit_r5),
    .next_flit_r5(next_flit_r5),
    .fifo_head_present_r5(fifo_head_present_r5),
    .fifo_next_present_r5(fifo_next_present_r5),
    .next_strip_r5(next_strip_r5),
    .fifo_head_credit_r5(fifo_head_credit_r5),
    .frame_r5(frame_r5),
    .slot_nop_r5(slot_nop_r5),
    .take_r5(take_r5),
    .nop_after_r5(nop_after_r5),
    .bad_slot_r5(bad_slot_r5),
    .bad_length_r5(bad_length_r5),
    .frame_start_r5(frame_start_r5),
    .frame_state_r5(frame_state_r5),
    .frame_halt_r5(frame_halt_r5),
    .slot_pos_r5(slot_pos_r5),
    .slot_spread_r5(slot_spread_r5),
    .slot_frame_hot_r5(slot_frame_hot_r5),
    .slot_field_hot_r5(slot_field_hot_r5),
    .lan_all_fec_mode(lan_all_fec_mode),
    .fec_mode_r5(fec_mode_r5),
    .fec_join_r5(fec_join_r5),
    .prs_vc_valid_r6(prs_vc_valid_r6),
    .prs_csr_evt(prs_csr_evt),
    .slot_type_r5(slot_type_r5)
);
