// VC scheduler and credit manager
//
// We take transmit records from the ports into small per-channel FIFOs, or
// straight from the port register when a FIFO is empty, and dispatch one a
// cycle to the formatter by weighted round robin among channels that hold a
// credit. Credit is the peer's queue depth less our records in flight, tracked
// with 8-bit sent and freed counts. Received records wait in one queue per
// channel until their port takes them, and every record taken counts as freed.
module ura_vc
  import ura_pkg::*;
  import ura_vc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // AR transmit record
    input logic prt_vc_ar_valid_t1,
    input ura_pkg::ura_addr_rec_t prt_vc_ar_rec_t1,
    output logic vc_prt_ar_ready_t1,
    // AW transmit record
    input logic prt_vc_aw_valid_t1,
    input ura_pkg::ura_addr_rec_t prt_vc_aw_rec_t1,
    output logic vc_prt_aw_ready_t1,
    // W transmit record
    input logic prt_vc_w_valid_t1,
    input ura_pkg::ura_w_rec_t prt_vc_w_rec_t1,
    output logic vc_prt_w_ready_t1,
    // R transmit record
    input logic prt_vc_r_valid_t1,
    input ura_pkg::ura_r_rec_t prt_vc_r_rec_t1,
    output logic vc_prt_r_ready_t1,
    // B transmit record
    input logic prt_vc_b_valid_t1,
    input ura_pkg::ura_b_rec_t prt_vc_b_rec_t1,
    output logic vc_prt_b_ready_t1,
    // STRM transmit record
    input logic prt_vc_strm_valid_t1,
    input ura_pkg::ura_strm_rec_t prt_vc_strm_rec_t1,
    output logic vc_prt_strm_ready_t1,
    // MSG transmit record
    input logic prt_vc_msg_valid_t1,
    input ura_pkg::ura_msg_rec_t prt_vc_msg_rec_t1,
    output logic vc_prt_msg_ready_t1,
    // AR receive record
    output logic vc_prt_ar_valid_r6,
    output ura_pkg::ura_addr_rec_t vc_prt_ar_rec_r6,
    input logic prt_vc_ar_ready_r6,
    // AW receive record
    output logic vc_prt_aw_valid_r6,
    output ura_pkg::ura_addr_rec_t vc_prt_aw_rec_r6,
    input logic prt_vc_aw_ready_r6,
    // W receive record
    output logic vc_prt_w_valid_r6,
    output ura_pkg::ura_w_rec_t vc_prt_w_rec_r6,
    input logic prt_vc_w_ready_r6,
    // R receive record
    output logic vc_prt_r_valid_r6,
    output ura_pkg::ura_r_rec_t vc_prt_r_rec_r6,
    input logic prt_vc_r_ready_r6,
    // B receive record
    output logic vc_prt_b_valid_r6,
    output ura_pkg::ura_b_rec_t vc_prt_b_rec_r6,
    input logic prt_vc_b_ready_r6,
    // STRM receive record
    output logic vc_prt_strm_valid_r6,
    output ura_pkg::ura_strm_rec_t vc_prt_strm_rec_r6,
    input logic prt_vc_strm_ready_r6,
    // MSG receive record
    output logic vc_prt_msg_valid_r6,
    output ura_pkg::ura_msg_rec_t vc_prt_msg_rec_r6,
    input logic prt_vc_msg_ready_r6,
    // Dispatch to the formatter
    output logic vc_fmt_valid_t1,
    output ura_chan_e vc_fmt_chan_t1,
    output ura_rec_image_t vc_fmt_rec_t1,
    input logic fmt_vc_ready_t1,
    // Records from the parser
    input logic prs_vc_valid_r6,
    input ura_chan_e prs_vc_chan_r6,
    /* verilator lint_off UNUSEDSIGNAL */  // image bits above the widest record are not stored
    input ura_rec_image_t prs_vc_rec_r6,
    /* verilator lint_on UNUSEDSIGNAL */
    // Credit blocks
    input logic rty_vc_credit_valid_r4,
    input ura_credit_blk_t rty_vc_credit_blk_r4,
    output ura_credit_blk_t vc_rty_freed,
    // Depth exchange
    output ura_depths_t vc_lan_own_depth,
    input ura_depths_t lan_vc_peer_depth,
    input logic lan_vc_peer_valid,
    // Control
    /* verilator lint_off UNUSEDSIGNAL */  // only the VC weights are used here
    input ura_csr_cfg_t csr_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic lan_all_down,
    output ura_vc_evt_t vc_csr_evt
);

  typedef logic [URA_NUM_CHAN-1:0] chan_mask_t;

  // Transmit ingress
  chan_mask_t tx_port_valid_t1;
  chan_mask_t tx_port_ready_t1;
  ura_rec_image_t [URA_NUM_CHAN-1:0] tx_port_image_t1;
  chan_mask_t tx_head_valid_t1;
  ura_rec_image_t [URA_NUM_CHAN-1:0] tx_head_image_t1;
  chan_mask_t tx_eligible_t1;
  chan_mask_t tx_grant_t1;
  logic dispatch_t1;

  // Credit state
  ura_vc_count_t [URA_NUM_CHAN-1:0] sent_count_q;
  ura_vc_count_t [URA_NUM_CHAN-1:0] peer_freed_q;
  ura_vc_count_t [URA_NUM_CHAN-1:0] credit_count_q;
  chan_mask_t credit_ok_q;
  chan_mask_t credit_take_r4;
  chan_mask_t credit_take_r5;
  ura_vc_count_t [URA_NUM_CHAN-1:0] credit_value_r5;
  ura_vc_count_t [URA_NUM_CHAN-1:0] credit_advance_r5;
  chan_mask_t credit_overflow_r4;

  // Receive queues
  chan_mask_t rx_write_r6;
  chan_mask_t rx_in_ready_r6;
  chan_mask_t rx_out_valid_r6;
  chan_mask_t rx_port_ready_r6;
  chan_mask_t rx_pop_r6;
  ura_rec_image_t [URA_NUM_CHAN-1:0] rx_out_image_r6;
  ura_vc_count_t [URA_NUM_CHAN-1:0] freed_count_q;

  logic queue_overflow_q;
  logic credit_overflow_q;

  // Port records as images
  assign tx_port_valid_t1 = {
    prt_vc_msg_valid_t1,
    prt_vc_strm_valid_t1,
    prt_vc_b_valid_t1,
    prt_vc_r_valid_t1,
    prt_vc_w_valid_t1,
    prt_vc_aw_valid_t1,
    prt_vc_ar_valid_t1
  };
  assign tx_port_image_t1[URA_CHAN_AR] = ura_image(URA_REC_BITS'(prt_vc_ar_rec_t1));
  assign tx_port_image_t1[URA_CHAN_AW] = ura_image(URA_REC_BITS'(prt_vc_aw_rec_t1));
  assign tx_port_image_t1[URA_CHAN_W] = ura_image(URA_REC_BITS'(prt_vc_w_rec_t1));
  assign tx_port_image_t1[URA_CHAN_R] = ura_image(URA_REC_BITS'(prt_vc_r_rec_t1));
  assign tx_port_image_t1[URA_CHAN_B] = ura_image(URA_REC_BITS'(prt_vc_b_rec_t1));
  assign tx_port_image_t1[URA_CHAN_STRM] = ura_image(URA_REC_BITS'(prt_vc_strm_rec_t1));
  assign tx_port_image_t1[URA_CHAN_MSG] = ura_image(URA_REC_BITS'(prt_vc_msg_rec_t1));

  assign vc_prt_ar_ready_t1 = tx_port_ready_t1[URA_CHAN_AR];
  assign vc_prt_aw_ready_t1 = tx_port_ready_t1[URA_CHAN_AW];
  assign vc_prt_w_ready_t1 = tx_port_ready_t1[URA_CHAN_W];
  assign vc_prt_r_ready_t1 = tx_port_ready_t1[URA_CHAN_R];
  assign vc_prt_b_ready_t1 = tx_port_ready_t1[URA_CHAN_B];
  assign vc_prt_strm_ready_t1 = tx_port_ready_t1[URA_CHAN_STRM];
  assign vc_prt_msg_ready_t1 = tx_port_ready_t1[URA_CHAN_MSG];

  // Ingress FIFOs with bypass
  for (genvar chan = 0; chan < URA_NUM_CHAN; chan++) begin : g_tx
    localparam int unsigned RecBits = ura_vc_rec_bits(ura_chan_e'(chan));

    logic in_ready;
    logic [RecBits-1:0] head_rec;

    ura_vc_flop_queue #(
        .WIDTH(RecBits),
        .DEPTH(URA_VC_TX_FIFO_DEPTH)
    ) u_ingress (
        .clk(clk),
        .rst_n(rst_n),
        .clear(lan_all_down),
        .in_valid(tx_port_valid_t1[chan] && !lan_all_down),
        .in_data(tx_port_image_t1[chan][RecBits-1:0]),
        .in_ready(in_ready),
        .out_valid(tx_head_valid_t1[chan]),
        .out_data(head_rec),
        .out_ready(tx_grant_t1[chan] && dispatch_t1)
    );

    // Records offered while the link is down are taken and dropped
    assign tx_port_ready_t1[chan] = in_ready || lan_all_down;
    assign tx_head_image_t1[chan] = ura_image(URA_REC_BITS'(head_rec));
  end

  // Scheduler
  assign tx_eligible_t1 = tx_head_valid_t1 & credit_ok_q;

  ura_vc_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .clear(lan_all_down),
      .enable(!lan_all_down && !lan_vc_peer_valid),
      .eligible(tx_eligible_t1),
      .vc_weight(csr_all_cfg.vc_weight),
      .dispatch_valid(vc_fmt_valid_t1),
      .grant(tx_grant_t1),
      .dispatch_ready(fmt_vc_ready_t1)
  );

  assign dispatch_t1 = vc_fmt_valid_t1 && fmt_vc_ready_t1;

  always_comb begin
    vc_fmt_chan_t1 = URA_CHAN_AR;
    vc_fmt_rec_t1  = '0;
    for (int unsigned chan = 0; chan < URA_NUM_CHAN; chan++) begin
      if (tx_grant_t1[chan]) begin
        vc_fmt_chan_t1 = ura_chan_e'(chan);
        vc_fmt_rec_t1  = vc_fmt_rec_t1 | tx_head_image_t1[chan];
      end
    end
  end

  // Credit counters. A credit block is checked in r4 and applied in r5 to keep
  // the subtract, compare and add out of one cycle, so a block that follows
  // a taken one is measured from the value still waiting to be applied.
  for (genvar chan = 0; chan < URA_NUM_CHAN; chan++) begin : g_credit
    ura_vc_count_t block_value;
    ura_vc_count_t freed_base;
    ura_vc_count_t advance;
    ura_vc_count_t in_flight;
    ura_vc_count_t credit_gained;
    logic sent_now;

    assign block_value = rty_vc_credit_blk_r4[chan];
    assign freed_base = credit_take_r5[chan] ? credit_value_r5[chan] : peer_freed_q[chan];
    assign advance = block_value - freed_base;
    assign in_flight = sent_count_q[chan] - freed_base;
    assign credit_take_r4[chan] = rty_vc_credit_valid_r4 && (advance != '0) && (advance <= in_flight);
    assign credit_overflow_r4[chan] = rty_vc_credit_valid_r4 && (advance > in_flight);
    assign credit_gained = credit_count_q[chan] + (credit_take_r5[chan] ? credit_advance_r5[chan] : '0);
    assign sent_now = dispatch_t1 && tx_grant_t1[chan];

    // Block check
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_take_r5[chan] <= 1'b0;
        credit_value_r5[chan] <= '0;
        credit_advance_r5[chan] <= '0;
      end else if (lan_all_down || lan_vc_peer_valid) begin
        credit_take_r5[chan] <= 1'b0;
        credit_value_r5[chan] <= '0;
        credit_advance_r5[chan] <= '0;
      end else begin
        credit_take_r5[chan] <= credit_take_r4[chan];
        if (credit_take_r4[chan]) begin
          credit_value_r5[chan]   <= block_value;
          credit_advance_r5[chan] <= advance;
        end
      end
    end

    // Sent, freed and credit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_count_q[chan] <= '0;
        peer_freed_q[chan] <= '0;
        credit_count_q[chan] <= '0;
        credit_ok_q[chan] <= 1'b0;
      end else if (lan_all_down) begin
        sent_count_q[chan] <= '0;
        peer_freed_q[chan] <= '0;
        credit_count_q[chan] <= '0;
        credit_ok_q[chan] <= 1'b0;
      end else if (lan_vc_peer_valid) begin
        sent_count_q[chan] <= '0;
        peer_freed_q[chan] <= '0;
        credit_count_q[chan] <= lan_vc_peer_depth[chan];
        credit_ok_q[chan] <= (lan_vc_peer_depth[chan] != '0);
      end else begin
        if (sent_now) begin
          sent_count_q[chan] <= sent_count_q[chan] + 1'b1;
        end
        if (credit_take_r5[chan]) begin
          peer_freed_q[chan] <= credit_value_r5[chan];
        end

        // Dispatch only selects between two precomputed sums
        if (sent_now || credit_take_r5[chan]) begin
          credit_count_q[chan] <= sent_now ? credit_gained - 1'b1 : credit_gained;
          credit_ok_q[chan] <= sent_now ? (credit_gained > ura_vc_count_t'(1)) : (credit_gained != '0);
        end
      end
    end
  end

  // Receive queues
  for (genvar chan = 0; chan < URA_NUM_CHAN; chan++) begin : g_rx
    localparam int unsigned RecBits = ura_vc_rec_bits(ura_chan_e'(chan));
    localparam int unsigned Depth = ura_vc_depth(ura_chan_e'(chan));

    logic [RecBits-1:0] out_rec;

    assign rx_write_r6[chan] = prs_vc_valid_r6 && (prs_vc_chan_r6 == ura_chan_e'(chan)) && !lan_all_down;

    if (ura_vc_uses_ram(ura_chan_e'(chan))) begin : g_ram
      ura_vc_ram_queue #(
          .WIDTH(RecBits),
          .DEPTH(Depth)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .clear(lan_all_down),
          .in_valid(rx_write_r6[chan]),
          .in_data(prs_vc_rec_r6[RecBits-1:0]),
          .in_ready(rx_in_ready_r6[chan]),
          .out_valid(rx_out_valid_r6[chan]),
          .out_data(out_rec),
          .out_ready(rx_port_ready_r6[chan] && !lan_all_down)
      );
    end else begin : g_flop
      ura_vc_flop_queue #(
          .WIDTH(RecBits),
          .DEPTH(Depth)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .clear(lan_all_down),
          .in_valid(rx_write_r6[chan]),
          .in_data(prs_vc_rec_r6[RecBits-1:0]),
          .in_ready(rx_in_ready_r6[chan]),
          .out_valid(rx_out_valid_r6[chan]),
          .out_data(out_rec),
          .out_ready(rx_port_ready_r6[chan] && !lan_all_down)
      );
    end

    assign rx_out_image_r6[chan] = ura_image(URA_REC_BITS'(out_rec));
    assign rx_pop_r6[chan] = rx_out_valid_r6[chan] && rx_port_ready_r6[chan] && !lan_all_down;

    // Freed counts
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        freed_count_q[chan] <= '0;
      end else if (lan_all_down) begin
        freed_count_q[chan] <= '0;
      end else if (rx_pop_r6[chan]) begin
        freed_count_q[chan] <= freed_count_q[chan] + 1'b1;
      end
    end

    assign vc_lan_own_depth[chan] = URA_DEPTH_BITS'(Depth);
  end

  assign vc_rty_freed = freed_count_q;

  // Receive ports
  assign rx_port_ready_r6 = {
    prt_vc_msg_ready_r6,
    prt_vc_strm_ready_r6,
    prt_vc_b_ready_r6,
    prt_vc_r_ready_r6,
    prt_vc_w_ready_r6,
    prt_vc_aw_ready_r6,
    prt_vc_ar_ready_r6
  };

  assign vc_prt_ar_valid_r6 = rx_out_valid_r6[URA_CHAN_AR] && !lan_all_down;
  assign vc_prt_aw_valid_r6 = rx_out_valid_r6[URA_CHAN_AW] && !lan_all_down;
  assign vc_prt_w_valid_r6 = rx_out_valid_r6[URA_CHAN_W] && !lan_all_down;
  assign vc_prt_r_valid_r6 = rx_out_valid_r6[URA_CHAN_R] && !lan_all_down;
  assign vc_prt_b_valid_r6 = rx_out_valid_r6[URA_CHAN_B] && !lan_all_down;
  assign vc_prt_strm_valid_r6 = rx_out_valid_r6[URA_CHAN_STRM] && !lan_all_down;
  assign vc_prt_msg_valid_r6 = rx_out_valid_r6[URA_CHAN_MSG] && !lan_all_down;

  assign vc_prt_ar_rec_r6 = ura_addr_rec_t'(rx_out_image_r6[URA_CHAN_AR][URA_ADDR_REC_BITS-1:0]);
  assign vc_prt_aw_rec_r6 = ura_addr_rec_t'(rx_out_image_r6[URA_CHAN_AW][URA_ADDR_REC_BITS-1:0]);
  assign vc_prt_w_rec_r6 = ura_w_rec_t'(rx_out_image_r6[URA_CHAN_W][URA_W_REC_BITS-1:0]);
  assign vc_prt_r_rec_r6 = ura_r_rec_t'(rx_out_image_r6[URA_CHAN_R][URA_R_REC_BITS-1:0]);
  assign vc_prt_b_rec_r6 = ura_b_rec_t'(rx_out_image_r6[URA_CHAN_B][URA_B_REC_BITS-1:0]);
  assign vc_prt_strm_rec_r6 = ura_strm_rec_t'(rx_out_image_r6[URA_CHAN_STRM][URA_STRM_REC_BITS-1:0]);
  assign vc_prt_msg_rec_r6 = ura_msg_rec_t'(rx_out_image_r6[URA_CHAN_MSG][URA_MSG_REC_BITS-1:0]);

  // Protocol error events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_overflow_q  <= 1'b0;
      credit_overflow_q <= 1'b0;
    end else begin
      queue_overflow_q  <= ((rx_write_r6 & ~rx_in_ready_r6) != '0);
      credit_overflow_q <= !lan_all_down && !lan_vc_peer_valid && (credit_overflow_r4 != '0);
    end
  end

  assign vc_csr_evt.queue_overflow  = queue_overflow_q;
  assign vc_csr_evt.credit_overflow = credit_overflow_q;

endmodule
