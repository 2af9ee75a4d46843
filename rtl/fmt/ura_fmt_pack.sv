// Formatter packing window
//
// We keep three flit payloads and a small margin as one byte window, the front
// flit at byte 0, and place each slot at the fill point. The flits behind the
// front are a backlog, so a full chunk can straddle around a credit block
// instead of waiting for the front to drain. Every result is worked out for
// both outcomes of this cycle's take, and the take only selects between them.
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
    input logic [FMT_FILL_BITS-1:0] fetch_len_bound,
    output logic pack_fits,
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

  localparam int unsigned SLOT_BYTES = URA_PAYLOAD_MAX_BYTES;
  localparam int unsigned GAPPED_BYTES = SLOT_BYTES + URA_CREDIT_BYTES;
  localparam int unsigned FLITS = 3;
  localparam int unsigned MARGIN_BYTES = 2 * URA_CREDIT_BYTES - 1;
  localparam int unsigned WINDOW_BYTES = FLITS * URA_PAYLOAD_MAX_BYTES + MARGIN_BYTES;
  localparam int unsigned POS_BITS = $clog2(WINDOW_BYTES + URA_PAYLOAD_MAX_BYTES + 1);
  localparam int unsigned CREDIT_FLAGS = FLITS + 1;

  typedef logic [POS_BITS-1:0] pos_t;
  typedef logic [8*WINDOW_BYTES-1:0] window_t;
  typedef logic [8*GAPPED_BYTES-1:0] gapped_t;

  localparam pos_t CREDIT_SKIP = pos_t'(URA_CREDIT_BYTES);
  localparam pos_t MARGIN = pos_t'(MARGIN_BYTES);

  window_t                     window_q;
  window_t                     window_keep;
  window_t                     window_shifted;
  window_t                     window_fresh;
  window_t                     window_next;
  window_t                     slot_placed;
  gapped_t                     slot_gapped;
  pos_t                        fill_q;
  pos_t                        fill_keep;
  pos_t                        fill_take;
  pos_t                        fill_next;
  pos_t                        payload_len;
  pos_t                        window_len;
  pos_t                        boundary;
  pos_t                        boundary_after;
  pos_t                        boundary_before;
  logic    [FMT_FILL_BITS-1:0] room;
  pos_t                        fill_less;
  pos_t                        end_plain;
  pos_t                        end_block;
  pos_t                        end_pad;
  pos_t                        end_plain_less;
  pos_t                        end_block_less;
  pos_t                        end_pad_less;
  pos_t                        start_pos;
  pos_t                        start_end;
  pos_t                        start_end_less;
  pos_t                        place_pos;
  pos_t                        slot_base_q;
  pos_t                        slot_base_keep;
  pos_t                        slot_base_next;
  pos_t                        used_keep;
  pos_t                        used_take;
  pos_t                        slot_len;
  pos_t                        fresh_len;
  pos_t    [        FLITS+1:0] flit_start;
  logic    [ CREDIT_FLAGS-1:0] credit_q;
  logic    [ CREDIT_FLAGS-1:0] credit_keep;
  logic    [ CREDIT_FLAGS-1:0] credit_take;
  logic    [ CREDIT_FLAGS-1:0] credit_next;
  logic    [ CREDIT_FLAGS-1:0] reserve_flag;
  logic    [FMT_FILL_BITS-1:0] gap_at;
  logic    [FMT_FILL_BITS-1:0] slot_gap_at_q;
  logic    [FMT_FILL_BITS-1:0] slot_len_q;
  logic    [        FLITS+1:0] fill_below;
  logic                        slot_open_q;
  logic                        slot_gap_q;
  logic                        slot_gap_next;
  logic                        take;
  logic                        fresh;
  logic                        at_open;
  logic                        crosses;
  logic                        beside;
  logic                        can_reserve;
  logic                        reserve_open;
  logic                        reserve_gap;
  logic                        reserve_pad;
  logic                        reserve_fresh;
  logic                        gap;
  logic                        place;
  logic                        place_start;
  logic                        fits_keep;
  logic                        fits_take;
  logic                        overflow_check_q;
  logic                        overflow_q;

  // Flit boundaries of the FEC mode
  assign payload_len = (lan_all_fec_mode == URA_FEC_SSC3) ? pos_t'(URA_PAYLOAD_FEC_BYTES)
                                                          : pos_t'(URA_PAYLOAD_MAX_BYTES);
  assign window_len = (lan_all_fec_mode == URA_FEC_SSC3) ?
      pos_t'(FLITS * URA_PAYLOAD_FEC_BYTES + MARGIN_BYTES) :
      pos_t'(FLITS * URA_PAYLOAD_MAX_BYTES + MARGIN_BYTES);
  for (genvar flit = 0; flit <= FLITS + 1; flit++) begin : g_flit_start
    assign flit_start[flit] = (lan_all_fec_mode == URA_FEC_SSC3) ?
        pos_t'(flit * URA_PAYLOAD_FEC_BYTES) : pos_t'(flit * URA_PAYLOAD_MAX_BYTES);
    assign fill_below[flit] = fill_q < flit_start[flit];
  end

  // Front flit to retry
  assign fmt_rty_valid_t3  = (fill_q != '0) && !(slot_open_q && slot_base_q < payload_len);
  assign fmt_rty_credit_t3 = credit_q[0];
  always_comb begin
    for (int byte_index = 0; byte_index < SLOT_BYTES; byte_index++) begin
      fmt_rty_payload_t3[8*byte_index+:8] =
          (byte_index < int'(payload_len)) ? window_q[8*byte_index+:8] : 8'h00;
    end
  end

  assign take = rty_fmt_take_t3 && fmt_rty_valid_t3;

  // The slot that opens a flit carries its credit block. A slot that starts
  // in one flit opens the next by crossing into it, and when its remainder and
  // the block would run past that flit, it starts after the block instead and
  // the bytes it leaves behind are padding.
  always_comb begin
    at_open = 1'b0;
    boundary = flit_start[FLITS+1];
    boundary_after = flit_start[FLITS+1] + payload_len;
    boundary_before = flit_start[FLITS];
    reserve_flag = '0;
    for (int flit = FLITS; flit >= 0; flit--) begin
      if (fill_q == flit_start[flit]) at_open = 1'b1;
    end
    for (int flit = FLITS; flit >= 1; flit--) begin
      if (fill_below[flit]) begin
        boundary = flit_start[flit];
        boundary_after = flit_start[flit+1];
        boundary_before = flit_start[flit-1];
      end
    end
    for (int flit = 0; flit <= FLITS; flit++) begin
      if (at_open && fill_q == flit_start[flit]) reserve_flag[flit] = 1'b1;
      if (!at_open && boundary == flit_start[flit]) reserve_flag[flit] = 1'b1;
    end
  end

  // Slot ends for every placement, worked out beside the choice between them
  assign slot_len = pos_t'(exec_slot_len);
  assign room = FMT_FILL_BITS'(boundary - fill_q);
  assign fill_less = fill_q - payload_len;
  assign end_plain = fill_q + slot_len;
  assign end_block = fill_q + slot_len + CREDIT_SKIP;
  assign end_pad = boundary + slot_len + CREDIT_SKIP;
  assign end_plain_less = fill_less + slot_len;
  assign end_block_less = fill_less + slot_len + CREDIT_SKIP;
  assign end_pad_less = boundary_before + slot_len + CREDIT_SKIP;
  assign crosses = !at_open && (end_plain > boundary);
  assign beside = (end_block <= boundary_after);
  assign can_reserve = rty_fmt_credit_due && (credit_q == '0);
  assign reserve_open = can_reserve && at_open;
  assign reserve_gap = can_reserve && crosses && beside;
  assign reserve_pad = can_reserve && crosses && !beside;

  always_comb begin
    if (reserve_open) start_pos = fill_q + CREDIT_SKIP;
    else if (reserve_pad) start_pos = boundary + CREDIT_SKIP;
    else start_pos = fill_q;
  end
  always_comb begin
    if (reserve_open || reserve_gap) begin
      start_end = end_block;
      start_end_less = end_block_less;
    end else if (reserve_pad) begin
      start_end = end_pad;
      start_end_less = end_pad_less;
    end else begin
      start_end = end_plain;
      start_end_less = end_plain_less;
    end
  end

  // Slot image with the credit gap opened where it crosses the boundary
  assign place = exec_write && (exec_start || slot_open_q);
  assign place_start = exec_write && exec_start;
  assign gap = exec_start ? reserve_gap : slot_gap_q;
  assign gap_at = exec_start ? room : slot_gap_at_q;
  always_comb begin
    for (int byte_index = 0; byte_index < GAPPED_BYTES; byte_index++) begin
      if (!gap || byte_index < int'(gap_at)) begin
        slot_gapped[8*byte_index+:8] =
            (byte_index < SLOT_BYTES) ? exec_slot_image[8*byte_index+:8] : 8'h00;
      end else if (byte_index < int'(gap_at) + URA_CREDIT_BYTES) begin
        slot_gapped[8*byte_index+:8] = 8'h00;
      end else begin
        slot_gapped[8*byte_index+:8] = exec_slot_image[8*(byte_index-URA_CREDIT_BYTES)+:8];
      end
    end
  end

  // Placement at the fill point, in the coordinates before the take
  assign place_pos = exec_start ? start_pos : slot_base_q;
  assign slot_placed = place ? window_t'(slot_gapped) << (8 * place_pos) : '0;
  assign window_keep = window_q | slot_placed;
  assign window_shifted = (lan_all_fec_mode == URA_FEC_SSC3) ?
      window_keep >> (8 * URA_PAYLOAD_FEC_BYTES) : window_keep >> (8 * URA_PAYLOAD_MAX_BYTES);

  // A front flit that leaves part full takes nothing more, so the slot goes
  // to the start of the next flit, which it opens
  assign fresh = fill_below[1];
  assign reserve_fresh = can_reserve && place_start;
  assign window_fresh = !place_start ? '0 :
      reserve_fresh ? window_t'(exec_slot_image) << (8 * URA_CREDIT_BYTES) :
                      window_t'(exec_slot_image);
  assign fresh_len = place_start ? slot_len + (reserve_fresh ? CREDIT_SKIP : '0) : '0;

  // Both outcomes of the take
  assign fill_keep = place_start ? start_end : fill_q;
  assign fill_take = fresh ? fresh_len : place_start ? start_end_less : fill_less;
  assign credit_keep = credit_q |
      ((place_start && (reserve_open || reserve_gap || reserve_pad)) ? reserve_flag : '0);
  assign credit_take = fresh ? CREDIT_FLAGS'(reserve_fresh) : credit_keep >> 1;
  assign slot_base_keep = place_start ? start_pos : slot_base_q;

  assign window_next = take ? (fresh ? window_fresh : window_shifted) : window_keep;
  assign fill_next = take ? fill_take : fill_keep;
  assign credit_next = take ? credit_take : credit_keep;
  assign slot_base_next = !take ? slot_base_keep :
      fresh ? (reserve_fresh ? CREDIT_SKIP : '0) : slot_base_keep - payload_len;
  assign slot_gap_next = place_start ? (reserve_gap && !(take && fresh)) : slot_gap_q;

  // Room for the next program, with the executing slot at its longest and a
  // credit block and its padding allowed for
  assign used_keep = fill_q + pos_t'(exec_len_bound) + MARGIN;
  assign used_take = (fresh ? '0 : fill_less) + pos_t'(exec_len_bound) + MARGIN;
  assign fits_keep = (used_keep + pos_t'(fetch_len_bound) <= window_len);
  assign fits_take = (used_take + pos_t'(fetch_len_bound) <= window_len);
  assign pack_fits = take ? fits_take : fits_keep;

  // Window state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
      fill_q   <= '0;
      credit_q <= '0;
    end else if (lan_all_down) begin
      window_q <= '0;
      fill_q   <= '0;
      credit_q <= '0;
    end else if (take || place) begin
      window_q <= window_next;
      fill_q   <= fill_next;
      credit_q <= credit_next;
    end
  end

  // Open multi-word slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_open_q <= 1'b0;
      slot_base_q <= '0;
      slot_len_q <= '0;
      slot_gap_q <= 1'b0;
      slot_gap_at_q <= '0;
    end else if (lan_all_down) begin
      slot_open_q <= 1'b0;
      slot_base_q <= '0;
      slot_len_q <= '0;
      slot_gap_q <= 1'b0;
      slot_gap_at_q <= '0;
    end else if (place || take) begin
      slot_open_q <= place ? !exec_end : slot_open_q;
      slot_base_q <= slot_base_next;
      slot_len_q <= place_start ? exec_slot_len : slot_len_q;
      slot_gap_q <= slot_gap_next;
      slot_gap_at_q <= place_start ? room : slot_gap_at_q;
    end
  end

  // The room check makes a placement past the window impossible. It is
  // checked a cycle late to keep it off the fill path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_check_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      overflow_check_q <= place_start && !(take && fresh) && !lan_all_down;
      overflow_q <= (start_end > window_len);
    end
  end

  assign pack_overflow = overflow_check_q && overflow_q;
  assign pack_slot_open = slot_open_q;
  assign pack_open_slot_len = slot_len_q;

endmodule
