// Scheduler, credit and queue invariants
module ura_vc_checker
  import ura_pkg::*;
  import ura_vc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic prt_vc_ar_valid_t1,
    input ura_addr_rec_t prt_vc_ar_rec_t1,
    input logic vc_prt_ar_ready_t1,
    input logic prt_vc_aw_valid_t1,
    input ura_addr_rec_t prt_vc_aw_rec_t1,
    input logic vc_prt_aw_ready_t1,
    input logic prt_vc_w_valid_t1,
    input ura_w_rec_t prt_vc_w_rec_t1,
    input logic vc_prt_w_ready_t1,
    input logic prt_vc_r_valid_t1,
    input ura_r_rec_t prt_vc_r_rec_t1,
    input logic vc_prt_r_ready_t1,
    input logic prt_vc_b_valid_t1,
    input ura_b_rec_t prt_vc_b_rec_t1,
    input logic vc_prt_b_ready_t1,
    input logic prt_vc_strm_valid_t1,
    input ura_strm_rec_t prt_vc_strm_rec_t1,
    input logic vc_prt_strm_ready_t1,
    input logic prt_vc_msg_valid_t1,
    input ura_msg_rec_t prt_vc_msg_rec_t1,
    input logic vc_prt_msg_ready_t1,
    input logic vc_prt_ar_valid_r6,
    input ura_addr_rec_t vc_prt_ar_rec_r6,
    input logic prt_vc_ar_ready_r6,
    input logic vc_prt_aw_valid_r6,
    input ura_addr_rec_t vc_prt_aw_rec_r6,
    input logic prt_vc_aw_ready_r6,
    input logic vc_prt_w_valid_r6,
    input ura_w_rec_t vc_prt_w_rec_r6,
    input logic prt_vc_w_ready_r6,
    input logic vc_prt_r_valid_r6,
    input ura_r_rec_t vc_prt_r_rec_r6,
    input logic prt_vc_r_ready_r6,
    input logic vc_prt_b_valid_r6,
    input ura_b_rec_t vc_prt_b_rec_r6,
    input logic prt_vc_b_ready_r6,
    input logic vc_prt_strm_valid_r6,
    input ura_strm_rec_t vc_prt_strm_rec_r6,
    input logic prt_vc_strm_ready_r6,
    input logic vc_prt_msg_valid_r6,
    input ura_msg_rec_t vc_prt_msg_rec_r6,
    input logic prt_vc_msg_ready_r6,
    input logic vc_fmt_valid_t1,
    input ura_chan_e vc_fmt_chan_t1,
    input ura_rec_image_t vc_fmt_rec_t1,
    input logic fmt_vc_ready_t1,
    input logic prs_vc_valid_r6,
    input ura_chan_e prs_vc_chan_r6,
    input ura_rec_image_t prs_vc_rec_r6,
    input ura_depths_t lan_vc_peer_depth,
    input logic lan_vc_peer_valid,
    input logic lan_all_down,
    input ura_vc_count_t [URA_NUM_CHAN-1:0] sent_count_q,
    input ura_vc_count_t [URA_NUM_CHAN-1:0] peer_freed_q,
    input ura_vc_count_t [URA_NUM_CHAN-1:0] credit_count_q,
    input logic [URA_NUM_CHAN-1:0] rx_write_r6,
    input logic [URA_NUM_CHAN-1:0] rx_in_ready_r6,
    input logic [URA_NUM_CHAN-1:0] tx_eligible_t1,
    input logic [URA_NUM_CHAN-1:0] tx_grant_t1,
    input ura_csr_cfg_t csr_all_cfg
);

  typedef logic [URA_NUM_CHAN-1:0] chan_mask_t;

  chan_mask_t tx_port_valid;
  chan_mask_t tx_port_ready;
  chan_mask_t rx_out_valid;
  chan_mask_t rx_port_ready;
  ura_rec_image_t [URA_NUM_CHAN-1:0] tx_port_image;
  ura_rec_image_t [URA_NUM_CHAN-1:0] rx_out_image;
  ura_chan_e dispatch_chan_q;
  ura_rec_image_t dispatch_rec_q;
  ura_rec_image_t [URA_NUM_CHAN-1:0] tx_port_image_q;
  ura_rec_image_t [URA_NUM_CHAN-1:0] rx_out_image_q;
  ura_rec_image_t [URA_NUM_CHAN-1:0] tx_front_q;
  ura_rec_image_t [URA_NUM_CHAN-1:0] rx_front_q;
  chan_mask_t tx_front_valid_q;
  chan_mask_t rx_front_valid_q;
  ura_vc_count_t [URA_NUM_CHAN-1:0] peer_depth_q;
  ura_rec_image_t tx_shadow[URA_NUM_CHAN][$];
  ura_rec_image_t rx_shadow[URA_NUM_CHAN][$];

  assign tx_port_valid = {
    prt_vc_msg_valid_t1,
    prt_vc_strm_valid_t1,
    prt_vc_b_valid_t1,
    prt_vc_r_valid_t1,
    prt_vc_w_valid_t1,
    prt_vc_aw_valid_t1,
    prt_vc_ar_valid_t1
  };
  assign tx_port_ready = {
    vc_prt_msg_ready_t1,
    vc_prt_strm_ready_t1,
    vc_prt_b_ready_t1,
    vc_prt_r_ready_t1,
    vc_prt_w_ready_t1,
    vc_prt_aw_ready_t1,
    vc_prt_ar_ready_t1
  };
  assign rx_out_valid = {
    vc_prt_msg_valid_r6,
    vc_prt_strm_valid_r6,
    vc_prt_b_valid_r6,
    vc_prt_r_valid_r6,
    vc_prt_w_valid_r6,
    vc_prt_aw_valid_r6,
    vc_prt_ar_valid_r6
  };
  assign rx_port_ready = {
    prt_vc_msg_ready_r6,
    prt_vc_strm_ready_r6,
    prt_vc_b_ready_r6,
    prt_vc_r_ready_r6,
    prt_vc_w_ready_r6,
    prt_vc_aw_ready_r6,
    prt_vc_ar_ready_r6
  };
  assign tx_port_image[URA_CHAN_AR] = ura_image(URA_REC_BITS'(prt_vc_ar_rec_t1));
  assign tx_port_image[URA_CHAN_AW] = ura_image(URA_REC_BITS'(prt_vc_aw_rec_t1));
  assign tx_port_image[URA_CHAN_W] = ura_image(URA_REC_BITS'(prt_vc_w_rec_t1));
  assign tx_port_image[URA_CHAN_R] = ura_image(URA_REC_BITS'(prt_vc_r_rec_t1));
  assign tx_port_image[URA_CHAN_B] = ura_image(URA_REC_BITS'(prt_vc_b_rec_t1));
  assign tx_port_image[URA_CHAN_STRM] = ura_image(URA_REC_BITS'(prt_vc_strm_rec_t1));
  assign tx_port_image[URA_CHAN_MSG] = ura_image(URA_REC_BITS'(prt_vc_msg_rec_t1));
  assign rx_out_image[URA_CHAN_AR] = ura_image(URA_REC_BITS'(vc_prt_ar_rec_r6));
  assign rx_out_image[URA_CHAN_AW] = ura_image(URA_REC_BITS'(vc_prt_aw_rec_r6));
  assign rx_out_image[URA_CHAN_W] = ura_image(URA_REC_BITS'(vc_prt_w_rec_r6));
  assign rx_out_image[URA_CHAN_R] = ura_image(URA_REC_BITS'(vc_prt_r_rec_r6));
  assign rx_out_image[URA_CHAN_B] = ura_image(URA_REC_BITS'(vc_prt_b_rec_r6));
  assign rx_out_image[URA_CHAN_STRM] = ura_image(URA_REC_BITS'(vc_prt_strm_rec_r6));
  assign rx_out_image[URA_CHAN_MSG] = ura_image(URA_REC_BITS'(vc_prt_msg_rec_r6));

  function automatic ura_rec_image_t record_mask(int chan);
    return (ura_rec_image_t'(1) << ura_vc_rec_bits(ura_chan_e'(chan))) - 1'b1;
  endfunction

  // Peer depth as loaded at CONFIG
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_depth_q <= '0;
    end else if (lan_all_down) begin
      peer_depth_q <= '0;
    end else if (lan_vc_peer_valid) begin
      peer_depth_q <= lan_vc_peer_depth;
    end
  end

  // Shadow queues for order
  always @(posedge clk) begin
    if (!rst_n || lan_all_down) begin
      for (int chan = 0; chan < URA_NUM_CHAN; chan++) begin
        tx_shadow[chan].delete();
        rx_shadow[chan].delete();
      end
    end else begin
      for (int chan = 0; chan < URA_NUM_CHAN; chan++) begin
        if (tx_port_valid[chan] && tx_port_ready[chan]) begin
          tx_shadow[chan].push_back(tx_port_image[chan]);
        end
        if (vc_fmt_valid_t1 && fmt_vc_ready_t1 && vc_fmt_chan_t1 == ura_chan_e'(chan) &&
            tx_shadow[chan].size() != 0) begin
          void'(tx_shadow[chan].pop_front());
        end
        if (rx_write_r6[chan] && rx_in_ready_r6[chan]) begin
          rx_shadow[chan].push_back(prs_vc_rec_r6 & record_mask(chan));
        end
        if (rx_out_valid[chan] && rx_port_ready[chan] && rx_shadow[chan].size() != 0) begin
          void'(rx_shadow[chan].pop_front());
        end
      end
    end
    for (int chan = 0; chan < URA_NUM_CHAN; chan++) begin
      tx_front_valid_q[chan] <= (tx_shadow[chan].size() != 0);
      tx_front_q[chan] <= (tx_shadow[chan].size() != 0) ? tx_shadow[chan][0] : '0;
      rx_front_valid_q[chan] <= (rx_shadow[chan].size() != 0);
      rx_front_q[chan] <= (rx_shadow[chan].size() != 0) ? rx_shadow[chan][0] : '0;
    end
  end

  // Previous-cycle values for the stability rules
  always_ff @(posedge clk) begin
    dispatch_chan_q <= vc_fmt_chan_t1;
    dispatch_rec_q  <= vc_fmt_rec_t1;
    tx_port_image_q <= tx_port_image;
    rx_out_image_q  <= rx_out_image;
  end

  // Response service. While a response channel holds a record and a credit,
  // the request VC takes at most its weight in grants (0 counts as 1), and the
  // other VCs together at most the sum of their weights, before a response
  // is granted. A weight change restarts the count and skips the check in
  // its cycle, because a run under way finishes under its old flag.
  localparam chan_mask_t ReqMask = ura_vc_members(URA_VC_REQ);
  localparam chan_mask_t RspMask = ura_vc_members(URA_VC_RSP);

  logic response_ready;
  logic response_granted;
  logic request_granted;
  logic dispatched;
  logic [5:0] request_weight;
  logic [5:0] other_weight;
  logic [5:0] request_grants_q;
  logic [5:0] other_grants_q;
  logic [URA_NUM_VC-1:0][3:0] weight_q;

  function automatic logic [5:0] weight_of(logic [3:0] weight);
    return (weight == '0) ? 6'd1 : 6'(weight);
  endfunction

  assign dispatched = vc_fmt_valid_t1 && fmt_vc_ready_t1;
  assign response_ready = !lan_all_down && !lan_vc_peer_valid && ((tx_eligible_t1 & RspMask) != '0);
  assign response_granted = dispatched && ((tx_grant_t1 & RspMask) != '0);
  assign request_granted = dispatched && ((tx_grant_t1 & ReqMask) != '0);
  assign request_weight = weight_of(csr_all_cfg.vc_weight[URA_VC_REQ]);
  assign other_weight = request_weight + weight_of(csr_all_cfg.vc_weight[URA_VC_STRM]) +
      weight_of(csr_all_cfg.vc_weight[URA_VC_MSG]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_grants_q <= '0;
      other_grants_q <= '0;
      weight_q <= '0;
    end else begin
      weight_q <= csr_all_cfg.vc_weight;
      if (!response_ready || response_granted || csr_all_cfg.vc_weight != weight_q) begin
        request_grants_q <= '0;
        other_grants_q <= '0;
      end else begin
        request_grants_q <= request_grants_q + 6'(request_granted);
        other_grants_q <= other_grants_q + 6'(dispatched);
      end
    end
  end

  a_request_run_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_all_cfg.vc_weight == weight_q |-> request_grants_q <= request_weight);

  a_response_wait_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_all_cfg.vc_weight == weight_q |-> other_grants_q <= other_weight);

  // Dispatch handshake. An offer may be withdrawn only at link down or CONFIG.
  a_dispatch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      vc_fmt_valid_t1 && !fmt_vc_ready_t1 && !lan_vc_peer_valid |=>
      lan_all_down || lan_vc_peer_valid ||
      (vc_fmt_valid_t1 && vc_fmt_chan_t1 == dispatch_chan_q && vc_fmt_rec_t1 == dispatch_rec_q));

  a_no_dispatch_down :
  assert property (@(posedge clk) disable iff (!rst_n) lan_all_down |-> !vc_fmt_valid_t1);

  a_dispatch_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      vc_fmt_valid_t1 |-> credit_count_q[vc_fmt_chan_t1] != '0);

  for (genvar chan = 0; chan < URA_NUM_CHAN; chan++) begin : g_chan
    localparam ura_chan_e Chan = ura_chan_e'(chan);
    localparam ura_rec_image_t RecMask = (ura_rec_image_t'(1) << ura_vc_rec_bits(Chan)) - 1'b1;

    // Credit conservation
    a_credit_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        ura_vc_count_t'(credit_count_q[chan] + sent_count_q[chan] - peer_freed_q[chan]) ==
        peer_depth_q[chan]);

    // Port handshakes hold until taken
    a_tx_port_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_port_valid[chan] && !tx_port_ready[chan] |=>
        tx_port_valid[chan] && tx_port_image[chan] == tx_port_image_q[chan]);

    a_rx_port_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_out_valid[chan] && !rx_port_ready[chan] |=>
        lan_all_down || (rx_out_valid[chan] && rx_out_image[chan] == rx_out_image_q[chan]));

    // Receive queue never full on a write while credit is honoured
    a_rx_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) rx_write_r6[chan] |-> rx_in_ready_r6[chan]);

    // Per-channel order
    a_tx_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        vc_fmt_valid_t1 && fmt_vc_ready_t1 && vc_fmt_chan_t1 == Chan |->
        (tx_front_valid_q[chan] ? vc_fmt_rec_t1 == tx_front_q[chan] :
         tx_port_valid[chan] && vc_fmt_rec_t1 == tx_port_image[chan]));

    a_rx_order :
    assert property (@(posedge clk) disable iff (!rst_n || lan_all_down)
        rx_out_valid[chan] && rx_port_ready[chan] |->
        (rx_front_valid_q[chan] ? rx_out_image[chan] == rx_front_q[chan] :
         rx_write_r6[chan] && rx_out_image[chan] == (prs_vc_rec_r6 & RecMask)));
  end

endmodule

bind ura_vc ura_vc_checker u_vc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .prt_vc_ar_valid_t1(prt_vc_ar_valid_t1),
    .prt_vc_ar_rec_t1(prt_vc_ar_rec_t1),
    .vc_prt_ar_ready_t1(vc_prt_ar_ready_t1),
    .prt_vc_aw_valid_t1(prt_vc_aw_valid_t1),
    .prt_vc_aw_rec_t1(prt_vc_aw_rec_t1),
    .vc_prt_aw_ready_t1(vc_prt_aw_ready_t1),
    .prt_vc_w_valid_t1(prt_vc_w_valid_t1),
    .prt_vc_w_rec_t1(prt_vc_w_rec_t1),
    .vc_prt_w_ready_t1(vc_prt_w_ready_t1),
    .prt_vc_r_valid_t1(prt_vc_r_valid_t1),
    .prt_vc_r_rec_t1(prt_vc_r_rec_t1),
    .vc_prt_r_ready_t1(vc_prt_r_ready_t1),
    .prt_vc_b_valid_t1(prt_vc_b_valid_t1),
    .prt_vc_b_rec_t1(prt_vc_b_rec_t1),
    .vc_prt_b_ready_t1(vc_prt_b_ready_t1),
    .prt_vc_strm_valid_t1(prt_vc_strm_valid_t1),
    .prt_vc_strm_rec_t1(prt_vc_strm_rec_t1),
    .vc_prt_strm_ready_t1(vc_prt_strm_ready_t1),
    .prt_vc_msg_valid_t1(prt_vc_msg_valid_t1),
    .prt_vc_msg_rec_t1(prt_vc_msg_rec_t1),
    .vc_prt_msg_ready_t1(vc_prt_msg_ready_t1),
    .vc_prt_ar_valid_r6(vc_prt_ar_valid_r6),
    .vc_prt_ar_rec_r6(vc_prt_ar_rec_r6),
    .prt_vc_ar_ready_r6(prt_vc_ar_ready_r6),
    .vc_prt_aw_valid_r6(vc_prt_aw_valid_r6),
    .vc_prt_aw_rec_r6(vc_prt_aw_rec_r6),
    .prt_vc_aw_ready_r6(prt_vc_aw_ready_r6),
    .vc_prt_w_valid_r6(vc_prt_w_valid_r6),
    .vc_prt_w_rec_r6(vc_prt_w_rec_r6),
    .prt_vc_w_ready_r6(prt_vc_w_ready_r6),
    .vc_prt_r_valid_r6(vc_prt_r_valid_r6),
    .vc_prt_r_rec_r6(vc_prt_r_rec_r6),
    .prt_vc_r_ready_r6(prt_vc_r_ready_r6),
    .vc_prt_b_valid_r6(vc_prt_b_valid_r6),
    .vc_prt_b_rec_r6(vc_prt_b_rec_r6),
    .prt_vc_b_ready_r6(prt_vc_b_ready_r6),
    .vc_prt_strm_valid_r6(vc_prt_strm_valid_r6),
    .vc_prt_strm_rec_r6(vc_prt_strm_rec_r6),
    .prt_vc_strm_ready_r6(prt_vc_strm_ready_r6),
    .vc_prt_msg_valid_r6(vc_prt_msg_valid_r6),
    .vc_prt_msg_rec_r6(vc_prt_msg_rec_r6),
    .prt_vc_msg_ready_r6(prt_vc_msg_ready_r6),
    .vc_fmt_valid_t1(vc_fmt_valid_t1),
    .vc_fmt_chan_t1(vc_fmt_chan_t1),
    .vc_fmt_rec_t1(vc_fmt_rec_t1),
    .fmt_vc_ready_t1(fmt_vc_ready_t1),
    .prs_vc_valid_r6(prs_vc_valid_r6),
    .prs_vc_chan_r6(prs_vc_chan_r6),
    .prs_vc_rec_r6(prs_vc_rec_r6),
    .lan_vc_peer_depth(lan_vc_peer_depth),
    .lan_vc_peer_valid(lan_vc_peer_valid),
    .lan_all_down(lan_all_down),
    .sent_count_q(sent_count_q),
    .peer_freed_q(peer_freed_q),
    .credit_count_q(credit_count_q),
    .rx_write_r6(rx_write_r6),
    .rx_in_ready_r6(rx_in_ready_r6),
    .tx_eligible_t1(tx_eligible_t1),
    .tx_grant_t1(tx_grant_t1),
    .csr_all_cfg(csr_all_cfg)
);
