// Test plan cover points seen from the testbench, one instance per side
module ura_tb_cover
  import ura_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input int rate_divider,
    input ura_link_state_e link_state,
    input ura_width_e tx_width,
    input ura_fec_e fec_mode,
    input logic tx_valid,
    input logic tx_ready,
    input ura_flit_hdr_t tx_hdr,
    input logic rx_good,
    input ura_flit_hdr_t rx_hdr,
    input logic replay_active,
    input logic replay_start
);

  // Flit types on the wire
  covergroup cg_flit_sent @(posedge clk iff (rst_n && tx_valid && tx_ready));
    cp_type: coverpoint tx_hdr.flit_type {
      bins null_flit = {URA_FLIT_NULL};
      bins data = {URA_FLIT_DATA};
      bins data_credit = {URA_FLIT_DATA_CREDIT};
      bins nak = {URA_FLIT_NAK};
    }
  endgroup

  covergroup cg_flit_received @(posedge clk iff (rst_n && rx_good));
    cp_type: coverpoint rx_hdr.flit_type {
      bins null_flit = {URA_FLIT_NULL};
      bins data = {URA_FLIT_DATA};
      bins data_credit = {URA_FLIT_DATA_CREDIT};
      bins nak = {URA_FLIT_NAK};
    }
  endgroup

  // Width, FEC mode and lane rate of every DATA flit sent. The channel's
  // ready divider 1 is 2.048 Gb/s per lane and 4 is 0.512 Gb/s.
  logic data_sent;

  assign data_sent = rst_n && tx_valid && tx_ready && (link_state == URA_LINK_ACTIVE) &&
      (tx_hdr.flit_type inside {URA_FLIT_DATA, URA_FLIT_DATA_CREDIT});

  covergroup cg_link_mode @(posedge clk iff data_sent);
    cp_width: coverpoint tx_width {
      bins lanes_16 = {URA_WIDTH_16};
      bins lanes_8 = {URA_WIDTH_8};
      bins lanes_4 = {URA_WIDTH_4};
    }
    cp_fec: coverpoint fec_mode {
      bins fec_off = {URA_FEC_NONE};
      bins fec_on = {URA_FEC_SSC3};
    }
    cp_rate: coverpoint rate_divider {
      bins rate_2g048 = {1};
      bins rate_0g512 = {4};
    }
    x_width_fec_rate: cross cp_width, cp_fec, cp_rate;
  endgroup

  // A lane fails while this side replays, and the replay starts again at 8
  // lanes once the recovery is over
  logic replay_cut_q;
  ura_link_state_e link_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_state_q <= URA_LINK_DOWN;
      replay_cut_q <= 1'b0;
    end else begin
      link_state_q <= link_state;
      if (link_state == URA_LINK_DOWN) begin
        replay_cut_q <= 1'b0;
      end else if (link_state == URA_LINK_RECOVERY && link_state_q == URA_LINK_ACTIVE &&
                   replay_active) begin
        replay_cut_q <= 1'b1;
      end else if (link_state == URA_LINK_ACTIVE && replay_start) begin
        replay_cut_q <= 1'b0;
      end
    end
  end

  c_replay_restart_8_lanes :
  cover property (@(posedge clk) disable iff (!rst_n)
      replay_cut_q && replay_start && link_state == URA_LINK_ACTIVE && tx_width == URA_WIDTH_8);

  cg_flit_sent flit_sent = new();
  cg_flit_received flit_received = new();
  cg_link_mode link_mode = new();

endmodule

bind tb_top ura_tb_cover u_cover_a (
    .clk(clk),
    .rst_n(rst_n_a),
    .rate_divider(channel_ab.rate_divider),
    .link_state(dut_a.u_lan.ctl_state),
    .tx_width(dut_a.u_lan.ctl_tx_width),
    .fec_mode(dut_a.u_lan.lan_all_fec_mode),
    .tx_valid(dut_a.u_rty.rty_lan_valid_t3),
    .tx_ready(dut_a.u_rty.lan_rty_ready_t3),
    .tx_hdr(dut_a.u_rty.tx_hdr_t3),
    .rx_good(dut_a.u_rty.rx_good_r4),
    .rx_hdr(dut_a.u_rty.rx_hdr_r4),
    .replay_active(dut_a.u_rty.replay_active_q),
    .replay_start(dut_a.u_rty.replay_start)
);

bind tb_top ura_tb_cover u_cover_b (
    .clk(clk),
    .rst_n(rst_n_b),
    .rate_divider(channel_ba.rate_divider),
    .link_state(dut_b.u_lan.ctl_state),
    .tx_width(dut_b.u_lan.ctl_tx_width),
    .fec_mode(dut_b.u_lan.lan_all_fec_mode),
    .tx_valid(dut_b.u_rty.rty_lan_valid_t3),
    .tx_ready(dut_b.u_rty.lan_rty_ready_t3),
    .tx_hdr(dut_b.u_rty.tx_hdr_t3),
    .rx_good(dut_b.u_rty.rx_good_r4),
    .rx_hdr(dut_b.u_rty.rx_hdr_r4),
    .replay_active(dut_b.u_rty.replay_active_q),
    .replay_start(dut_b.u_rty.replay_start)
);
