// Stream front-end checks, bound into both directions
module ura_strm_checker
  import ura_pkg::*;
  import ura_prt_strm_pkg::*;
#(
    parameter bit INPUT_SIDE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic lan_all_down,
    input ura_fec_e lan_all_fec_mode,
    input logic axis_valid,
    input logic axis_ready,
    input logic [URA_STRM_DATA_BITS-1:0] axis_data,
    input logic [URA_STRM_KEEP_BITS-1:0] axis_keep,
    input logic axis_last,
    input logic [URA_STRM_USER_BITS-1:0] axis_user,
    input logic rec_valid,
    input logic rec_ready,
    input ura_strm_rec_t rec,
    input logic fast_valid,
    input logic chunk_valid,
    input logic seg_valid,
    input logic seg_first,
    input logic [5:0] seg_sent,
    input logic chunk_busy
);

  logic [5:0] ctrl_bytes;
  logic [5:0] last_bytes;

  assign ctrl_bytes = strm_ctrl_bytes(lan_all_fec_mode);
  assign last_bytes = strm_last_bytes(lan_all_fec_mode);

  // Byte enables as bit masks, and the stamp of the packet open on the stream
  logic [URA_STRM_DATA_BITS-1:0] keep_bits;
  logic axis_open_q;
  logic [URA_STRM_USER_BITS-1:0] axis_stamp_q;

  always_comb begin
    for (int b = 0; b < URA_STRM_KEEP_BITS; b++) begin
      keep_bits[8*b+:8] = {8{axis_keep[b]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axis_open_q <= 1'b0;
    end else if (axis_valid && axis_ready) begin
      axis_open_q <= !axis_last;
    end
  end

  always_ff @(posedge clk) begin
    if (axis_valid && axis_ready) begin
      axis_stamp_q <= axis_user;
    end
  end

  // AXI4-Stream stability
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_valid && !axis_ready |=> axis_valid && $stable(
      axis_data
  ) && $stable(
      axis_keep
  ) && $stable(
      axis_last
  ) && $stable(
      axis_user
  ));

  // Record handshake stability, except where link-down empties the queue.
  // The scheduler gates its output valid with lan_all_down, so a record may
  // vanish in the first cycle of DOWN.
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready && !lan_all_down |=> lan_all_down || (rec_valid && $stable(
      rec
  )));

  // Quiet in reset
  if (INPUT_SIDE) begin : g_in
    a_reset_quiet :
    assert property (@(posedge clk) !rst_n |-> !axis_ready && !rec_valid);

    // Chunk records follow the slot kinds
    a_first_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec.count == '0 |-> !rec.eop && (!rec.sop || rec.split == '0));

    a_stamp_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec.sop && rec.count != '0 |-> 7'(rec.split) + 7'(STRM_STAMP_BYTES) <= 7'(rec.count));

    a_last_size :
    assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec.eop && !rec.sop |-> rec.count != '0 && rec.count <= last_bytes);

    a_ctrl_size :
    assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec.count != '0 && !(rec.eop && !rec.sop) |-> rec.count <= ctrl_bytes);

    // Beats offered while the link is down are taken and dropped
    a_taken_when_down :
    assert property (@(posedge clk) disable iff (!rst_n)
      $past(
          rst_n
      ) && $past(
          lan_all_down
      ) |-> axis_ready);

    a_split_only_with_sop :
    assert property (@(posedge clk) disable iff (!rst_n) rec_valid && !rec.sop |-> rec.split == '0);

    // Idle fast path: one record source a cycle, and sent bytes only reach an empty chunker
    a_one_record_source :
    assert property (@(posedge clk) disable iff (!rst_n) !(fast_valid && chunk_valid));

    a_sent_into_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid && seg_sent != '0 && !lan_all_down |-> seg_first && !chunk_busy);

  end else begin : g_out
    a_reset_quiet :
    assert property (@(posedge clk) !rst_n |-> !rec_ready && !axis_valid);

    // Kept bytes are contiguous from byte 0, and only a last beat is short
    a_keep_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
      axis_valid |-> ((axis_keep & (axis_keep + 1'b1)) == '0));

    a_keep_full :
    assert property (@(posedge clk) disable iff (!rst_n) axis_valid && !axis_last |-> &axis_keep);

    // Null bytes are zero, and every beat of a packet carries its timestamp
    a_null_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      axis_valid |-> ((axis_data & ~keep_bits) == '0));

    a_stamp_every_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
      axis_valid && axis_open_q |-> axis_user == axis_stamp_q);
  end

endmodule

bind ura_prt_strm_in ura_strm_checker #(
    .INPUT_SIDE(1'b1)
) u_strm_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lan_all_down(lan_all_down),
    .lan_all_fec_mode(lan_all_fec_mode),
    .axis_valid(s_axis_tvalid),
    .axis_ready(s_axis_tready),
    .axis_data(s_axis_tdata),
    .axis_keep(s_axis_tkeep),
    .axis_last(s_axis_tlast),
    .axis_user(s_axis_tuser),
    .rec_valid(prt_vc_strm_valid_t1),
    .rec_ready(vc_prt_strm_ready_t1),
    .rec(prt_vc_strm_rec_t1),
    .fast_valid(fast_valid),
    .chunk_valid(chunk_valid),
    .seg_valid(seg_valid),
    .seg_first(seg_entry.seg.first),
    .seg_sent(seg_entry.sent),
    .chunk_busy(chunk_busy)
);

bind ura_prt_strm_out ura_strm_checker #(
    .INPUT_SIDE(1'b0)
) u_strm_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lan_all_down(lan_all_down),
    .lan_all_fec_mode(lan_all_fec_mode),
    .axis_valid(m_axis_tvalid),
    .axis_ready(m_axis_tready),
    .axis_data(m_axis_tdata),
    .axis_keep(m_axis_tkeep),
    .axis_last(m_axis_tlast),
    .axis_user(m_axis_tuser),
    .rec_valid(vc_prt_strm_valid_r6),
    .rec_ready(prt_vc_strm_ready_r6),
    .rec(vc_prt_strm_rec_r6),
    .fast_valid(1'b0),
    .chunk_valid(1'b0),
    .seg_valid(1'b0),
    .seg_first(1'b0),
    .seg_sent(6'd0),
    .chunk_busy(1'b0)
);
