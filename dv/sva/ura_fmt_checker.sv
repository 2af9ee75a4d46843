// Formatter handshake and window invariants
module ura_fmt_checker
  import ura_pkg::*;
  import ura_fmt_rom_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic vc_fmt_valid_t1,
    input ura_chan_e vc_fmt_chan_t1,
    input logic fmt_vc_ready_t1,
    input logic fmt_rty_valid_t3,
    input ura_payload_t fmt_rty_payload_t3,
    input logic fmt_rty_credit_t3,
    input logic rty_fmt_take_t3,
    input ura_fec_e lan_all_fec_mode,
    input logic lan_all_down,
    input ura_fmt_evt_t fmt_csr_evt,
    input logic strm_one_word,
    input logic issue_new,
    input logic exec_taken,
    input logic exec_start,
    input logic exec_end,
    input logic slot_open,
    input logic [7:0] window_fill,
    input logic [3:0] window_credit,
    input fmt_word_t exec_word,
    input logic [FMT_FILL_BITS-1:0] exec_slot_len,
    input logic [3:0] exec_slot_kind,
    input logic place_start,
    input logic place_take,
    input logic place_fresh,
    input logic place_at_open,
    input logic place_crosses,
    input logic [FMT_FILL_BITS-1:0] place_room,
    input logic credit_can_reserve,
    input logic credit_reserve_open,
    input logic credit_reserve_gap,
    input logic credit_reserve_pad,
    input logic shipped_image
);

  localparam int unsigned CREDIT_BITS = URA_CREDIT_BYTES * 8;
  localparam int unsigned FEC_PAYLOAD_BITS = URA_PAYLOAD_FEC_BYTES * 8;
  localparam int unsigned INFLIGHT_MAX = 2;
  localparam int unsigned SLOT_OPEN_MAX = 8;
  localparam int unsigned WINDOW_FLITS = 3;
  localparam int unsigned WINDOW_MARGIN = 2 * URA_CREDIT_BYTES - 1;

  logic [7:0] payload_len;

  assign payload_len = (lan_all_fec_mode == URA_FEC_SSC3) ? 8'(URA_PAYLOAD_FEC_BYTES) :
      8'(URA_PAYLOAD_MAX_BYTES);

  logic handed;
  logic accept;
  logic [1:0] inflight_q;
  logic slot_started_q;

  assign handed = fmt_rty_valid_t3 && rty_fmt_take_t3;
  assign accept = vc_fmt_valid_t1 && fmt_vc_ready_t1;

  // Records accepted but not yet finished
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (lan_all_down) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + 2'(accept) - 2'(exec_end);
    end
  end

  // Slot opened by the program now running
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_started_q <= 1'b0;
    end else if (lan_all_down || exec_end) begin
      slot_started_q <= 1'b0;
    end else if (exec_start) begin
      slot_started_q <= 1'b1;
    end
  end

  // Dispatch
  a_no_ready_when_down :
  assert property (@(posedge clk) disable iff (!rst_n) lan_all_down |-> !fmt_vc_ready_t1);

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= 2'(INFLIGHT_MAX));

  a_end_needs_record :
  assert property (@(posedge clk) disable iff (!rst_n) exec_end |-> inflight_q != '0);

  // In the shipped images every stream chunk kind is a one-word program. A
  // record issued in the cycle of a taken branch goes to the hold register
  // instead.
  a_strm_one_word :
  assert property (@(posedge clk) disable iff (!rst_n || lan_all_down)
      strm_one_word && issue_new && !exec_taken && vc_fmt_chan_t1 == URA_CHAN_STRM |=>
          lan_all_down || (exec_start && exec_end));

  a_one_slot_per_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_start |-> inflight_q != '0 && !slot_started_q);

  // Front flit handshake
  // A program of several words may open its slot in a valid front flit, which
  // then waits for the program to end
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || lan_all_down)
      fmt_rty_valid_t3 && !rty_fmt_take_t3 |=> lan_all_down || fmt_rty_valid_t3 || slot_open);

  a_slot_open_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || lan_all_down) $rose(
      slot_open
  ) |-> ##[1:SLOT_OPEN_MAX] (lan_all_down || !slot_open));

  a_front_kept :
  assert property (@(posedge clk) disable iff (!rst_n || lan_all_down)
      !handed |=> lan_all_down ||
          ((fmt_rty_payload_t3 & $past(
      fmt_rty_payload_t3
  )) == $past(
      fmt_rty_payload_t3
  )));

  a_take_without_valid_harmless :
  assert property (@(posedge clk) disable iff (!rst_n || lan_all_down)
      rty_fmt_take_t3 && !fmt_rty_valid_t3 |=> lan_all_down ||
          (((fmt_rty_payload_t3 & $past(
      fmt_rty_payload_t3
  )) == $past(
      fmt_rty_payload_t3
  )) && ($past(
      fmt_rty_credit_t3
  ) -> fmt_rty_credit_t3)));

  a_credit_kept :
  assert property (@(posedge clk) disable iff (!rst_n || lan_all_down)
      !handed && fmt_rty_credit_t3 |=> lan_all_down || fmt_rty_credit_t3);

  // Credit block reserved only when the flit is opened
  a_credit_at_open :
  assert property (@(posedge clk) disable iff (!rst_n || lan_all_down)
      !handed && !fmt_rty_credit_t3 |=> lan_all_down || !fmt_rty_credit_t3 ||
          $past(
      fmt_rty_payload_t3
  ) == '0);

  a_credit_block_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmt_rty_credit_t3 |-> fmt_rty_payload_t3[CREDIT_BITS-1:0] == '0);

  // Window room. The credit lag bound of the specification rests on the
  // fill staying within three flits while no block is waiting.
  a_one_block_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(window_credit));

  a_fill_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_fill <= 8'(WINDOW_FLITS) * payload_len + 8'(WINDOW_MARGIN));

  a_three_flits_without_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_credit == '0 |-> window_fill <= 8'(WINDOW_FLITS) * payload_len);

  // Payload past a FEC-on flit stays zero
  a_fec_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      lan_all_fec_mode == URA_FEC_SSC3 |->
          fmt_rty_payload_t3[URA_PAYLOAD_BITS-1:FEC_PAYLOAD_BITS] == '0);

  // Link down clears the window
  a_down_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      lan_all_down |=> !fmt_rty_valid_t3 && fmt_rty_payload_t3 == '0 && !fmt_rty_credit_t3);

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !fmt_csr_evt.rom_overrun);

  // Slot placement. A slot is first in its flit, inside it, ends exactly at
  // its end, or straddles into the next flit.
  typedef enum int {
    OFFSET_FIRST,
    OFFSET_INSIDE,
    OFFSET_ENDS,
    OFFSET_STRADDLES,
    OFFSET_NONE
  } offset_class_e;

  typedef enum int {
    BLOCK_FRESH,
    BLOCK_OPEN,
    BLOCK_GAP,
    BLOCK_PAD,
    BLOCK_LATER
  } block_place_e;

  offset_class_e offset_class;
  block_place_e block_place;
  logic placed_first;
  logic [FMT_BIT_OFFSET_BITS:0] insert_end;

  assign placed_first = place_at_open || credit_reserve_pad || (place_take && place_fresh);
  always_comb begin
    if (placed_first) offset_class = OFFSET_FIRST;
    else if (place_crosses) offset_class = OFFSET_STRADDLES;
    else if (place_room == exec_slot_len) offset_class = OFFSET_ENDS;
    else offset_class = OFFSET_INSIDE;
  end

  always_comb begin
    if (place_take && place_fresh) block_place = BLOCK_FRESH;
    else if (credit_reserve_open) block_place = BLOCK_OPEN;
    else if (credit_reserve_gap) block_place = BLOCK_GAP;
    else if (credit_reserve_pad) block_place = BLOCK_PAD;
    else block_place = BLOCK_LATER;
  end

  // Slot kinds of the shipped sets. The first and middle chunks are exactly
  // one payload long, so they are either first in a flit or straddle, and
  // they get a cross of their own with those two classes only. A random image
  // of the formatter and parser testbench can give any type any length, so
  // its slots are sampled as kind 0 and OFFSET_NONE, which fall in no bin.
  // They are not skipped, because in Verilator 5.052 a covergroup instance
  // whose sample call is constant-false reported random counts.

  // Sampled from a clocked block, so the kind and class are those of the
  // cycle that places the slot
  covergroup cg_fmt_slot_offset with function sample (
      logic [3:0] slot_kind, offset_class_e slot_offset
  );
    cp_kind: coverpoint slot_kind {
      bins ar = {URA_SLOT_AR};
      bins aw = {URA_SLOT_AW};
      bins w_full = {URA_SLOT_W_FULL};
      bins w_part = {URA_SLOT_W_PART};
      bins r = {URA_SLOT_R};
      bins b = {URA_SLOT_B};
      bins strm_last = {URA_SLOT_STRM_LAST};
      bins msg = {URA_SLOT_MSG};
      bins strm_join = {URA_SLOT_STRM_JOIN};
      bins ar_short = {FMT_SLOT_AR_SHORT};
      bins aw_short = {FMT_SLOT_AW_SHORT};
    }
    cp_offset: coverpoint slot_offset {
      bins first = {OFFSET_FIRST};
      bins middle = {OFFSET_INSIDE};
      bins ends = {OFFSET_ENDS};
      bins straddles = {OFFSET_STRADDLES};
    }
    cp_payload_kind: coverpoint slot_kind {
      bins strm_first = {URA_SLOT_STRM_FIRST};
      bins strm_middle = {URA_SLOT_STRM_MID};
    }
    cp_payload_offset: coverpoint slot_offset {
      bins first = {OFFSET_FIRST};
      bins straddles = {OFFSET_STRADDLES};
    }
    x_kind_offset: cross cp_kind, cp_offset;
    x_payload_offset: cross cp_payload_kind, cp_payload_offset;
  endgroup

  covergroup cg_fmt_credit_place @(posedge clk iff (rst_n && place_start && credit_can_reserve &&
                                                     !lan_all_down));
    cp_place: coverpoint block_place {
      bins fresh_flit = {BLOCK_FRESH};
      bins opens_flit = {BLOCK_OPEN};
      bins gap_in_slot = {BLOCK_GAP};
      bins before_slot = {BLOCK_PAD};
      bins later_slot = {BLOCK_LATER};
    }
  endgroup

  cg_fmt_slot_offset slot_offset = new();
  cg_fmt_credit_place credit_place = new();

  always_ff @(posedge clk) begin
    if (rst_n && place_start && !lan_all_down) begin
      slot_offset.sample(shipped_image ? exec_slot_kind : 4'h0,
                         shipped_image ? offset_class : OFFSET_NONE);
    end
  end

  // An inserted field whose bits lie on both sides of the flit boundary
  assign insert_end = exec_word.dst_bit + (FMT_BIT_OFFSET_BITS + 1)'(exec_word.width_m1) + 1'b1;

  c_insert_crosses_flit :
  cover property (@(posedge clk) disable iff (!rst_n)
      place_start && !lan_all_down && place_crosses && !credit_reserve_pad &&
      !(place_take && place_fresh) && exec_word.op == FMT_OP_INSERT &&
      32'(exec_word.dst_bit) < 32'(place_room) * 8 && 32'(insert_end) > 32'(place_room) * 8);

endmodule

// The image test is a constant, so the checker stays one module for every
// image and its cover point names do not change
bind ura_fmt ura_fmt_checker u_ura_fmt_checker (
    .clk(clk),
    .rst_n(rst_n),
    .vc_fmt_valid_t1(vc_fmt_valid_t1),
    .vc_fmt_chan_t1(vc_fmt_chan_t1),
    .fmt_vc_ready_t1(fmt_vc_ready_t1),
    .fmt_rty_valid_t3(fmt_rty_valid_t3),
    .fmt_rty_payload_t3(fmt_rty_payload_t3),
    .fmt_rty_credit_t3(fmt_rty_credit_t3),
    .rty_fmt_take_t3(rty_fmt_take_t3),
    .lan_all_fec_mode(lan_all_fec_mode),
    .lan_all_down(lan_all_down),
    .fmt_csr_evt(fmt_csr_evt),
    .strm_one_word(STRM_ONE_WORD),
    .issue_new(issue_new),
    .exec_taken(exec_taken),
    .exec_start(exec_start),
    .exec_end(exec_end),
    .slot_open(pack_slot_open),
    .window_fill(u_pack.fill_q),
    .window_credit(u_pack.credit_q),
    .exec_word(exec_q.word),
    .exec_slot_len(exec_slot_len),
    .exec_slot_kind(exec_slot_image[3:0]),
    .place_start(u_pack.place_start),
    .place_take(u_pack.take),
    .place_fresh(u_pack.fresh),
    .place_at_open(u_pack.at_open),
    .place_crosses(u_pack.crosses),
    .place_room(u_pack.room),
    .credit_can_reserve(u_pack.can_reserve),
    .credit_reserve_open(u_pack.reserve_open),
    .credit_reserve_gap(u_pack.reserve_gap),
    .credit_reserve_pad(u_pack.reserve_pad),
    .shipped_image((IMAGE == ura_fmt_rom_pkg::FMT_IMAGE_DEFAULT) ||
                   (IMAGE == ura_fmt_rom_pkg::FMT_IMAGE_DENSE) ||
                   (IMAGE == ura_fmt_rom_pkg::FMT_IMAGE_SEQ))
);
