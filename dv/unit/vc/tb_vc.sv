// Unit testbench of the VC scheduler and credit manager
module tb_vc;
  import ura_pkg::*;

  localparam int NUM_CHAN = URA_NUM_CHAN;
  localparam int NUM_VC = URA_NUM_VC;
  localparam int IMAGE_WORDS = URA_REC_BITS / 32;
  localparam int FREED_DELAY_MAX = 16;
  localparam int INGRESS_DEPTH = 2;
  localparam int DRAIN_LIMIT = 20000;

  typedef ura_rec_image_t image_t;

  typedef struct {
    longint due;
    ura_credit_blk_t value;
  } block_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Device under test
  logic [NUM_CHAN-1:0] tx_valid = '0;
  image_t tx_image[NUM_CHAN];
  logic [NUM_CHAN-1:0] tx_ready;
  logic [NUM_CHAN-1:0] rx_valid;
  image_t rx_image[NUM_CHAN];
  logic [NUM_CHAN-1:0] rx_ready = '0;
  logic vc_fmt_valid_t1;
  ura_chan_e vc_fmt_chan_t1;
  image_t vc_fmt_rec_t1;
  logic fmt_ready = 1'b0;
  logic prs_valid = 1'b0;
  ura_chan_e prs_chan = URA_CHAN_AR;
  image_t prs_image = '0;
  logic credit_valid = 1'b0;
  ura_credit_blk_t credit_blk = '0;
  ura_credit_blk_t vc_rty_freed;
  ura_depths_t vc_lan_own_depth;
  ura_depths_t peer_depth_in = '0;
  logic peer_valid = 1'b0;
  ura_csr_cfg_t csr_cfg = '0;
  logic link_down = 1'b1;
  ura_vc_evt_t vc_csr_evt;

  // Port records by channel
  ura_addr_rec_t prt_vc_ar_rec_t1;
  logic vc_prt_ar_ready_t1;
  logic vc_prt_ar_valid_r6;
  ura_addr_rec_t vc_prt_ar_rec_r6;

  ura_addr_rec_t prt_vc_aw_rec_t1;
  logic vc_prt_aw_ready_t1;
  logic vc_prt_aw_valid_r6;
  ura_addr_rec_t vc_prt_aw_rec_r6;

  ura_w_rec_t prt_vc_w_rec_t1;
  logic vc_prt_w_ready_t1;
  logic vc_prt_w_valid_r6;
  ura_w_rec_t vc_prt_w_rec_r6;

  ura_r_rec_t prt_vc_r_rec_t1;
  logic vc_prt_r_ready_t1;
  logic vc_prt_r_valid_r6;
  ura_r_rec_t vc_prt_r_rec_r6;

  ura_b_rec_t prt_vc_b_rec_t1;
  logic vc_prt_b_ready_t1;
  logic vc_prt_b_valid_r6;
  ura_b_rec_t vc_prt_b_rec_r6;

  ura_strm_rec_t prt_vc_strm_rec_t1;
  logic vc_prt_strm_ready_t1;
  logic vc_prt_strm_valid_r6;
  ura_strm_rec_t vc_prt_strm_rec_r6;

  ura_msg_rec_t prt_vc_msg_rec_t1;
  logic vc_prt_msg_ready_t1;
  logic vc_prt_msg_valid_r6;
  ura_msg_rec_t vc_prt_msg_rec_r6;

  assign prt_vc_ar_rec_t1 = ura_addr_rec_t'(tx_image[URA_CHAN_AR][URA_ADDR_REC_BITS-1:0]);
  assign tx_ready[URA_CHAN_AR] = vc_prt_ar_ready_t1;
  assign rx_valid[URA_CHAN_AR] = vc_prt_ar_valid_r6;
  assign rx_image[URA_CHAN_AR] = URA_REC_BITS'(vc_prt_ar_rec_r6);

  assign prt_vc_aw_rec_t1 = ura_addr_rec_t'(tx_image[URA_CHAN_AW][URA_ADDR_REC_BITS-1:0]);
  assign tx_ready[URA_CHAN_AW] = vc_prt_aw_ready_t1;
  assign rx_valid[URA_CHAN_AW] = vc_prt_aw_valid_r6;
  assign rx_image[URA_CHAN_AW] = URA_REC_BITS'(vc_prt_aw_rec_r6);

  assign prt_vc_w_rec_t1 = ura_w_rec_t'(tx_image[URA_CHAN_W][URA_W_REC_BITS-1:0]);
  assign tx_ready[URA_CHAN_W] = vc_prt_w_ready_t1;
  assign rx_valid[URA_CHAN_W] = vc_prt_w_valid_r6;
  assign rx_image[URA_CHAN_W] = URA_REC_BITS'(vc_prt_w_rec_r6);

  assign prt_vc_r_rec_t1 = ura_r_rec_t'(tx_image[URA_CHAN_R][URA_R_REC_BITS-1:0]);
  assign tx_ready[URA_CHAN_R] = vc_prt_r_ready_t1;
  assign rx_valid[URA_CHAN_R] = vc_prt_r_valid_r6;
  assign rx_image[URA_CHAN_R] = URA_REC_BITS'(vc_prt_r_rec_r6);

  assign prt_vc_b_rec_t1 = ura_b_rec_t'(tx_image[URA_CHAN_B][URA_B_REC_BITS-1:0]);
  assign tx_ready[URA_CHAN_B] = vc_prt_b_ready_t1;
  assign rx_valid[URA_CHAN_B] = vc_prt_b_valid_r6;
  assign rx_image[URA_CHAN_B] = URA_REC_BITS'(vc_prt_b_rec_r6);

  assign prt_vc_strm_rec_t1 = ura_strm_rec_t'(tx_image[URA_CHAN_STRM][URA_STRM_REC_BITS-1:0]);
  assign tx_ready[URA_CHAN_STRM] = vc_prt_strm_ready_t1;
  assign rx_valid[URA_CHAN_STRM] = vc_prt_strm_valid_r6;
  assign rx_image[URA_CHAN_STRM] = URA_REC_BITS'(vc_prt_strm_rec_r6);

  assign prt_vc_msg_rec_t1 = ura_msg_rec_t'(tx_image[URA_CHAN_MSG][URA_MSG_REC_BITS-1:0]);
  assign tx_ready[URA_CHAN_MSG] = vc_prt_msg_ready_t1;
  assign rx_valid[URA_CHAN_MSG] = vc_prt_msg_valid_r6;
  assign rx_image[URA_CHAN_MSG] = URA_REC_BITS'(vc_prt_msg_rec_r6);

  ura_vc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .prt_vc_ar_valid_t1(tx_valid[URA_CHAN_AR]),
      .prt_vc_ar_rec_t1(prt_vc_ar_rec_t1),
      .vc_prt_ar_ready_t1(vc_prt_ar_ready_t1),
      .prt_vc_aw_valid_t1(tx_valid[URA_CHAN_AW]),
      .prt_vc_aw_rec_t1(prt_vc_aw_rec_t1),
      .vc_prt_aw_ready_t1(vc_prt_aw_ready_t1),
      .prt_vc_w_valid_t1(tx_valid[URA_CHAN_W]),
      .prt_vc_w_rec_t1(prt_vc_w_rec_t1),
      .vc_prt_w_ready_t1(vc_prt_w_ready_t1),
      .prt_vc_r_valid_t1(tx_valid[URA_CHAN_R]),
      .prt_vc_r_rec_t1(prt_vc_r_rec_t1),
      .vc_prt_r_ready_t1(vc_prt_r_ready_t1),
      .prt_vc_b_valid_t1(tx_valid[URA_CHAN_B]),
      .prt_vc_b_rec_t1(prt_vc_b_rec_t1),
      .vc_prt_b_ready_t1(vc_prt_b_ready_t1),
      .prt_vc_strm_valid_t1(tx_valid[URA_CHAN_STRM]),
      .prt_vc_strm_rec_t1(prt_vc_strm_rec_t1),
      .vc_prt_strm_ready_t1(vc_prt_strm_ready_t1),
      .prt_vc_msg_valid_t1(tx_valid[URA_CHAN_MSG]),
      .prt_vc_msg_rec_t1(prt_vc_msg_rec_t1),
      .vc_prt_msg_ready_t1(vc_prt_msg_ready_t1),
      .vc_prt_ar_valid_r6(vc_prt_ar_valid_r6),
      .vc_prt_ar_rec_r6(vc_prt_ar_rec_r6),
      .prt_vc_ar_ready_r6(rx_ready[URA_CHAN_AR]),
      .vc_prt_aw_valid_r6(vc_prt_aw_valid_r6),
      .vc_prt_aw_rec_r6(vc_prt_aw_rec_r6),
      .prt_vc_aw_ready_r6(rx_ready[URA_CHAN_AW]),
      .vc_prt_w_valid_r6(vc_prt_w_valid_r6),
      .vc_prt_w_rec_r6(vc_prt_w_rec_r6),
      .prt_vc_w_ready_r6(rx_ready[URA_CHAN_W]),
      .vc_prt_r_valid_r6(vc_prt_r_valid_r6),
      .vc_prt_r_rec_r6(vc_prt_r_rec_r6),
      .prt_vc_r_ready_r6(rx_ready[URA_CHAN_R]),
      .vc_prt_b_valid_r6(vc_prt_b_valid_r6),
      .vc_prt_b_rec_r6(vc_prt_b_rec_r6),
      .prt_vc_b_ready_r6(rx_ready[URA_CHAN_B]),
      .vc_prt_strm_valid_r6(vc_prt_strm_valid_r6),
      .vc_prt_strm_rec_r6(vc_prt_strm_rec_r6),
      .prt_vc_strm_ready_r6(rx_ready[URA_CHAN_STRM]),
      .vc_prt_msg_valid_r6(vc_prt_msg_valid_r6),
      .vc_prt_msg_rec_r6(vc_prt_msg_rec_r6),
      .prt_vc_msg_ready_r6(rx_ready[URA_CHAN_MSG]),
      .vc_fmt_valid_t1(vc_fmt_valid_t1),
      .vc_fmt_chan_t1(vc_fmt_chan_t1),
      .vc_fmt_rec_t1(vc_fmt_rec_t1),
      .fmt_vc_ready_t1(fmt_ready),
      .prs_vc_valid_r6(prs_valid),
      .prs_vc_chan_r6(prs_chan),
      .prs_vc_rec_r6(prs_image),
      .rty_vc_credit_valid_r4(credit_valid),
      .rty_vc_credit_blk_r4(credit_blk),
      .vc_rty_freed(vc_rty_freed),
      .vc_lan_own_depth(vc_lan_own_depth),
      .lan_vc_peer_depth(peer_depth_in),
      .lan_vc_peer_valid(peer_valid),
      .csr_all_cfg(csr_cfg),
      .lan_all_down(link_down),
      .vc_csr_evt(vc_csr_evt)
  );

  // Record widths, depths and VCs as specified
  function automatic int chan_bits(int chan);
    case (ura_chan_e'(chan))
      URA_CHAN_AR, URA_CHAN_AW: return URA_ADDR_REC_BITS;
      URA_CHAN_W: return URA_W_REC_BITS;
      URA_CHAN_R: return URA_R_REC_BITS;
      URA_CHAN_B: return URA_B_REC_BITS;
      URA_CHAN_STRM: return URA_STRM_REC_BITS;
      default: return URA_MSG_REC_BITS;
    endcase
  endfunction

  function automatic int own_depth(int chan);
    case (ura_chan_e'(chan))
      URA_CHAN_AR: return URA_DEPTH_AR;
      URA_CHAN_AW: return URA_DEPTH_AW;
      URA_CHAN_W: return URA_DEPTH_W;
      URA_CHAN_R: return URA_DEPTH_R;
      URA_CHAN_B: return URA_DEPTH_B;
      URA_CHAN_STRM: return URA_DEPTH_STRM;
      default: return URA_DEPTH_MSG;
    endcase
  endfunction

  function automatic int chan_vc(int chan);
    return int'(ura_chan_vc(ura_chan_e'(chan)));
  endfunction

  function automatic image_t mask_image(image_t image, int chan);
    return image & ((image_t'(1) << chan_bits(chan)) - 1'b1);
  endfunction

  function automatic image_t random_image();
    image_t image;
    for (int word = 0; word < IMAGE_WORDS; word++) begin
      image[32*word+:32] = $urandom;
    end
    return image;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Stimulus knobs, set by the phases
  int tx_rate[NUM_CHAN];
  int fmt_rate;
  int free_rate[NUM_CHAN];
  int block_rate;
  int block_delay_max;
  int rx_rate;
  int pop_rate[NUM_CHAN];
  int freed_delay;
  bit latency_check;
  bit expect_drop;
  int latency_bound;

  // Transmit model: ingress, peer queues and credit
  image_t tx_expect[NUM_CHAN][$];
  longint tx_accept_cycle[NUM_CHAN][$];
  int tx_serial[NUM_CHAN];
  int peer_depth[NUM_CHAN];
  int sent[NUM_CHAN];
  int delivered[NUM_CHAN];
  int peer_queue[NUM_CHAN];
  int peer_freed[NUM_CHAN];
  block_t block_pipe[$];
  longint last_due;
  bit block_driven;
  bit block_pending;
  ura_credit_blk_t pending_block;

  // Arbiter model
  int weight[NUM_VC];
  int last_vc;
  int run_length;
  int last_chan[NUM_VC];
  bit hold_prev;
  int hold_chan;

  // Receive model
  image_t rx_expect[NUM_CHAN][$];
  int rx_sent[NUM_CHAN];
  int rx_freed[NUM_CHAN];
  int rx_serial[NUM_CHAN];
  ura_credit_blk_t freed_history[FREED_DELAY_MAX];

  // Results
  longint cycle;
  int checks;
  int dispatched[NUM_CHAN];
  int delivered_records[NUM_CHAN];
  int bypass_hits;
  int rsp_latency_max;
  int drops_on_down;
  int rx_fill_max[NUM_CHAN];
  int credit_stalls;
  bit saturation;
  int saturation_grants[NUM_VC];
  int saturation_cycles;

  function automatic string counts_text(int counts[NUM_CHAN]);
    string text;
    text = "";
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      text = {text, (chan == 0) ? "" : " ", $sformatf("%0d", counts[chan])};
    end
    return text;
  endfunction

  task automatic fail(string reason);
    $display("FAIL vc %s at cycle %0d", reason, cycle);
    $fatal(1, "FAIL vc %s", reason);
  endtask

  function automatic int weight_of(int vc);
    return (weight[vc] == 0) ? 1 : weight[vc];
  endfunction

  function automatic int credit_of(int chan);
    return peer_depth[chan] - (sent[chan] - delivered[chan]);
  endfunction

  // Clear everything the link holds
  function automatic void clear_link_model();
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      drops_on_down += tx_expect[chan].size();
      tx_expect[chan].delete();
      tx_accept_cycle[chan].delete();
      peer_depth[chan] = 0;
      sent[chan] = 0;
      delivered[chan] = 0;
      peer_queue[chan] = 0;
      peer_freed[chan] = 0;
      rx_expect[chan].delete();
      rx_sent[chan]  = 0;
      rx_freed[chan] = 0;
    end
    for (int slot = 0; slot < FREED_DELAY_MAX; slot++) begin
      freed_history[slot] = '0;
    end
    block_pipe.delete();
    block_pending = 1'b0;
    last_vc = int'(URA_VC_MSG);
    run_length = 0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      last_chan[vc] = -1;
    end
    hold_prev = 1'b0;
  endfunction

  // Weighted round robin as specified
  function automatic int model_pick(bit eligible[NUM_CHAN]);
    bit vc_request[NUM_VC];
    int chosen_vc;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      vc_request[vc] = 1'b0;
    end
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      if (eligible[chan]) begin
        vc_request[chan_vc(chan)] = 1'b1;
      end
    end
    chosen_vc = -1;
    if (run_length > 0 && vc_request[last_vc] && (run_length % weight_of(last_vc)) != 0) begin
      chosen_vc = last_vc;
    end else begin
      for (int step = 1; step <= NUM_VC; step++) begin
        if (chosen_vc < 0 && vc_request[(last_vc+step)%NUM_VC]) begin
          chosen_vc = (last_vc + step) % NUM_VC;
        end
      end
    end
    if (chosen_vc < 0) begin
      return -1;
    end
    for (int step = 1; step <= NUM_CHAN; step++) begin
      int chan;
      chan = (last_chan[chosen_vc] + step + NUM_CHAN) % NUM_CHAN;
      if (eligible[chan] && chan_vc(chan) == chosen_vc) begin
        return chan;
      end
    end
    return -1;
  endfunction

  // One clock edge of checks and stimulus
  always @(posedge clk) begin
    bit eligible[NUM_CHAN];
    bit any_eligible;
    bit link_idle;
    int expect_chan;
    int chan;

    cycle++;
    link_idle = !rst_n || link_down;

    if (link_idle) begin
      // Dispatch and receive are blocked, port records are dropped
      if (rst_n && (vc_fmt_valid_t1 || rx_valid != '0)) begin
        fail("output valid while the link is down");
      end
      checks++;
      clear_link_model();
    end else begin
      // Dispatch against the arbiter and credit model
      any_eligible = 1'b0;
      for (int index = 0; index < NUM_CHAN; index++) begin
        eligible[index] = (tx_expect[index].size() != 0 || tx_valid[index]) &&
            credit_of(index) > 0 && !peer_valid;
        any_eligible |= eligible[index];
      end
      if (vc_fmt_valid_t1 != (!peer_valid && (hold_prev || any_eligible))) begin
        fail($sformatf("dispatch valid %0d, model expects %0d", vc_fmt_valid_t1, any_eligible));
      end
      checks++;

      if (vc_fmt_valid_t1) begin
        expect_chan = hold_prev ? hold_chan : model_pick(eligible);
        if (int'(vc_fmt_chan_t1) != expect_chan) begin
          fail($sformatf("dispatched channel %0d, model picks %0d", vc_fmt_chan_t1, expect_chan));
        end
        checks++;
      end

      // Credit stalls
      for (int index = 0; index < NUM_CHAN; index++) begin
        if ((tx_expect[index].size() != 0 || tx_valid[index]) && credit_of(index) <= 0) begin
          credit_stalls++;
        end
      end

      // Port handshakes
      for (int index = 0; index < NUM_CHAN; index++) begin
        if (tx_valid[index] && tx_ready[index]) begin
          tx_expect[index].push_back(mask_image(tx_image[index], index));
          tx_accept_cycle[index].push_back(cycle);
        end
      end

      if (vc_fmt_valid_t1 && fmt_ready) begin
        chan = int'(vc_fmt_chan_t1);
        if (tx_expect[chan].size() == 0) begin
          fail($sformatf("channel %0d dispatched with nothing accepted", chan));
        end
        if (vc_fmt_rec_t1 !== tx_expect[chan][0]) begin
          fail($sformatf("channel %0d dispatched out of order or corrupted", chan));
        end
        if (credit_of(chan) <= 0) begin
          fail($sformatf("channel %0d dispatched without credit", chan));
        end
        checks += 2;
        if (latency_check && (chan == int'(URA_CHAN_R) || chan == int'(URA_CHAN_B))) begin
          int latency;
          latency = int'(cycle - tx_accept_cycle[chan][0]);
          if (latency > rsp_latency_max) begin
            rsp_latency_max = latency;
          end
          if (latency > latency_bound) begin
            fail($sformatf("response waited %0d cycles", latency));
          end
          checks++;
        end
        void'(tx_expect[chan].pop_front());
        void'(tx_accept_cycle[chan].pop_front());
        sent[chan]++;
        dispatched[chan]++;
        peer_queue[chan]++;
        if (peer_queue[chan] > peer_depth[chan]) begin
          fail($sformatf("peer queue %0d overflows", chan));
        end
        if (chan_vc(chan) == last_vc) begin
          run_length++;
        end else begin
          run_length = 1;
        end
        last_vc = chan_vc(chan);
        last_chan[last_vc] = chan;
        if (saturation) begin
          saturation_grants[last_vc]++;
        end
      end
      if (saturation) begin
        saturation_cycles++;
      end
      hold_prev = vc_fmt_valid_t1 && !fmt_ready;
      hold_chan = int'(vc_fmt_chan_t1);

      // Credit blocks count from the edge after the one that delivers them
      if (block_pending) begin
        for (int index = 0; index < NUM_CHAN; index++) begin
          delivered[index] += int'(8'(pending_block[index] - 8'(delivered[index])));
        end
      end
      block_pending = credit_valid && block_driven;
      pending_block = credit_blk;

      // Peer frees records and sends credit blocks
      for (int index = 0; index < NUM_CHAN; index++) begin
        if (peer_queue[index] > 0 && chance(free_rate[index])) begin
          peer_queue[index]--;
          peer_freed[index]++;
        end
      end
      if (peer_depth[0] != 0 && chance(block_rate)) begin
        block_t block;
        int delay;
        delay = 1 + int'($urandom % block_delay_max);
        block.due = cycle + longint'(delay);
        if (block.due <= last_due) begin
          block.due = last_due + 1;
        end
        last_due = block.due;
        for (int index = 0; index < NUM_CHAN; index++) begin
          block.value[index] = 8'(peer_freed[index]);
        end
        block_pipe.push_back(block);
      end

      // Receive queues: bypass, order, freed counts
      if (prs_valid && expect_drop) begin
        if (!vc_prt_w_valid_r6 && !vc_prt_b_valid_r6) begin
          fail("full queue lost its records");
        end
        checks++;
      end else if (prs_valid) begin
        chan = int'(prs_chan);
        if (rx_expect[chan].size() == 0 && rx_ready[chan]) begin
          bypass_hits++;
        end
        rx_expect[chan].push_back(mask_image(prs_image, chan));
        rx_sent[chan]++;
        if (rx_expect[chan].size() > rx_fill_max[chan]) begin
          rx_fill_max[chan] = rx_expect[chan].size();
        end
      end
      for (int index = 0; index < NUM_CHAN; index++) begin
        if (vc_rty_freed[index] != 8'(rx_freed[index])) begin
          fail($sformatf(
               "freed count of channel %0d is %0d, model %0d",
               index,
               vc_rty_freed[index],
               8'(rx_freed[index])
               ));
        end
        if (rx_valid[index] != (rx_expect[index].size() != 0)) begin
          fail($sformatf(
               "receive channel %0d valid %0d with %0d queued",
               index,
               rx_valid[index],
               rx_expect[index].size()
               ));
        end
        checks += 2;
        if (rx_valid[index]) begin
          if (rx_image[index] !== rx_expect[index][0]) begin
            fail($sformatf("receive channel %0d out of order or corrupted", index));
          end
          checks++;
          if (rx_ready[index]) begin
            void'(rx_expect[index].pop_front());
            rx_freed[index]++;
            delivered_records[index]++;
          end
        end
      end
    end

    // Next credit block
    block_driven = 1'b0;
    credit_valid <= 1'b0;
    if (!link_idle && block_pipe.size() != 0 && block_pipe[0].due <= cycle + 1) begin
      credit_valid <= 1'b1;
      credit_blk   <= block_pipe[0].value;
      block_driven = 1'b1;
      void'(block_pipe.pop_front());
    end

    // Next port records
    for (int index = 0; index < NUM_CHAN; index++) begin
      if (!tx_valid[index] || tx_ready[index]) begin
        if (chance(tx_rate[index])) begin
          image_t image;
          image = random_image();
          image[7:0] = 8'(tx_serial[index]);
          tx_serial[index]++;
          tx_valid[index] <= 1'b1;
          tx_image[index] <= mask_image(image, index);
        end else begin
          tx_valid[index] <= 1'b0;
        end
      end
    end
    fmt_ready <= chance(fmt_rate);

    // Next parser record, only where the peer model holds a credit
    for (int slot = FREED_DELAY_MAX - 1; slot > 0; slot--) begin
      freed_history[slot] = freed_history[slot-1];
    end
    freed_history[0] = link_idle ? '0 : vc_rty_freed;
    prs_valid <= 1'b0;
    if (!link_idle && chance(rx_rate)) begin
      chan = $urandom % NUM_CHAN;
      if (own_depth(chan) - int'(8'(rx_sent[chan] - freed_history[freed_delay][chan])) > 0) begin
        image_t image;
        image = random_image();
        image[7:0] = 8'(rx_serial[chan]);
        rx_serial[chan]++;
        prs_valid <= 1'b1;
        prs_chan  <= ura_chan_e'(chan);
        prs_image <= image;
      end
    end
    for (int index = 0; index < NUM_CHAN; index++) begin
      rx_ready[index] <= chance(pop_rate[index]);
    end
  end

  // Phase helpers, all applied between clock edges
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_rates(int tx, int fmt, int free, int block, int delay, int rx, int pop);
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      tx_rate[chan]   = tx;
      free_rate[chan] = free;
      pop_rate[chan]  = pop;
    end
    fmt_rate = fmt;
    block_rate = block;
    block_delay_max = delay;
    rx_rate = rx;
    freed_delay = $urandom % FREED_DELAY_MAX;
  endtask

  task automatic set_weights(int request, int response, int stream, int message);
    csr_cfg.vc_weight[URA_VC_REQ] = 4'(request);
    csr_cfg.vc_weight[URA_VC_RSP] = 4'(response);
    csr_cfg.vc_weight[URA_VC_STRM] = 4'(stream);
    csr_cfg.vc_weight[URA_VC_MSG] = 4'(message);
    weight[URA_VC_REQ] = request;
    weight[URA_VC_RSP] = response;
    weight[URA_VC_STRM] = stream;
    weight[URA_VC_MSG] = message;
  endtask

  // Link down, then CONFIG with the given peer depths. Weights change only here.
  task automatic restart(int down_cycles, int config_gap, ura_depths_t depths, int request,
                         int response, int stream, int message);
    link_down = 1'b1;
    set_weights(request, response, stream, message);
    wait_cycles(down_cycles);
    if (vc_rty_freed != '0 || vc_csr_evt != '0) begin
      fail("freed counts or events not cleared by link down");
    end
    link_down = 1'b0;
    wait_cycles(config_gap);
    peer_depth_in = depths;
    peer_valid = 1'b1;
    wait_cycles(1);
    peer_valid = 1'b0;
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      peer_depth[chan] = int'(depths[chan]);
    end
  endtask

  function automatic ura_depths_t own_depths();
    ura_depths_t depths;
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      depths[chan] = URA_DEPTH_BITS'(own_depth(chan));
    end
    return depths;
  endfunction

  function automatic ura_depths_t small_depths();
    ura_depths_t depths;
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      depths[chan] = URA_DEPTH_BITS'(1 + $urandom % 4);
    end
    return depths;
  endfunction

  function automatic ura_depths_t full_depths();
    return {NUM_CHAN{8'd255}};
  endfunction

  // Random traffic with link-down episodes
  task automatic random_phase(int length, int down_chance);
    for (int step = 0; step < length; step++) begin
      @(negedge clk);
      if (step % 500 == 0) begin
        set_rates($urandom % 101, 30 + $urandom % 71, $urandom % 101, 20 + $urandom % 81,
                  1 + $urandom % 24, $urandom % 101, $urandom % 101);
      end
      if (($urandom % 10000) < down_chance) begin
        restart(1 + $urandom % 6, 1 + $urandom % 4, chance(50) ? own_depths() : small_depths(),
                $urandom % 16, $urandom % 16, $urandom % 16, $urandom % 16);
      end
    end
  endtask

  // Quiet the transmit side until every record is dispatched and freed
  task automatic drain();
    int wait_count;
    set_rates(0, 100, 100, 100, 4, 0, 100);
    wait_count = 0;
    while (wait_count < DRAIN_LIMIT) begin
      bit busy;
      @(negedge clk);
      busy = (tx_valid != '0) || prs_valid;
      for (int chan = 0; chan < NUM_CHAN; chan++) begin
        busy |= tx_expect[chan].size() != 0 || rx_expect[chan].size() != 0 || peer_queue[chan] != 0 ||
            delivered[chan] != sent[chan];
      end
      if (!busy) begin
        break;
      end
      wait_count++;
    end
    if (wait_count >= DRAIN_LIMIT) begin
      for (int chan = 0; chan < NUM_CHAN; chan++) begin
        $display(
            "channel %0d: port %0d expect %0d receive %0d peer %0d sent %0d delivered %0d credit %0d",
            chan, tx_valid[chan], tx_expect[chan].size(), rx_expect[chan].size(), peer_queue[chan],
            sent[chan], delivered[chan], credit_of(chan));
      end
      fail("records stuck after traffic stopped");
    end
  endtask

  // Saturate every channel and compare grant shares with the weights
  task automatic saturation_phase(int request, int response, int stream, int message);
    int weight_sum;
    restart(3, 2, full_depths(), request, response, stream, message);
    set_rates(100, 100, 100, 100, 3, 0, 100);
    wait_cycles(50);
    saturation_grants = '{default: 0};
    saturation_cycles = 0;
    saturation = 1'b1;
    wait_cycles(1000);
    saturation = 1'b0;
    weight_sum = 0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      weight_sum += weight_of(vc);
    end
    for (int vc = 0; vc < NUM_VC; vc++) begin
      int share;
      share = saturation_cycles * weight_of(vc) / weight_sum;
      if (saturation_grants[vc] < share - weight_sum || saturation_grants[vc] > share + weight_sum) begin
        fail($sformatf(
             "VC %0d took %0d of %0d grants, weight share %0d",
             vc,
             saturation_grants[vc],
             saturation_cycles,
             share
             ));
      end
      checks++;
    end
    $display("saturation weights %0d %0d %0d %0d: grants %0d %0d %0d %0d in %0d cycles", weight_of(
             0), weight_of(1), weight_of(2), weight_of(3), saturation_grants[0],
             saturation_grants[1], saturation_grants[2], saturation_grants[3], saturation_cycles);
    drain();
  endtask

  // Responses keep moving while requests saturate, with and without request credit
  task automatic response_phase(int request_free);
    int weight_sum;
    restart(3, 2, own_depths(), 15, 1, 1, 1);
    set_rates(0, 100, 100, 100, 3, 0, 100);
    tx_rate[URA_CHAN_AR] = 100;
    tx_rate[URA_CHAN_AW] = 100;
    tx_rate[URA_CHAN_W] = 100;
    tx_rate[URA_CHAN_R] = 40;
    tx_rate[URA_CHAN_B] = 30;
    free_rate[URA_CHAN_AR] = request_free;
    free_rate[URA_CHAN_AW] = request_free;
    free_rate[URA_CHAN_W] = request_free;
    weight_sum = 0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      weight_sum += weight_of(vc);
    end
    latency_bound = 2 * (INGRESS_DEPTH + 1) * weight_sum;
    latency_check = 1'b1;
    wait_cycles(3000);
    latency_check = 1'b0;
    drain();
  endtask

  // A peer depth of 255 used up completely, so the in-flight count reaches its limit
  task automatic full_window_phase();
    restart(3, 2, full_depths(), 2, 2, 2, 2);
    set_rates(100, 100, 0, 100, 8, 0, 100);
    wait_cycles(3000);
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      if (sent[chan] != 255 || credit_of(chan) != 0) begin
        fail($sformatf("channel %0d sent %0d records into a window of 255", chan, sent[chan]));
      end
      checks++;
    end
    drain();
  endtask

  // Credit blocks that pass the sent count are refused and flagged
  task automatic credit_overflow_phase();
    ura_credit_blk_t bad;
    restart(3, 2, own_depths(), 1, 1, 1, 1);
    set_rates(60, 100, 0, 0, 4, 0, 100);
    wait_cycles(200);
    set_rates(0, 100, 0, 0, 4, 0, 100);
    wait_cycles(40);
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      bad = '0;
      for (int index = 0; index < NUM_CHAN; index++) begin
        bad[index] = 8'(delivered[index]);
      end

      // Repeated block first, then one past the sent count
      credit_blk   = bad;
      credit_valid = 1'b1;
      wait_cycles(1);
      if (vc_csr_evt.credit_overflow) begin
        fail("repeated credit block flagged as overflow");
      end
      bad[chan] = 8'(sent[chan] + 1);
      credit_blk = bad;
      credit_valid = 1'b1;
      wait_cycles(1);
      if (!vc_csr_evt.credit_overflow) begin
        fail($sformatf("credit block past sent on channel %0d not flagged", chan));
      end
      checks += 2;
    end
    drain();
  endtask

  // Writes to a full queue are dropped and flagged
  task automatic queue_overflow_phase();
    ura_chan_e targets[2];
    targets = '{URA_CHAN_B, URA_CHAN_W};
    restart(3, 2, own_depths(), 1, 1, 1, 1);
    set_rates(0, 100, 100, 100, 4, 0, 100);
    pop_rate[URA_CHAN_B] = 0;
    pop_rate[URA_CHAN_W] = 0;
    wait_cycles(2);
    foreach (targets[target]) begin
      for (int record = 0; record < own_depth(int'(targets[target])); record++) begin
        prs_valid = 1'b1;
        prs_chan  = targets[target];
        prs_image = random_image();
        wait_cycles(1);
      end
    end
    if (rx_expect[URA_CHAN_B].size() != URA_DEPTH_B || rx_expect[URA_CHAN_W].size() != URA_DEPTH_W) begin
      fail("queues did not fill to their depth");
    end

    // The checker's overflow property is meant for credited traffic
    $assertoff(0, tb_vc.u_dut.u_vc_checker);
    foreach (targets[target]) begin
      expect_drop = 1'b1;
      prs_valid = 1'b1;
      prs_chan = targets[target];
      prs_image = random_image();
      wait_cycles(1);
      expect_drop = 1'b0;
      if (!vc_csr_evt.queue_overflow) begin
        fail($sformatf("write to full queue %0d not flagged", targets[target]));
      end
      checks++;
    end
    wait_cycles(1);
    if (vc_csr_evt.queue_overflow) begin
      fail("queue overflow event longer than one cycle");
    end
    $asserton(0, tb_vc.u_dut.u_vc_checker);
    pop_rate[URA_CHAN_B] = 100;
    pop_rate[URA_CHAN_W] = 100;
    drain();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    set_rates(0, 0, 0, 0, 1, 0, 0);
    set_weights(1, 1, 1, 1);
    clear_link_model();
    wait_cycles(4);
    rst_n = 1'b1;

    if (vc_lan_own_depth != own_depths()) begin
      fail("own depths differ from the specified defaults");
    end
    checks++;

    // Lone records: dispatch in the cycle they appear, receive bypass in the cycle written
    restart(3, 2, own_depths(), 1, 1, 1, 1);
    set_rates(5, 100, 100, 100, 4, 5, 100);
    wait_cycles(2000);
    if (bypass_hits == 0) begin
      fail("no receive bypass seen");
    end
    drain();

    random_phase(20000, 0);
    drain();
    restart(2, 1, small_depths(), 1 + $urandom % 15, 1 + $urandom % 15, 1 + $urandom % 15,
            1 + $urandom % 15);
    random_phase(15000, 0);
    drain();
    saturation_phase(3, 1, 2, 0);
    saturation_phase(1, 4, 1, 15);
    full_window_phase();
    response_phase(0);
    response_phase(100);
    credit_overflow_phase();
    queue_overflow_phase();
    restart(2, 1, own_depths(), 2, 2, 1, 1);
    random_phase(40000, 8);
    drain();

    // Reset in mid-traffic and a transfer in the first cycle after it
    set_rates(80, 80, 80, 80, 8, 80, 80);
    wait_cycles(300);
    rst_n = 1'b0;
    link_down = 1'b1;
    wait_cycles(3);
    rst_n = 1'b1;
    restart(0, 0, own_depths(), 1, 1, 1, 1);
    wait_cycles(500);
    drain();

    $display("dispatched %s, received %s, receive fill max %s", counts_text(dispatched),
             counts_text(delivered_records), counts_text(rx_fill_max));
    $display("bypass %0d, credit stall cycles %0d, response latency max %0d, dropped on down %0d",
             bypass_hits, credit_stalls, rsp_latency_max, drops_on_down);
    $display("PASS vc %0d checks", checks);
    $finish;
  end

endmodule
