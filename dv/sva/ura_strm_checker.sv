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
    input ura_strm_rec_t rec
);

  logic [5:0] ctrl_bytes;
  logic [5:0] last_bytes;

  assign ctrl_bytes = strm_ctrl_bytes(lan_all_fec_mode);
  assign last_bytes = strm_last_bytes(lan_all_fec_mode);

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

  // Record handshake stability, except where link-down empties the queue
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready && !lan_all_down |=> rec_valid && $stable(
      rec
  ));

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

  end else begin : g_out
    a_reset_quiet :
    assert property (@(posedge clk) !rst_n |-> !rec_ready && !axis_valid);

    // Kept bytes are contiguous from byte 0, and only a last beat is short
    a_keep_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
      axis_valid |-> ((axis_keep & (axis_keep + 1'b1)) == '0));

    a_keep_full :
    assert property (@(posedge clk) disable iff (!rst_n) axis_valid && !axis_last |-> &axis_keep);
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
    .rec(prt_vc_strm_rec_t1)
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
    .rec(vc_prt_strm_rec_r6)
);
