// Miter of the parser and its copy with mutant M25, sharing every input
//
// The mutant drops the start-flag update of a NOP slot met at the slot
// position. The invariants below show that a NOP is met there only while the
// start flag is already set, so the mutated line never changes a register.
// Both copies must hold equal state and outputs in every cycle, and with the
// invariants this closes by induction.
module ura_prs_m25_miter
  import ura_pkg::*;
  import ura_prs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rty_prs_valid_r4,
    input ura_payload_t rty_prs_payload_r4,
    input logic rty_prs_credit_r4,
    input ura_prs_table_t csr_prs_table,
    input ura_fec_e lan_all_fec_mode,
    input logic lan_all_down
);

  typedef struct packed {
    logic room;
    logic valid;
    ura_chan_e chan;
    ura_rec_image_t rec;
    ura_prs_evt_t evt;
  } outputs_t;

  outputs_t gold_out;
  outputs_t gate_out;
  logic entries_equal;

  ura_prs gold (
      .clk(clk),
      .rst_n(rst_n),
      .rty_prs_valid_r4(rty_prs_valid_r4),
      .rty_prs_payload_r4(rty_prs_payload_r4),
      .rty_prs_credit_r4(rty_prs_credit_r4),
      .prs_rty_room_r4(gold_out.room),
      .prs_vc_valid_r6(gold_out.valid),
      .prs_vc_chan_r6(gold_out.chan),
      .prs_vc_rec_r6(gold_out.rec),
      .csr_prs_table(csr_prs_table),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_down(lan_all_down),
      .prs_csr_evt(gold_out.evt)
  );

  // Reset in the first cycle only, with the link down. The FIFO entries have
  // no reset, so both copies start with the same unknown contents.
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n && lan_all_down && entries_equal);
    end else begin
      assume (rst_n);
    end
  end

  // The lane unit loads a new FEC mode as it leaves DOWN, so the mode may
  // differ from the last cycle only right after a cycle of DOWN
  ura_fec_e fec_prev_q;
  logic down_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fec_prev_q  <= URA_FEC_NONE;
      down_prev_q <= 1'b1;
    end else begin
      fec_prev_q  <= lan_all_fec_mode;
      down_prev_q <= lan_all_down;
    end
  end

  always_comb begin
    assume (down_prev_q || (lan_all_fec_mode == fec_prev_q));
  end

  // Mutated copy, equal outputs and equal state
  ura_prs_m25 gate (
      .clk(clk),
      .rst_n(rst_n),
      .rty_prs_valid_r4(rty_prs_valid_r4),
      .rty_prs_payload_r4(rty_prs_payload_r4),
      .rty_prs_credit_r4(rty_prs_credit_r4),
      .prs_rty_room_r4(gate_out.room),
      .prs_vc_valid_r6(gate_out.valid),
      .prs_vc_chan_r6(gate_out.chan),
      .prs_vc_rec_r6(gate_out.rec),
      .csr_prs_table(csr_prs_table),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_down(lan_all_down),
      .prs_csr_evt(gate_out.evt)
  );

  always_comb begin
    entries_equal = 1'b1;
    for (int index = 0; index < URA_PRS_FIFO_DEPTH; index++) begin
      entries_equal &= (gold.u_fifo.entry_q[index] == gate.u_fifo.entry_q[index]);
    end
  end

  always_comb begin
    assert (gold_out == gate_out);
    assert (entries_equal && (gold.u_fifo.count_q == gate.u_fifo.count_q));
    assert ({gold.u_fifo.head_present, gold.u_fifo.next_present, gold.u_fifo.next_strip}
        == {gate.u_fifo.head_present, gate.u_fifo.next_present, gate.u_fifo.next_strip});
    assert ({gold.frame_start_r5, gold.frame_state_r5, gold.frame_halt_r5}
        == {gate.frame_start_r5, gate.frame_state_r5, gate.frame_halt_r5});
    assert ({gold.slot_pos_r5, gold.slot_frame_hot_r5, gold.slot_field_hot_r5}
        == {gate.slot_pos_r5, gate.slot_frame_hot_r5, gate.slot_field_hot_r5});
    assert (gold.slot_spread_r5 == gate.slot_spread_r5);
    assert ({gold.fec_mode_r5, gold.fec_join_r5, gold.frame_table_r5}
        == {gate.fec_mode_r5, gate.fec_join_r5, gate.frame_table_r5});
  end

  // The mutated line is redundant: a NOP at the slot position is met only at a flit start
  always_comb assert (!(gold.frame_r5 && gold.slot_nop_r5) || gold.frame_start_r5);

  // Strengthening invariants of the parser. Inside a flit the head payload is
  // present and the byte at the slot position starts a slot, because the
  // framer looked past every slot it took for padding.
  always_comb assert (gold.frame_start_r5 || (gold.fifo_count_r5 != '0));
  always_comb assert (gold.frame_start_r5 || !gold.slot_nop_r5);
  always_comb assert (gold.u_fifo.count_q <= URA_PRS_COUNT_BITS'(URA_PRS_FIFO_DEPTH));
  always_comb assert (gold.u_fifo.head_present == (gold.u_fifo.count_q != '0));
  always_comb assert (gold.u_fifo.next_present == (gold.u_fifo.count_q > URA_PRS_COUNT_BITS'(1)));
  always_comb
    assert (gold.u_fifo.next_strip == {URA_PRS_STRIP_COPIES{
      gold.u_fifo.next_present && gold.u_fifo.entry_q[1].credit}});
  always_comb assert (gold.slot_pos_r5 < gold.payload_bytes_r5);
  always_comb assert (!down_prev_q || (gold.frame_start_r5 && (gold.fifo_count_r5 == '0)));
  always_comb assert (fec_prev_q == gold.fec_mode_r5);

  // Register copies
  logic [URA_PAYLOAD_MAX_BYTES-1:0] slot_hot;

  assign slot_hot = URA_PAYLOAD_MAX_BYTES'(1) << gold.slot_pos_r5;

  always_comb
    assert ((gold.slot_frame_hot_r5 == slot_hot)
      && (gold.slot_field_hot_r5 == slot_hot)
      && (gold.slot_spread_r5 == ura_prs_select_spread(
        gold.slot_pos_r5
    )));
  always_comb assert (gold.fec_join_r5 == {URA_PRS_FEC_GROUPS{gold.fec_mode_r5 == URA_FEC_SSC3}});

endmodule
