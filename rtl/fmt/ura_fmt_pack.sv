// Formatter two-flit packing window
//
// We keep the front and back flit payloads as one byte window and place each
// slot image at the fill point, after the front flit has left if it is taken
// in the same cycle. A credit block is reserved by skipping seven bytes where
// a flit is opened, at most one block waiting in the window, and only if the
// slot still fits. The free count tells the sequencer how long a slot the
// window can still take next cycle.
module ura_fmt_pack
  import ura_pkg::*;
  import ura_fmt_rom_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Execute stage
    input logic exec_write,
    input logic exec_start,
    input logic exec_end,
    input logic [FMT_FILL_BITS-1:0] exec_slot_len,
    input ura_payload_t exec_slot_image,
    input logic [FMT_FILL_BITS-1:0] exec_len_bound,
    output logic [FMT_FILL_BITS-1:0] pack_free,
    output logic pack_slot_open,
    output logic [FMT_FILL_BITS-1:0] pack_open_slot_len,
    output logic pack_overflow,

    // Retry side
    output logic fmt_rty_valid_t3,
    output ura_payload_t fmt_rty_payload_t3,
    output logic fmt_rty_credit_t3,
    input logic rty_fmt_take_t3,
    input logic rty_fmt_credit_due,

    // Control
    input ura_fec_e lan_all_fec_mode,
    input logic lan_all_down
);

  localparam int unsigned WINDOW_BYTES = 2 * URA_PAYLOAD_MAX_BYTES;
  localparam int unsigned WINDOW_BITS = 8 * WINDOW_BYTES;
  localparam int unsigned SLOT_BYTES = URA_PAYLOAD_MAX_BYTES;
  localparam logic [FMT_FILL_BITS-1:0] CREDIT_SKIP = FMT_FILL_BITS'(URA_CREDIT_BYTES);

  typedef logic [FMT_FILL_BITS-1:0] fill_t;
  typedef logic [WINDOW_BITS-1:0] window_t;

  window_t window_q;
  window_t window_post;
  window_t window_next;
  window_t slot_shifted;
  window_t slot_placed;
  fill_t   fill_q;
  fill_t   fill_post;
  fill_t   fill_after_take;
  fill_t   fill_next;
  fill_t   payload_len;
  fill_t   window_len;
  fill_t   free_take;
  fill_t   free_keep;
  fill_t   start_pos;
  fill_t   slot_pos;
  fill_t   slot_base_q;
  fill_t   slot_base_post;
  fill_t   slot_len_q;
  fill_t   credit_bound;
  logic    [FMT_FILL_BITS:0] start_end;
  logic    [FMT_FILL_BITS:0] slot_end;
  logic    [FMT_FILL_BITS:0] overflow_end_q;
  logic    overflow_check_q;
  logic    credit_front_q;
  logic    credit_back_q;
  logic    credit_front_next;
  logic    credit_back_next;
  logic    slot_open_q;
  logic    slot_skip_q;
  logic    slot_skip;
  logic    take;
  logic    can_reserve;
  logic    opens_at_start;
  logic    reserve_start;
  logic    crosses;
  logic    reserve_cross;
  logic    [FMT_FILL_BITS:0] used_take;
  logic    [FMT_FILL_BITS:0] used_keep;
  logic    place;

  assign payload_len = (lan_all_fec_mode == URA_FEC_SSC3) ? fill_t'(URA_PAYLOAD_FEC_BYTES)
                                                          : fill_t'(URA_PAYLOAD_MAX_BYTES);
  assign window_len = (lan_all_fec_mode == URA_FEC_SSC3) ? fill_t'(2 * URA_PAYLOAD_FEC_BYTES)
                                                         : fill_t'(2 * URA_PAYLOAD_MAX_BYTES);

  // Front flit to retry
  assign fmt_rty_valid_t3 = (fill_q != '0) && !(slot_open_q && slot_base_q < payload_len);
  assign fmt_rty_credit_t3 = credit_front_q;
  always_comb begin
    for (int byte_index = 0; byte_index < SLOT_BYTES; byte_index++) begin
      fmt_rty_payload_t3[8*byte_index+:8] =
          (byte_index < int'(payload_len)) ? window_q[8*byte_index+:8] : 8'h00;
    end
  end

  // Take
  assign take = rty_fmt_take_t3 && fmt_rty_valid_t3;
  assign fill_after_take = (fill_q > payload_len) ? fill_q - payload_len : '0;
  assign fill_post = take ? fill_after_take : fill_q;
  always_comb begin
    if (!take) window_post = window_q;
    else if (lan_all_fec_mode == URA_FEC_SSC3)
      window_post = window_q >> (8 * URA_PAYLOAD_FEC_BYTES);
    else window_post = window_q >> (8 * URA_PAYLOAD_MAX_BYTES);
  end
  assign slot_base_post = take ? slot_base_q - payload_len : slot_base_q;

  // Credit reservation at flit open
  assign can_reserve = rty_fmt_credit_due && !credit_front_q && !credit_back_q;
  assign opens_at_start = (fill_post == '0) || (fill_post == payload_len);
  assign reserve_start = can_reserve && opens_at_start &&
      ({1'b0, fill_post} + CREDIT_SKIP + exec_slot_len <= {payload_len, 1'b0});
  assign start_pos = reserve_start ? fill_post + CREDIT_SKIP : fill_post;
  assign start_end = {1'b0, start_pos} + exec_slot_len;
  assign crosses = (start_pos < payload_len) && (start_end > {1'b0, payload_len});
  assign reserve_cross = can_reserve && !reserve_start && crosses &&
      (start_end + CREDIT_SKIP <= {payload_len, 1'b0});
  assign slot_end = reserve_cross ? start_end + CREDIT_SKIP : start_end;

  // Placement
  assign slot_pos = exec_start ? start_pos : slot_base_post;
  assign slot_skip = exec_start ? reserve_cross : slot_skip_q;
  assign place = exec_write && (exec_start || slot_open_q);
  assign slot_shifted = window_t'(exec_slot_image) << (8 * slot_pos);

  always_comb begin
    for (int byte_index = 0; byte_index < WINDOW_BYTES; byte_index++) begin
      if (!slot_skip || byte_index < int'(payload_len)) begin
        slot_placed[8*byte_index+:8] = slot_shifted[8*byte_index+:8];
      end else if (byte_index < int'(payload_len) + URA_CREDIT_BYTES) begin
        slot_placed[8*byte_index+:8] = 8'h00;
      end else begin
        slot_placed[8*byte_index+:8] = slot_shifted[8*(byte_index-URA_CREDIT_BYTES)+:8];
      end
    end
  end

  assign window_next = place ? window_post | slot_placed : window_post;
  assign fill_next   = (place && exec_start) ? slot_end[FMT_FILL_BITS-1:0] : fill_post;

  always_comb begin
    credit_front_next = take ? credit_back_q : credit_front_q;
    credit_back_next  = take ? 1'b0 : credit_back_q;
    if (place && exec_start) begin
      if (reserve_start && fill_post == '0) credit_front_next = 1'b1;
      if ((reserve_start && fill_post != '0) || reserve_cross) credit_back_next = 1'b1;
    end
  end

  // Overflow is checked a cycle late to keep it off the fill path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_check_q <= 1'b0;
      overflow_end_q   <= '0;
    end else begin
      overflow_check_q <= place && exec_start && !lan_all_down;
      overflow_end_q   <= slot_end;
    end
  end

  assign pack_overflow = overflow_check_q && (overflow_end_q > {payload_len, 1'b0});
  assign pack_slot_open = slot_open_q;
  assign pack_open_slot_len = slot_len_q;

  // Free bytes for the next program, with the executing slot at its longest
  assign credit_bound = can_reserve ? CREDIT_SKIP : '0;
  assign used_keep = {1'b0, fill_q} + exec_len_bound + credit_bound;
  assign used_take = {1'b0, fill_after_take} + exec_len_bound + credit_bound;
  assign free_keep = (used_keep >= {1'b0, window_len}) ? '0 : window_len - used_keep[FMT_FILL_BITS-1:0];
  assign free_take = (used_take >= {1'b0, window_len}) ? '0 : window_len - used_take[FMT_FILL_BITS-1:0];
  assign pack_free = take ? free_take : free_keep;

  // Window state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
      fill_q <= '0;
      credit_front_q <= 1'b0;
      credit_back_q <= 1'b0;
    end else if (lan_all_down) begin
      window_q <= '0;
      fill_q <= '0;
      credit_front_q <= 1'b0;
      credit_back_q <= 1'b0;
    end else if (take || place) begin
      window_q <= window_next;
      fill_q <= fill_next;
      credit_front_q <= credit_front_next;
      credit_back_q <= credit_back_next;
    end
  end

  // Open multi-word slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_open_q <= 1'b0;
      slot_base_q <= '0;
      slot_len_q  <= '0;
      slot_skip_q <= 1'b0;
    end else if (lan_all_down) begin
      slot_open_q <= 1'b0;
      slot_base_q <= '0;
      slot_len_q  <= '0;
      slot_skip_q <= 1'b0;
    end else if (place || take) begin
      slot_open_q <= place ? !exec_end : slot_open_q;
      slot_base_q <= slot_pos;
      slot_len_q  <= exec_start ? exec_slot_len : slot_len_q;
      slot_skip_q <= slot_skip;
    end
  end

endmodule
