// Table-driven receive parser
//
// We keep up to eight received payloads in a flop FIFO and frame one slot a
// cycle from a window made of the oldest payload and the one behind it, with
// credit blocks skipped and a slot followed by NOP padding finishing its flit
// in the same cycle. The slot type and the state bit pick a table entry,
// which gives the slot length, the channel and eight fields that are shifted
// out of the window into the record image lanes. Framing, lookup and
// extraction all happen in r5, and the record is registered at its end.
module ura_prs
  import ura_pkg::*;
  import ura_prs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Payload from the retry unit
    input logic rty_prs_valid_r4,
    input ura_payload_t rty_prs_payload_r4,
    input logic rty_prs_credit_r4,
    output logic prs_rty_room_r4,
    // Records to the receive queues
    output logic prs_vc_valid_r6,
    output ura_chan_e prs_vc_chan_r6,
    output ura_rec_image_t prs_vc_rec_r6,
    // Control
    input ura_prs_table_t csr_prs_table,
    input ura_fec_e lan_all_fec_mode,
    input logic lan_all_down,
    output ura_prs_evt_t prs_csr_evt
);

  localparam logic [URA_PRS_POS_BITS-1:0] CREDIT_SKIP = URA_PRS_POS_BITS'(URA_CREDIT_BYTES);
  localparam logic [URA_PRS_POS_BITS-1:0] PAYLOAD_FEC = URA_PRS_POS_BITS'(URA_PAYLOAD_FEC_BYTES);
  localparam logic [URA_PRS_POS_BITS-1:0] PAYLOAD_MAX = URA_PRS_POS_BITS'(URA_PAYLOAD_MAX_BYTES);
  localparam int unsigned LEN_REACH_BITS = URA_PRS_LEN_FIELD_BITS + (1 << URA_PRS_OFFSET_BITS) - 1;
  localparam int unsigned FEC_HEAD_BITS = URA_PAYLOAD_FEC_BYTES * 8;
  localparam int unsigned LOOK_BYTES = 1 << URA_PRS_LEN_FIELD_BITS;

  typedef enum logic [URA_PRS_POP_BITS-1:0] {
    POP_NONE = 2'd0,
    POP_ONE  = 2'd1,
    POP_TWO  = 2'd2
  } pop_e;

  // Framing state
  logic [URA_PRS_POS_BITS-1:0] frame_pos_r5;
  logic frame_start_r5;
  logic frame_state_r5;
  logic frame_halt_r5;

  // Payload FIFO
  ura_prs_flit_t rty_prs_flit_r4;
  ura_prs_flit_t head_flit_r5;
  ura_prs_flit_t next_flit_r5;
  logic [URA_PRS_COUNT_BITS-1:0] fifo_count_r5;
  pop_e fifo_pop_r5;

  assign rty_prs_flit_r4 = '{credit: rty_prs_credit_r4, payload: rty_prs_payload_r4};

  ura_prs_fifo u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(lan_all_down),
      .write_valid(rty_prs_valid_r4),
      .write_flit(rty_prs_flit_r4),
      .write_room(prs_rty_room_r4),
      .pop_count(fifo_pop_r5),
      .head_flit(head_flit_r5),
      .next_flit(next_flit_r5),
      .count(fifo_count_r5)
  );

  // Geometry from registered state
  logic [URA_PRS_POS_BITS-1:0] payload_bytes_r5;
  logic [URA_PRS_POS_BITS-1:0] head_skip_r5;
  logic [URA_PRS_POS_BITS-1:0] next_skip_r5;
  logic [URA_PRS_POS_BITS-1:0] slot_pos_r5;
  logic [URA_PRS_SUM_BITS-1:0] head_room_r5;
  logic [URA_PRS_SUM_BITS-1:0] two_room_r5;
  logic [URA_PRS_SUM_BITS-1:0] straddle_base_r5;
  logic head_ready_r5;
  logic next_ready_r5;

  assign payload_bytes_r5 = (lan_all_fec_mode == URA_FEC_SSC3) ? PAYLOAD_FEC : PAYLOAD_MAX;
  assign head_skip_r5 = head_flit_r5.credit ? CREDIT_SKIP : '0;
  assign next_skip_r5 = next_flit_r5.credit ? CREDIT_SKIP : '0;
  assign slot_pos_r5 = frame_start_r5 ? head_skip_r5 : frame_pos_r5;
  assign head_room_r5 = URA_PRS_SUM_BITS'(payload_bytes_r5 - slot_pos_r5);
  assign straddle_base_r5 = URA_PRS_SUM_BITS'(payload_bytes_r5) - URA_PRS_SUM_BITS'(next_skip_r5);
  assign two_room_r5 = head_room_r5 + straddle_base_r5;
  assign head_ready_r5 = (fifo_count_r5 != '0) && !frame_halt_r5 && !lan_all_down;
  assign next_ready_r5 = (fifo_count_r5 > URA_PRS_COUNT_BITS'(1));

  // Two-payload window starting at the slot
  logic [URA_PAYLOAD_BITS-1:0] next_bits_r5;
  logic [URA_PRS_WINDOW_BITS-1:0] joined_bits_r5;
  logic [URA_PRS_REACH_BITS-1:0] window_bits_r5;

  // The strip select is qualified with the next flit being present, which
  // also keeps the credit flag flop from driving the whole word by itself.
  logic next_strip_r5;

  assign next_strip_r5 = next_flit_r5.credit && next_ready_r5;
  assign next_bits_r5 = next_strip_r5 ? (next_flit_r5.payload >> (URA_CREDIT_BYTES * 8))
                                      : next_flit_r5.payload;

  always_comb begin
    if (lan_all_fec_mode == URA_FEC_SSC3) begin
      joined_bits_r5 = URA_PRS_WINDOW_BITS'({
        next_bits_r5, head_flit_r5.payload[FEC_HEAD_BITS-1:0]
      });
    end else begin
      joined_bits_r5 = {next_bits_r5, head_flit_r5.payload};
    end
  end

  assign window_bits_r5 = URA_PRS_REACH_BITS'(joined_bits_r5 >> {slot_pos_r5, 3'b000});

  // Table lookup. The type nibble is picked from the head payload by its own
  // narrow multiplexer, so the loop does not wait for the window shifter.
  logic [URA_PAYLOAD_MAX_BYTES-1:0][URA_PRS_TYPE_BITS-1:0] head_types_r5;
  ura_slot_type_e slot_type_r5;
  ura_prs_entry_t entry_r5;

  for (genvar byte_index = 0; byte_index < URA_PAYLOAD_MAX_BYTES; byte_index++) begin : g_type
    assign head_types_r5[byte_index] = head_flit_r5.payload[8*byte_index+:URA_PRS_TYPE_BITS];
  end

  assign slot_type_r5 = ura_slot_type_e'(head_types_r5[slot_pos_r5]);
  assign entry_r5 = csr_prs_table[{frame_state_r5, slot_type_r5}];

  // Length field
  logic [URA_PRS_LEN_FIELD_BITS-1:0] len_raw_r5;
  logic [URA_PRS_LEN_FIELD_BITS-1:0] len_field_r5;

  ura_prs_shift #(
      .OUT_BITS(URA_PRS_LEN_FIELD_BITS)
  ) u_len_shift (
      .slot_bits(window_bits_r5[LEN_REACH_BITS-1:0]),
      .offset(entry_r5.len_offset),
      .result(len_raw_r5)
  );

  assign len_field_r5 = len_raw_r5 & ~({URA_PRS_LEN_FIELD_BITS{1'b1}} << entry_r5.len_width);

  // Slack left for the length field. We subtract the length base from the
  // room in the head payload, in both payloads and in a whole payload while
  // the length field is still being shifted out, so only a compare follows it.
  logic [URA_PRS_SLACK_BITS-1:0] head_slack_r5;
  logic [URA_PRS_SLACK_BITS-1:0] two_slack_r5;
  logic [URA_PRS_SLACK_BITS-1:0] max_slack_r5;
  logic [  URA_PRS_SUM_BITS-1:0] base_pos_r5;
  logic [  URA_PRS_SUM_BITS-1:0] base_straddle_pos_r5;

  assign head_slack_r5 = URA_PRS_SLACK_BITS'(head_room_r5) - URA_PRS_SLACK_BITS'(entry_r5.len_base);
  assign two_slack_r5 = URA_PRS_SLACK_BITS'(two_room_r5) - URA_PRS_SLACK_BITS'(entry_r5.len_base);
  assign max_slack_r5 = URA_PRS_SLACK_BITS'(payload_bytes_r5) - URA_PRS_SLACK_BITS'(entry_r5.len_base);
  assign base_pos_r5 = URA_PRS_SUM_BITS'(slot_pos_r5) + URA_PRS_SUM_BITS'(entry_r5.len_base);
  assign base_straddle_pos_r5 = base_pos_r5 - straddle_base_r5;

  // Before the next flit arrives, the window past the head payload holds stale
  // FIFO entries. We trust a length only when its field lies in the head
  // payload or the next flit is there, otherwise stale bytes could frame the
  // slot or raise a false error.
  logic [URA_PRS_ROOM_BITS-1:0] head_bits_r5;
  logic [URA_PRS_ROOM_BITS-1:0] len_field_end_r5;
  logic len_known_r5;

  assign head_bits_r5 = URA_PRS_ROOM_BITS'({head_room_r5, 3'b000});
  assign len_field_end_r5 = URA_PRS_ROOM_BITS'(entry_r5.len_offset) +
      URA_PRS_ROOM_BITS'(entry_r5.len_width);
  assign len_known_r5 = (entry_r5.len_width == '0) || (len_field_end_r5 <= head_bits_r5);

  // Lookahead for padding after the slot. We flag every window byte with a
  // NOP type nibble and shift the flags by the length base while the length
  // field is still being extracted, so only a bit select by the length field
  // is added to the framing loop.
  logic [LOOK_BYTES-1:0] nop_bytes_r5;
  logic [LOOK_BYTES-1:0] nop_after_base_r5;
  logic nop_after_r5;

  for (genvar byte_index = 0; byte_index < LOOK_BYTES; byte_index++) begin : g_nop
    if (byte_index <= URA_PAYLOAD_MAX_BYTES) begin : g_byte
      assign nop_bytes_r5[byte_index] = (window_bits_r5[8*byte_index+:4] == URA_SLOT_NOP);
    end else begin : g_past
      assign nop_bytes_r5[byte_index] = 1'b0;
    end
  end

  assign nop_after_base_r5 = nop_bytes_r5 >> entry_r5.len_base;
  assign nop_after_r5 = nop_after_base_r5[len_field_r5];

  // Checks and framing decision
  logic slot_nop_r5;
  logic len_bad_r5;
  logic fits_head_r5;
  logic ends_head_r5;
  logic fits_two_r5;
  logic ends_two_r5;
  logic frame_r5;
  logic take_r5;
  logic bad_slot_r5;
  logic bad_length_r5;

  assign slot_nop_r5 = (slot_type_r5 == URA_SLOT_NOP);
  assign fits_head_r5 = !head_slack_r5[URA_PRS_SLACK_BITS-1] &&
      (URA_PRS_SUM_BITS'(len_field_r5) <= head_slack_r5[URA_PRS_SUM_BITS-1:0]);
  assign ends_head_r5 = (URA_PRS_SLACK_BITS'(len_field_r5) == head_slack_r5);
  assign fits_two_r5 = !two_slack_r5[URA_PRS_SLACK_BITS-1] &&
      (URA_PRS_SUM_BITS'(len_field_r5) <= two_slack_r5[URA_PRS_SUM_BITS-1:0]);
  assign ends_two_r5 = (URA_PRS_SLACK_BITS'(len_field_r5) == two_slack_r5);
  assign len_bad_r5 = ((entry_r5.len_base == '0) && (len_field_r5 == '0)) ||
      max_slack_r5[URA_PRS_SLACK_BITS-1] ||
      (URA_PRS_SUM_BITS'(len_field_r5) > max_slack_r5[URA_PRS_SUM_BITS-1:0]);

  // A slot that leaves the head payload waits for the next flit. A slot that
  // would need a third flit cannot come from a legal formatter and is treated
  // as an over-long slot.
  assign frame_r5 = head_ready_r5 &&
      (slot_nop_r5 || !entry_r5.valid || next_ready_r5 ||
       (len_known_r5 && (len_bad_r5 || fits_head_r5)));
  assign bad_slot_r5 = frame_r5 && !slot_nop_r5 && !entry_r5.valid;
  assign bad_length_r5 = frame_r5 && !slot_nop_r5 && entry_r5.valid &&
      (len_bad_r5 || (!fits_head_r5 && !fits_two_r5));
  assign take_r5 = frame_r5 && !slot_nop_r5 && !bad_slot_r5 && !bad_length_r5;

  // Next position
  logic [URA_PRS_POS_BITS-1:0] frame_pos_next_r5;
  logic frame_start_next_r5;
  logic frame_update_r5;

  always_comb begin
    fifo_pop_r5 = POP_NONE;
    frame_pos_next_r5 = frame_pos_r5;
    frame_start_next_r5 = frame_start_r5;
    frame_update_r5 = 1'b0;

    if (frame_r5 && slot_nop_r5) begin
      fifo_pop_r5 = POP_ONE;
      frame_start_next_r5 = 1'b1;
      frame_update_r5 = 1'b1;
    end else if (take_r5 && fits_head_r5) begin
      frame_update_r5 = 1'b1;
      if (ends_head_r5 || nop_after_r5) begin
        fifo_pop_r5 = POP_ONE;
        frame_start_next_r5 = 1'b1;
      end else begin
        frame_pos_next_r5   = URA_PRS_POS_BITS'(base_pos_r5 + URA_PRS_SUM_BITS'(len_field_r5));
        frame_start_next_r5 = 1'b0;
      end
    end else if (take_r5) begin
      frame_update_r5 = 1'b1;
      if (ends_two_r5 || nop_after_r5) begin
        fifo_pop_r5 = POP_TWO;
        frame_start_next_r5 = 1'b1;
      end else begin
        fifo_pop_r5 = POP_ONE;
        frame_pos_next_r5 = URA_PRS_POS_BITS'(base_straddle_pos_r5 + URA_PRS_SUM_BITS'(len_field_r5));
        frame_start_next_r5 = 1'b0;
      end
    end
  end

  // Framing registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_pos_r5   <= '0;
      frame_start_r5 <= 1'b1;
      frame_state_r5 <= 1'b0;
      frame_halt_r5  <= 1'b0;
    end else if (lan_all_down) begin
      frame_pos_r5   <= '0;
      frame_start_r5 <= 1'b1;
      frame_state_r5 <= 1'b0;
      frame_halt_r5  <= 1'b0;
    end else begin
      if (frame_update_r5) begin
        frame_pos_r5   <= frame_pos_next_r5;
        frame_start_r5 <= frame_start_next_r5;
      end
      if (take_r5) begin
        frame_state_r5 <= entry_r5.next_state;
      end
      if (bad_slot_r5 || bad_length_r5) begin
        frame_halt_r5 <= 1'b1;
      end
    end
  end

  // Field extractors
  ura_rec_image_t rec_r5;

  for (genvar field_index = 0; field_index < URA_REC_FIELDS; field_index++) begin : g_field
    ura_prs_field u_field (
        .slot_bits(window_bits_r5),
        .len_base(entry_r5.len_base),
        .len_field(len_field_r5),
        .field(entry_r5.field[field_index]),
        .lane(rec_r5[field_index*URA_REC_LANE_BITS+:URA_REC_LANE_BITS])
    );
  end

  // Record and event registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_vc_valid_r6 <= 1'b0;
      prs_csr_evt <= '0;
    end else begin
      prs_vc_valid_r6 <= take_r5;
      prs_csr_evt <= '{bad_slot: bad_slot_r5, bad_length: bad_length_r5};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_vc_chan_r6 <= URA_CHAN_AR;
      prs_vc_rec_r6  <= '0;
    end else if (take_r5) begin
      prs_vc_chan_r6 <= entry_r5.chan;
      prs_vc_rec_r6  <= rec_r5;
    end
  end

endmodule
