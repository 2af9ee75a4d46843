// Table-driven receive parser
//
// We keep up to eight received payloads in a flop FIFO and frame one slot a
// cycle from a window made of the oldest payload and the one behind it, with
// credit blocks skipped and a slot followed by NOP padding finishing its flit
// in the same cycle. The slot type and the state bit pick a table entry,
// which gives the slot length, the channel and eight fields that are shifted
// out of the window into the record image lanes. Framing, lookup and
// extraction all happen in r5 from a slot position held in register copies
// near each use, and the record is registered at its end.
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
  localparam int unsigned LOOK_BYTES = 1 << URA_PRS_LEN_FIELD_BITS;
  localparam int unsigned FRAME_BITS = $bits(ura_prs_frame_t);
  localparam int unsigned LAYOUT_BITS = $bits(ura_prs_layout_t);

  typedef enum logic [URA_PRS_POP_BITS-1:0] {
    POP_NONE = 2'd0,
    POP_ONE  = 2'd1,
    POP_TWO  = 2'd2
  } pop_e;

  // Framing state
  logic frame_start_r5;
  logic frame_state_r5;
  logic frame_halt_r5;

  // Payload FIFO
  ura_prs_flit_t rty_prs_flit_r4;
  /* verilator lint_off UNUSEDSIGNAL */  // the head credit flag is taken ahead, from the FIFO
  ura_prs_flit_t head_flit_r5;
  /* verilator lint_on UNUSEDSIGNAL */
  ura_prs_flit_t next_flit_r5;
  /* verilator lint_off UNUSEDSIGNAL */  // the framer reads the registered presence flags instead
  logic [URA_PRS_COUNT_BITS-1:0] fifo_count_r5;
  /* verilator lint_on UNUSEDSIGNAL */
  pop_e fifo_pop_r5;
  logic fifo_head_credit_r5;
  logic fifo_head_present_r5;
  logic fifo_next_present_r5;
  logic [URA_PRS_STRIP_COPIES-1:0] next_strip_r5;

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
      .head_credit_next(fifo_head_credit_r5),
      .head_present(fifo_head_present_r5),
      .next_present(fifo_next_present_r5),
      .next_strip(next_strip_r5),
      .count(fifo_count_r5)
  );

  // Local copies of static inputs. The FEC mode and the table change only
  // while the link is down, so the copies are exact once slots arrive, and the
  // framing loop starts at flops instead of 30% into the cycle. The FEC mode
  // has one copy per group of joined bytes that depend on it.
  ura_fec_e fec_mode_r5;
  logic [URA_PRS_FEC_GROUPS-1:0] fec_join_r5;
  ura_prs_frame_t [URA_PRS_ENTRIES-1:0] frame_table_r5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fec_mode_r5 <= URA_FEC_NONE;
    end else begin
      fec_mode_r5 <= lan_all_fec_mode;
    end
  end

  // Synthesis merges register bits with the same input, even within one
  // keep block, so every copy gets its own block.
  for (genvar group = 0; group < URA_PRS_FEC_GROUPS; group++) begin : g_fec_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fec_join_r5[group] <= 1'b0;
      end else begin
        fec_join_r5[group] <= (lan_all_fec_mode == URA_FEC_SSC3);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_table_r5 <= '0;
    end else begin
      for (int index = 0; index < URA_PRS_ENTRIES; index++) begin
        frame_table_r5[index] <= '{
            valid: csr_prs_table[index].valid,
            next_state: csr_prs_table[index].next_state,
            len_base: csr_prs_table[index].len_base,
            len_width: csr_prs_table[index].len_width,
            len_offset: csr_prs_table[index].len_offset
        };
      end
    end
  end

  // Slot position copies. The binary copy feeds the arithmetic, the spread
  // copies select the window shifter stages and the two one-hot copies pick
  // the type nibble for the framing and the field lookups. The keep attribute
  // stops synthesis from merging copies that have the same input.
  logic [URA_PRS_POS_BITS-1:0] slot_pos_r5;
  logic [URA_PRS_SELECT_COPIES-1:0] slot_spread_r5;
  logic [URA_PAYLOAD_MAX_BYTES-1:0] slot_frame_hot_r5;
  logic [URA_PAYLOAD_MAX_BYTES-1:0] slot_field_hot_r5;
  logic [URA_PRS_POS_BITS-1:0] slot_pos_next_r5;
  logic [URA_PAYLOAD_MAX_BYTES-1:0] slot_hot_next_r5;
  logic [URA_PRS_SELECT_COPIES-1:0] slot_spread_next_r5;

  for (genvar byte_index = 0; byte_index < URA_PAYLOAD_MAX_BYTES; byte_index++) begin : g_hot
    assign slot_hot_next_r5[byte_index] = (slot_pos_next_r5 == URA_PRS_POS_BITS'(byte_index));
  end

  assign slot_spread_next_r5 = ura_prs_select_spread(slot_pos_next_r5);

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pos_r5 <= '0;
      slot_frame_hot_r5 <= URA_PAYLOAD_MAX_BYTES'(1);
      slot_field_hot_r5 <= URA_PAYLOAD_MAX_BYTES'(1);
    end else begin
      slot_pos_r5 <= slot_pos_next_r5;
      slot_frame_hot_r5 <= slot_hot_next_r5;
      slot_field_hot_r5 <= slot_hot_next_r5;
    end
  end

  for (genvar copy = 0; copy < URA_PRS_SELECT_COPIES; copy++) begin : g_spread
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_spread_r5[copy] <= 1'b0;
      end else begin
        slot_spread_r5[copy] <= slot_spread_next_r5[copy];
      end
    end
  end

  // Geometry from registered state
  logic [URA_PRS_POS_BITS-1:0] payload_bytes_r5;
  logic [URA_PRS_POS_BITS-1:0] next_skip_r5;
  logic [URA_PRS_SUM_BITS-1:0] head_room_r5;
  logic [URA_PRS_SUM_BITS-1:0] two_room_r5;
  logic [URA_PRS_SUM_BITS-1:0] straddle_base_r5;
  logic head_ready_r5;
  logic next_ready_r5;

  assign payload_bytes_r5 = (fec_mode_r5 == URA_FEC_SSC3) ? PAYLOAD_FEC : PAYLOAD_MAX;
  assign next_skip_r5 = next_flit_r5.credit ? CREDIT_SKIP : '0;
  assign head_room_r5 = URA_PRS_SUM_BITS'(payload_bytes_r5 - slot_pos_r5);
  assign straddle_base_r5 = URA_PRS_SUM_BITS'(payload_bytes_r5) - URA_PRS_SUM_BITS'(next_skip_r5);
  assign two_room_r5 = head_room_r5 + straddle_base_r5;
  assign head_ready_r5 = fifo_head_present_r5 && !frame_halt_r5 && !lan_all_down;
  assign next_ready_r5 = fifo_next_present_r5;

  // Two-payload window starting at the slot
  logic [URA_PAYLOAD_BITS-1:0] next_bits_r5;
  logic [URA_PRS_WINDOW_BYTES-1:0][7:0] joined_bytes_r5;
  logic [URA_PRS_REACH_BITS-1:0] window_bits_r5;

  // Credit block strip. The select is the credit flag of a present next
  // payload, registered in the FIFO with one copy per two bytes, so no
  // select drives more than 16 multiplexers.
  for (genvar byte_index = 0; byte_index < URA_PAYLOAD_MAX_BYTES; byte_index++) begin : g_strip
    localparam int unsigned COPY = byte_index / URA_PRS_STRIP_BYTES;
    logic [7:0] stripped_byte;

    if (byte_index + URA_CREDIT_BYTES < URA_PAYLOAD_MAX_BYTES) begin : g_move
      assign stripped_byte = next_flit_r5.payload[8*(byte_index+URA_CREDIT_BYTES)+:8];
    end else begin : g_past
      assign stripped_byte = '0;
    end
    assign next_bits_r5[8*byte_index+:8] = next_strip_r5[COPY] ? stripped_byte
                                                               : next_flit_r5.payload[8*byte_index+:8];
  end

  // With FEC on the next payload starts at byte 52 and the window ends at byte 110
  for (genvar byte_index = 0; byte_index < URA_PRS_WINDOW_BYTES; byte_index++) begin : g_join
    logic [7:0] full_byte;

    if (byte_index < URA_PAYLOAD_MAX_BYTES) begin : g_head
      assign full_byte = head_flit_r5.payload[8*byte_index+:8];
    end else begin : g_next
      assign full_byte = next_bits_r5[8*(byte_index-URA_PAYLOAD_MAX_BYTES)+:8];
    end

    if (byte_index < URA_PAYLOAD_FEC_BYTES) begin : g_head_only
      assign joined_bytes_r5[byte_index] = full_byte;
    end else begin : g_by_mode
      localparam int unsigned FEC_GROUP = (byte_index - URA_PAYLOAD_FEC_BYTES) / URA_PRS_GROUP_BYTES;
      logic [7:0] fec_byte;

      if (byte_index < URA_PAYLOAD_FEC_BYTES + URA_PAYLOAD_MAX_BYTES) begin : g_fec_next
        assign fec_byte = next_bits_r5[8*(byte_index-URA_PAYLOAD_FEC_BYTES)+:8];
      end else begin : g_fec_past
        assign fec_byte = '0;
      end
      assign joined_bytes_r5[byte_index] = fec_join_r5[FEC_GROUP] ? fec_byte : full_byte;
    end
  end

  ura_prs_window u_window (
      .joined_bits (joined_bytes_r5),
      .shift_select(slot_spread_r5),
      .window_bits (window_bits_r5)
  );

  // Table lookup. The type nibble is picked from the head payload by its own
  // one-hot position copy, so the lookup does not wait for the window
  // shifter. The framing fields come from the local table copy.
  logic [URA_PRS_TYPE_BITS-1:0] frame_type_bits_r5;
  logic [URA_PRS_TYPE_BITS-1:0] field_type_bits_r5;
  ura_slot_type_e slot_type_r5;
  ura_slot_type_e field_type_r5;
  logic [URA_PRS_ENTRIES-1:0] frame_hit_r5;
  logic [URA_PRS_ENTRIES-1:0] field_hit_r5;
  ura_prs_frame_t frame_entry_r5;
  ura_prs_layout_t layout_r5;
  ura_prs_entry_t entry_r5;

  always_comb begin
    frame_type_bits_r5 = '0;
    field_type_bits_r5 = '0;
    for (int byte_index = 0; byte_index < URA_PAYLOAD_MAX_BYTES; byte_index++) begin
      frame_type_bits_r5 |= {URA_PRS_TYPE_BITS{slot_frame_hot_r5[byte_index]}} &
          head_flit_r5.payload[8*byte_index+:URA_PRS_TYPE_BITS];
      field_type_bits_r5 |= {URA_PRS_TYPE_BITS{slot_field_hot_r5[byte_index]}} &
          head_flit_r5.payload[8*byte_index+:URA_PRS_TYPE_BITS];
    end
  end

  assign slot_type_r5  = ura_slot_type_e'(frame_type_bits_r5);
  assign field_type_r5 = ura_slot_type_e'(field_type_bits_r5);

  for (genvar index = 0; index < URA_PRS_ENTRIES; index++) begin : g_hit
    assign frame_hit_r5[index] = ({frame_state_r5, slot_type_r5} == URA_PRS_INDEX_BITS'(index));
    assign field_hit_r5[index] = ({frame_state_r5, field_type_r5} == URA_PRS_INDEX_BITS'(index));
  end

  always_comb begin
    frame_entry_r5 = '0;
    layout_r5 = '0;
    for (int index = 0; index < URA_PRS_ENTRIES; index++) begin
      frame_entry_r5 |= {FRAME_BITS{frame_hit_r5[index]}} & frame_table_r5[index];
      layout_r5 |= {LAYOUT_BITS{field_hit_r5[index]}} &
          {csr_prs_table[index].chan, csr_prs_table[index].field};
    end
  end

  assign entry_r5 = '{
          valid: frame_entry_r5.valid,
          chan: layout_r5.chan,
          next_state: frame_entry_r5.next_state,
          len_base: frame_entry_r5.len_base,
          len_width: frame_entry_r5.len_width,
          len_offset: frame_entry_r5.len_offset,
          field: layout_r5.field
      };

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
  logic slot_start_next_r5;

  always_comb begin
    fifo_pop_r5 = POP_NONE;
    frame_pos_next_r5 = slot_pos_r5;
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

  // At the start of a flit the position is its first slot byte, taken from
  // the credit flag of whatever becomes the head, including a payload that is
  // written in this cycle. While the FIFO is empty the flag is refreshed
  // every cycle, so the position is right as soon as a payload arrives.
  assign slot_start_next_r5 = lan_all_down || frame_start_next_r5;
  assign slot_pos_next_r5 = !slot_start_next_r5 ? frame_pos_next_r5 :
      fifo_head_credit_r5 ? CREDIT_SKIP : '0;

  // Framing registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start_r5 <= 1'b1;
      frame_state_r5 <= 1'b0;
      frame_halt_r5  <= 1'b0;
    end else if (lan_all_down) begin
      frame_start_r5 <= 1'b1;
      frame_state_r5 <= 1'b0;
      frame_halt_r5  <= 1'b0;
    end else begin
      if (frame_update_r5) begin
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
