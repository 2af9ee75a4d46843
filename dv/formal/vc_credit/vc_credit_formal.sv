// Credit loop between two VC units, and response service under the weighted round robin
module vc_credit_formal
  import ura_pkg::*;
  import ura_vc_pkg::*;
#(
    parameter int unsigned BLOCK_DEPTH = 2,
    // Property groups: 0 credit, 1 credit and response service. The service
    // proof needs the credit invariants, so it never runs without them.
    parameter int unsigned GROUP = 0
) (
    input logic clk,
    input logic [URA_NUM_CHAN-1:0] a_port_valid,
    input logic a_fmt_ready,
    input logic [URA_NUM_CHAN-1:0] b_port_ready,
    input logic deliver,
    input logic [2:0] deliver_chan,
    input logic block_send,
    input logic block_drop,
    input logic block_pop,
    input logic link_up,
    input logic link_down,
    input logic [4*URA_NUM_VC-1:0] any_weight
);

  localparam int unsigned BLOCK_COUNT_BITS = $clog2(BLOCK_DEPTH + 1);

  typedef logic [URA_NUM_CHAN-1:0] chan_mask_t;
  typedef logic [BLOCK_COUNT_BITS-1:0] block_count_t;

  localparam chan_mask_t REQ_MASK = ura_vc_members(URA_VC_REQ);
  localparam chan_mask_t RSP_MASK = ura_vc_members(URA_VC_RSP);

  logic rst_n;
  initial rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // Weights are free inputs held stable from the first cycle on
  logic [4*URA_NUM_VC-1:0] any_weight_q;
  ura_csr_cfg_t cfg;

  always_ff @(posedge clk) any_weight_q <= any_weight;

  always_comb begin
    if (rst_n) begin
      assume (any_weight == any_weight_q);
    end
  end

  always_comb begin
    cfg = '0;
    cfg.vc_weight = any_weight;
  end

  // Link: DOWN after reset, CONFIG of a fresh start on both sides at once, then
  // ACTIVE until the next DOWN
  typedef enum logic [1:0] {
    LINK_DOWN,
    LINK_CONFIG,
    LINK_ACTIVE
  } link_e;

  link_e link_q;
  logic down;
  logic peer_valid;
  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= LINK_DOWN;
    end else begin
      case (link_q)
        LINK_DOWN: link_q <= link_up ? LINK_CONFIG : LINK_DOWN;
        LINK_CONFIG: link_q <= link_down ? LINK_DOWN : LINK_ACTIVE;
        default: link_q <= link_down ? LINK_DOWN : LINK_ACTIVE;
      endcase
    end
  end

  // Credit state is loaded at the end of CONFIG and cleared at the end of DOWN
  logic loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (down) begin
      loaded_q <= 1'b0;
    end else if (peer_valid) begin
      loaded_q <= 1'b1;
    end
  end

  assign down = (link_q == LINK_DOWN);
  assign peer_valid = (link_q == LINK_CONFIG);
  assign active = (link_q == LINK_ACTIVE);

  // ---------------------------------------------------------------------------
  // Units. A sends records, B receives them and returns its freed counts.

  logic a_dispatch_valid;
  ura_chan_e a_dispatch_chan;
  ura_credit_blk_t b_freed;
  ura_depths_t a_depth;
  ura_depths_t b_depth;
  ura_vc_evt_t a_evt;
  ura_vc_evt_t b_evt;
  logic block_valid;
  ura_credit_blk_t block_value;
  logic b_write;
  ura_chan_e b_write_chan;
  chan_mask_t b_out_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  ura_vc u_a (
      .clk(clk),
      .rst_n(rst_n),
      .prt_vc_ar_valid_t1(a_port_valid[URA_CHAN_AR]),
      .prt_vc_ar_rec_t1('0),
      .vc_prt_ar_ready_t1(),
      .prt_vc_aw_valid_t1(a_port_valid[URA_CHAN_AW]),
      .prt_vc_aw_rec_t1('0),
      .vc_prt_aw_ready_t1(),
      .prt_vc_w_valid_t1(a_port_valid[URA_CHAN_W]),
      .prt_vc_w_rec_t1('0),
      .vc_prt_w_ready_t1(),
      .prt_vc_r_valid_t1(a_port_valid[URA_CHAN_R]),
      .prt_vc_r_rec_t1('0),
      .vc_prt_r_ready_t1(),
      .prt_vc_b_valid_t1(a_port_valid[URA_CHAN_B]),
      .prt_vc_b_rec_t1('0),
      .vc_prt_b_ready_t1(),
      .prt_vc_strm_valid_t1(a_port_valid[URA_CHAN_STRM]),
      .prt_vc_strm_rec_t1('0),
      .vc_prt_strm_ready_t1(),
      .prt_vc_msg_valid_t1(a_port_valid[URA_CHAN_MSG]),
      .prt_vc_msg_rec_t1('0),
      .vc_prt_msg_ready_t1(),
      .vc_prt_ar_valid_r6(),
      .vc_prt_ar_rec_r6(),
      .prt_vc_ar_ready_r6(1'b0),
      .vc_prt_aw_valid_r6(),
      .vc_prt_aw_rec_r6(),
      .prt_vc_aw_ready_r6(1'b0),
      .vc_prt_w_valid_r6(),
      .vc_prt_w_rec_r6(),
      .prt_vc_w_ready_r6(1'b0),
      .vc_prt_r_valid_r6(),
      .vc_prt_r_rec_r6(),
      .prt_vc_r_ready_r6(1'b0),
      .vc_prt_b_valid_r6(),
      .vc_prt_b_rec_r6(),
      .prt_vc_b_ready_r6(1'b0),
      .vc_prt_strm_valid_r6(),
      .vc_prt_strm_rec_r6(),
      .prt_vc_strm_ready_r6(1'b0),
      .vc_prt_msg_valid_r6(),
      .vc_prt_msg_rec_r6(),
      .prt_vc_msg_ready_r6(1'b0),
      .vc_fmt_valid_t1(a_dispatch_valid),
      .vc_fmt_chan_t1(a_dispatch_chan),
      .vc_fmt_rec_t1(),
      .fmt_vc_ready_t1(a_fmt_ready),
      .prs_vc_valid_r6(1'b0),
      .prs_vc_chan_r6(URA_CHAN_AR),
      .prs_vc_rec_r6('0),
      .rty_vc_credit_valid_r4(block_valid),
      .rty_vc_credit_blk_r4(block_value),
      .vc_rty_freed(),
      .vc_lan_own_depth(a_depth),
      .lan_vc_peer_depth(b_depth),
      .lan_vc_peer_valid(peer_valid),
      .csr_all_cfg(cfg),
      .lan_all_down(down),
      .vc_csr_evt(a_evt)
  );

  ura_vc u_b (
      .clk(clk),
      .rst_n(rst_n),
      .prt_vc_ar_valid_t1(1'b0),
      .prt_vc_ar_rec_t1('0),
      .vc_prt_ar_ready_t1(),
      .prt_vc_aw_valid_t1(1'b0),
      .prt_vc_aw_rec_t1('0),
      .vc_prt_aw_ready_t1(),
      .prt_vc_w_valid_t1(1'b0),
      .prt_vc_w_rec_t1('0),
      .vc_prt_w_ready_t1(),
      .prt_vc_r_valid_t1(1'b0),
      .prt_vc_r_rec_t1('0),
      .vc_prt_r_ready_t1(),
      .prt_vc_b_valid_t1(1'b0),
      .prt_vc_b_rec_t1('0),
      .vc_prt_b_ready_t1(),
      .prt_vc_strm_valid_t1(1'b0),
      .prt_vc_strm_rec_t1('0),
      .vc_prt_strm_ready_t1(),
      .prt_vc_msg_valid_t1(1'b0),
      .prt_vc_msg_rec_t1('0),
      .vc_prt_msg_ready_t1(),
      .vc_prt_ar_valid_r6(b_out_valid[URA_CHAN_AR]),
      .vc_prt_ar_rec_r6(),
      .prt_vc_ar_ready_r6(b_port_ready[URA_CHAN_AR]),
      .vc_prt_aw_valid_r6(b_out_valid[URA_CHAN_AW]),
      .vc_prt_aw_rec_r6(),
      .prt_vc_aw_ready_r6(b_port_ready[URA_CHAN_AW]),
      .vc_prt_w_valid_r6(b_out_valid[URA_CHAN_W]),
      .vc_prt_w_rec_r6(),
      .prt_vc_w_ready_r6(b_port_ready[URA_CHAN_W]),
      .vc_prt_r_valid_r6(b_out_valid[URA_CHAN_R]),
      .vc_prt_r_rec_r6(),
      .prt_vc_r_ready_r6(b_port_ready[URA_CHAN_R]),
      .vc_prt_b_valid_r6(b_out_valid[URA_CHAN_B]),
      .vc_prt_b_rec_r6(),
      .prt_vc_b_ready_r6(b_port_ready[URA_CHAN_B]),
      .vc_prt_strm_valid_r6(b_out_valid[URA_CHAN_STRM]),
      .vc_prt_strm_rec_r6(),
      .prt_vc_strm_ready_r6(b_port_ready[URA_CHAN_STRM]),
      .vc_prt_msg_valid_r6(b_out_valid[URA_CHAN_MSG]),
      .vc_prt_msg_rec_r6(),
      .prt_vc_msg_ready_r6(b_port_ready[URA_CHAN_MSG]),
      .vc_fmt_valid_t1(),
      .vc_fmt_chan_t1(),
      .vc_fmt_rec_t1(),
      .fmt_vc_ready_t1(1'b0),
      .prs_vc_valid_r6(b_write),
      .prs_vc_chan_r6(b_write_chan),
      .prs_vc_rec_r6('0),
      .rty_vc_credit_valid_r4(1'b0),
      .rty_vc_credit_blk_r4('0),
      .vc_rty_freed(b_freed),
      .vc_lan_own_depth(b_depth),
      .lan_vc_peer_depth(a_depth),
      .lan_vc_peer_valid(peer_valid),
      .csr_all_cfg(cfg),
      .lan_all_down(down),
      .vc_csr_evt(b_evt)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Records in flight from A's dispatch to B's parser, counted per channel.
  // Any channel holding one may deliver next, which covers the real order.

  logic a_dispatch;
  logic [URA_NUM_CHAN-1:0][7:0] in_flight_q;

  assign a_dispatch = a_dispatch_valid && a_fmt_ready;
  assign b_write = deliver && active;
  assign b_write_chan = ura_chan_e'(deliver_chan);

  always_comb begin
    if (rst_n) begin
      assume (!deliver || (deliver_chan < 3'(URA_NUM_CHAN) && in_flight_q[deliver_chan] != '0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else if (down) begin
      in_flight_q <= '0;
    end else begin
      for (int unsigned chan = 0; chan < URA_NUM_CHAN; chan++) begin
        in_flight_q[chan] <= in_flight_q[chan] +
            8'(a_dispatch && a_dispatch_chan == ura_chan_e'(chan)) -
            8'(b_write && b_write_chan == ura_chan_e'(chan));
      end
    end
  end

  // Credit blocks from B to A: an in-order queue that may lose blocks
  ura_credit_blk_t [BLOCK_DEPTH-1:0] block_q;
  block_count_t block_count_q;
  logic block_push;
  logic block_pull;

  assign block_push = block_send && !block_drop && active &&
      (block_count_q != block_count_t'(BLOCK_DEPTH) || block_pull);
  assign block_pull = block_pop && active && (block_count_q != '0);
  assign block_valid = block_pull;
  assign block_value = block_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count_q <= '0;
    end else if (!active) begin
      block_count_q <= '0;
    end else begin
      block_count_q <= block_count_q + block_count_t'(block_push) - block_count_t'(block_pull);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < BLOCK_DEPTH; i++) begin
      if (block_pull && i + 1 < BLOCK_DEPTH) begin
        block_q[i] <= block_q[i+1];
      end
      if (block_push && block_count_t'(i) == block_count_q - block_count_t'(block_pull)) begin
        block_q[i] <= b_freed;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Receive queue occupancy at B

  logic [URA_NUM_CHAN-1:0][7:0] queued;

  assign queued[URA_CHAN_AR] = 8'(u_b.g_rx[URA_CHAN_AR].g_flop.u_queue.u_fifo.count_q);
  assign queued[URA_CHAN_AW] = 8'(u_b.g_rx[URA_CHAN_AW].g_flop.u_queue.u_fifo.count_q);
  assign queued[URA_CHAN_W] = 8'(u_b.g_rx[URA_CHAN_W].g_ram.u_queue.count_q);
  assign queued[URA_CHAN_R] = 8'(u_b.g_rx[URA_CHAN_R].g_ram.u_queue.count_q);
  assign queued[URA_CHAN_B] = 8'(u_b.g_rx[URA_CHAN_B].g_flop.u_queue.u_fifo.count_q);
  assign queued[URA_CHAN_STRM] = 8'(u_b.g_rx[URA_CHAN_STRM].g_ram.u_queue.count_q);
  assign queued[URA_CHAN_MSG] = 8'(u_b.g_rx[URA_CHAN_MSG].g_flop.u_queue.u_fifo.count_q);

  // Inductive strengthening: occupancy of each queue matches its contents
  for (genvar chan = 0; chan < URA_NUM_CHAN; chan++) begin : g_queue
    localparam int unsigned Depth = ura_vc_depth(ura_chan_e'(chan));

    if (ura_vc_uses_ram(ura_chan_e'(chan))) begin : g_ram
      localparam int unsigned AddrBits = $clog2(Depth);
      localparam int unsigned Hold = URA_VC_HOLD_DEPTH;

      logic [AddrBits:0] write_ptr;
      logic [AddrBits:0] read_ptr;
      logic [AddrBits:0] ram_entries;
      int unsigned hold_used;
      int unsigned hold_head;
      logic [Hold-1:0] in_use;
      logic [Hold-1:0] awaited;

      assign write_ptr = u_b.g_rx[chan].g_ram.u_queue.write_ptr_q;
      assign read_ptr = u_b.g_rx[chan].g_ram.u_queue.read_ptr_q;
      assign ram_entries = write_ptr - read_ptr;
      assign hold_used = int'(u_b.g_rx[chan].g_ram.u_queue.hold_used_q);
      assign hold_head = int'(u_b.g_rx[chan].g_ram.u_queue.hold_head_q);

      // Slots in use, and slots whose read is in flight
      always_comb begin
        for (int unsigned slot = 0; slot < Hold; slot++) begin
          in_use[slot] = ((slot + Hold - hold_head) % Hold) < hold_used;
          awaited[slot] = (u_b.g_rx[chan].g_ram.u_queue.ram_read_q &&
                           int'(u_b.g_rx[chan].g_ram.u_queue.ram_read_slot_q) == slot) ||
              (u_b.g_rx[chan].g_ram.u_queue.ram_data_valid_q &&
               int'(u_b.g_rx[chan].g_ram.u_queue.ram_data_slot_q) == slot);
        end
      end

      always_comb begin
        if (rst_n) begin
          // Never a read and a write of one macro address in one cycle
          assert (!(u_b.g_rx[chan].g_ram.u_queue.ram_write_q && u_b.g_rx[chan].g_ram.u_queue.ram_read_q &&
                    u_b.g_rx[chan].g_ram.u_queue.ram_write_addr_q ==
                    u_b.g_rx[chan].g_ram.u_queue.ram_read_addr_q));

          // Inductive strengthening: occupancy, holding slots and macro registers
          assert (u_b.g_rx[chan].g_ram.u_queue.count_q <= Depth);
          assert (hold_used <= Hold);
          assert (ram_entries <= Depth);
          assert (int'(u_b.g_rx[chan].g_ram.u_queue.count_q) == int'(ram_entries) + hold_used);
          assert (int'(u_b.g_rx[chan].g_ram.u_queue.hold_tail_q) == (hold_head + hold_used) % Hold);
          assert (ram_entries == '0 || hold_used == Hold);
          for (int unsigned slot = 0; slot < Hold; slot++) begin
            assert (!awaited[slot] || in_use[slot]);
            assert (u_b.g_rx[chan].g_ram.u_queue.hold_full_q[slot] == (in_use[slot] && !awaited[slot]));
          end
          if (u_b.g_rx[chan].g_ram.u_queue.ram_read_q) begin
            assert (int'(u_b.g_rx[chan].g_ram.u_queue.ram_read_slot_q) != hold_head);
            if (u_b.g_rx[chan].g_ram.u_queue.ram_data_valid_q) begin
              assert (int'(u_b.g_rx[chan].g_ram.u_queue.ram_read_slot_q) ==
                      (int'(u_b.g_rx[chan].g_ram.u_queue.ram_data_slot_q) + 1) % Hold);
            end
          end

          // The port sees the head whenever the queue holds a record
          assert (u_b.g_rx[chan].g_ram.u_queue.count_q == '0 || u_b.g_rx[chan].g_ram.u_queue.out_valid);
          if (u_b.g_rx[chan].g_ram.u_queue.ram_write_q) begin
            assert (ram_entries != '0);
            assert (u_b.g_rx[chan].g_ram.u_queue.ram_write_addr_q == AddrBits'(write_ptr - 1'b1));
          end
          if (u_b.g_rx[chan].g_ram.u_queue.ram_read_q) begin
            assert (u_b.g_rx[chan].g_ram.u_queue.ram_read_addr_q == AddrBits'(read_ptr - 1'b1));
          end
        end
      end
    end else begin : g_flop
      always_comb begin
        if (rst_n) begin
          assert (u_b.g_rx[chan].g_flop.u_queue.u_fifo.count_q <= Depth);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (u_a.g_tx[chan].u_ingress.u_fifo.count_q <= URA_VC_TX_FIFO_DEPTH);
      end
    end
  end

  // Inductive strengthening: scheduler state at A
  always_comb begin
    if (rst_n) begin
      assert ((u_a.u_sched.last_vc_q != '0) && ((u_a.u_sched.last_vc_q & (u_a.u_sched.last_vc_q - 1'b1)) == '0));
      assert ((u_a.u_sched.hold_grant_q & (u_a.u_sched.hold_grant_q - 1'b1)) == '0);
      for (int unsigned vc = 0; vc < URA_NUM_VC; vc++) begin
        assert ((u_a.u_sched.last_chan_q[vc] & (u_a.u_sched.last_chan_q[vc] - 1'b1)) == '0);
        assert ((u_a.u_sched.last_chan_q[vc] & ~ura_vc_members(ura_vc_e'(vc))) == '0);
      end
      if (u_a.u_sched.hold_q) begin
        assert ((u_a.u_sched.hold_grant_q != '0) && ((u_a.u_sched.hold_grant_q & (u_a.u_sched.hold_grant_q - 1'b1)) == '0));
        assert ((u_a.u_sched.hold_grant_q & ~u_a.tx_eligible_t1) == '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Credit properties

  always_comb begin
    if (rst_n) begin
      // No queue overflow and no refused block
      assert (!b_evt.queue_overflow && !a_evt.credit_overflow);

      // Inductive strengthening: link phases
      assert (!active || loaded_q);
      assert (loaded_q || block_count_q == '0);
      assert (block_count_q <= block_count_t'(BLOCK_DEPTH));

      for (int unsigned chan = 0; chan < URA_NUM_CHAN; chan++) begin
        logic [7:0] depth;
        logic [7:0] credit;
        logic [7:0] sent;
        logic [7:0] applied;
        logic [7:0] returned;
        depth = b_depth[chan];
        credit = u_a.credit_count_q[chan];
        sent = u_a.sent_count_q[chan];
        applied = u_a.peer_freed_q[chan];
        returned = b_freed[chan];

        // Never a write into a full receive queue
        assert (!(b_write && b_write_chan == ura_chan_e'(chan)) || u_b.rx_in_ready_r6[chan]);

        if (loaded_q) begin
          // Conservation: credit, records in flight, records queued and
          // records freed but not yet credited add up to the peer's depth
          assert (8'(credit + in_flight_q[chan] + queued[chan] + returned - applied) == depth);

          // Inductive strengthening
          assert (int'(in_flight_q[chan]) + int'(queued[chan]) + int'(8'(returned - applied)) ==
                  int'(8'(sent - applied)));
          assert (int'(8'(sent - applied)) + int'(credit) == int'(depth));
          assert (u_a.credit_ok_q[chan] == (credit != '0));
          assert (queued[chan] <= depth);
          if (u_a.credit_take_r5[chan]) begin
            assert (u_a.credit_advance_r5[chan] == 8'(u_a.credit_value_r5[chan] - applied));
            assert (u_a.credit_advance_r5[chan] != '0);
            assert (8'(u_a.credit_value_r5[chan] - applied) <= 8'(returned - applied));
          end
          for (int unsigned i = 0; i < BLOCK_DEPTH; i++) begin
            if (block_count_t'(i) < block_count_q) begin
              assert (8'(block_q[i][chan] - applied) <= 8'(returned - applied));
              if (u_a.credit_take_r5[chan]) begin
                assert (8'(block_q[i][chan] - applied) >=
                        8'(u_a.credit_value_r5[chan] - applied));
              end
              if (i > 0) begin
                assert (8'(block_q[i][chan] - applied) >= 8'(block_q[i-1][chan] - applied));
              end
            end
          end
        end else begin
          assert (in_flight_q[chan] == '0 && queued[chan] == '0 && returned == '0);
          assert (sent == '0 && applied == '0 && credit == '0 && !u_a.credit_ok_q[chan]);
          assert (!u_a.credit_take_r5[chan]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response service. While a response channel holds a record and a credit,
  // the request VC takes at most its weight (0 counts as 1) in grants, and
  // all other VCs together at most the sum of their weights, before a
  // response channel is granted.

  logic response_ready;
  logic response_granted;
  logic request_granted;
  logic [5:0] request_grants_q;
  logic [5:0] other_grants_q;

  logic [5:0] request_weight;
  logic [5:0] other_weight;

  assign request_weight = (any_weight[4*URA_VC_REQ+:4] == '0) ? 6'd1 : 6'(any_weight[4*URA_VC_REQ+:4]);
  assign other_weight = request_weight +
      ((any_weight[4*URA_VC_STRM+:4] == '0) ? 6'd1 : 6'(any_weight[4*URA_VC_STRM+:4])) +
      ((any_weight[4*URA_VC_MSG+:4] == '0) ? 6'd1 : 6'(any_weight[4*URA_VC_MSG+:4]));

  assign response_ready = !down && !peer_valid && ((u_a.tx_eligible_t1 & RSP_MASK) != '0);
  assign response_granted = a_dispatch && ((u_a.tx_grant_t1 & RSP_MASK) != '0);
  assign request_granted = a_dispatch && ((u_a.tx_grant_t1 & REQ_MASK) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_grants_q <= '0;
      other_grants_q <= '0;
    end else if (!response_ready || response_granted) begin
      request_grants_q <= '0;
      other_grants_q <= '0;
    end else begin
      request_grants_q <= request_grants_q + 6'(request_granted);
      other_grants_q <= other_grants_q + 6'(a_dispatch);
    end
  end

  // Inductive strengthening: grants the other VCs can still take before a
  // response grant, from the arbitration state
  logic [URA_NUM_VC-1:0][5:0] vc_weight;
  logic [URA_NUM_VC-1:0][5:0] after;
  logic [URA_NUM_VC-1:0] hold_vc;
  logic [5:0] last_weight;
  logic [5:0] last_rest;
  logic [5:0] other_rest;
  logic [5:0] request_rest;

  always_comb begin
    for (int unsigned vc = 0; vc < URA_NUM_VC; vc++) begin
      vc_weight[vc] = (any_weight[4*vc+:4] == '0) ? 6'd1 : 6'(any_weight[4*vc+:4]);
      hold_vc[vc] = ((u_a.u_sched.hold_grant_q & ura_vc_members(ura_vc_e'(vc))) != '0);
    end
    after[URA_VC_REQ] = '0;
    after[URA_VC_MSG] = vc_weight[URA_VC_REQ];
    after[URA_VC_STRM] = vc_weight[URA_VC_MSG] + vc_weight[URA_VC_REQ];
    after[URA_VC_RSP] = vc_weight[URA_VC_STRM] + vc_weight[URA_VC_MSG] + vc_weight[URA_VC_REQ];

    last_weight = '0;
    other_rest = '0;
    for (int unsigned vc = 0; vc < URA_NUM_VC; vc++) begin
      if (u_a.u_sched.last_vc_q[vc]) begin
        last_weight = vc_weight[vc];
      end
    end
    last_rest = u_a.u_sched.stay_allowed_q ? last_weight - 6'(u_a.u_sched.burst_count_q) : '0;

    if (u_a.u_sched.hold_q && !u_a.u_sched.hold_stay_q) begin
      for (int unsigned vc = 0; vc < URA_NUM_VC; vc++) begin
        if (hold_vc[vc] && vc != URA_VC_RSP) begin
          other_rest = vc_weight[vc] + after[vc];
        end
      end
      request_rest = hold_vc[URA_VC_RSP] ? '0 : vc_weight[URA_VC_REQ];
    end else if (u_a.u_sched.last_vc_q[URA_VC_RSP]) begin
      other_rest = u_a.u_sched.stay_allowed_q ? '0 : after[URA_VC_RSP];
      request_rest = u_a.u_sched.stay_allowed_q ? '0 : vc_weight[URA_VC_REQ];
    end else begin
      for (int unsigned vc = 0; vc < URA_NUM_VC; vc++) begin
        if (u_a.u_sched.last_vc_q[vc]) begin
          other_rest = last_rest + after[vc];
        end
      end
      request_rest = u_a.u_sched.last_vc_q[URA_VC_REQ] ? last_rest : vc_weight[URA_VC_REQ];
    end
  end

  always_comb begin
    if (rst_n && GROUP == 1) begin
      assert (request_grants_q <= request_weight);
      assert (other_grants_q <= other_weight);

      // Inductive strengthening
      if (u_a.u_sched.burst_count_q == '0) begin
        assert (!u_a.u_sched.stay_allowed_q);
      end else begin
        assert (6'(u_a.u_sched.burst_count_q) <= last_weight);
        assert (u_a.u_sched.stay_allowed_q == (6'(u_a.u_sched.burst_count_q) < last_weight));
      end
      if (u_a.u_sched.hold_q && u_a.u_sched.hold_stay_q) begin
        assert (hold_vc == u_a.u_sched.last_vc_q && u_a.u_sched.stay_allowed_q);
      end
      if (response_ready) begin
        assert (int'(request_grants_q) + int'(request_rest) <= int'(request_weight));
        assert (int'(other_grants_q) + int'(other_rest) <= int'(other_weight));
      end
    end
  end

endmodule
