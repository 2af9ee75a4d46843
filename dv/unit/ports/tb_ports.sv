// Unit testbench of the ports unit
`timescale 1ns / 1ps

module tb_ports;
  import ura_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned IDS_USED = 4;
  localparam int unsigned TIMEOUT_CYCLES = 20000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned NUM_COUNTERS = 56;

  // Register offsets, written out again from the register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_LINK_CTRL = 12'h004;
  localparam logic [11:0] REG_LINK_STATUS = 12'h008;
  localparam logic [11:0] REG_LANE_GOOD = 12'h00C;
  localparam logic [11:0] REG_LANE_LOCKED = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] REG_VC_WEIGHT = 12'h01C;
  localparam logic [11:0] REG_MARKER_INTERVAL = 12'h028;
  localparam logic [11:0] REG_TRAIN_TIMEOUT = 12'h034;
  localparam logic [11:0] REG_COUNTERS = 12'h040;
  localparam logic [11:0] REG_PRS = 12'h800;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned checks;

  // DUT signals
  logic [URA_AXI_ID_BITS-1:0] s_axi_awid;
  logic [URA_AXI_ADDR_BITS-1:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awlock;
  logic [3:0] s_axi_awcache;
  logic [2:0] s_axi_awprot;
  logic [3:0] s_axi_awqos;
  logic [3:0] s_axi_awregion;
  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [URA_AXI_DATA_BITS-1:0] s_axi_wdata;
  logic [URA_AXI_STRB_BITS-1:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [URA_AXI_ID_BITS-1:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [URA_AXI_ID_BITS-1:0] s_axi_arid;
  logic [URA_AXI_ADDR_BITS-1:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arlock;
  logic [3:0] s_axi_arcache;
  logic [2:0] s_axi_arprot;
  logic [3:0] s_axi_arqos;
  logic [3:0] s_axi_arregion;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [URA_AXI_ID_BITS-1:0] s_axi_rid;
  logic [URA_AXI_DATA_BITS-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready;
  logic [URA_AXI_ID_BITS-1:0] m_axi_awid;
  logic [URA_AXI_ADDR_BITS-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic [3:0] m_axi_awregion;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [URA_AXI_DATA_BITS-1:0] m_axi_wdata;
  logic [URA_AXI_STRB_BITS-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [URA_AXI_ID_BITS-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [URA_AXI_ID_BITS-1:0] m_axi_arid;
  logic [URA_AXI_ADDR_BITS-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic [3:0] m_axi_arregion;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [URA_AXI_ID_BITS-1:0] m_axi_rid;
  logic [URA_AXI_DATA_BITS-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [URA_STRM_DATA_BITS-1:0] s_axis_tdata;
  logic [URA_STRM_KEEP_BITS-1:0] s_axis_tkeep;
  logic s_axis_tlast;
  logic [URA_STRM_USER_BITS-1:0] s_axis_tuser;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [URA_STRM_DATA_BITS-1:0] m_axis_tdata;
  logic [URA_STRM_KEEP_BITS-1:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [URA_STRM_USER_BITS-1:0] m_axis_tuser;
  logic msg_in_valid;
  logic msg_in_ready;
  logic [URA_MSG_BITS-1:0] msg_in_data;
  logic msg_out_valid;
  logic msg_out_ready;
  logic [URA_MSG_BITS-1:0] msg_out_data;
  logic [URA_APB_ADDR_BITS-1:0] apb_paddr;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [URA_APB_DATA_BITS-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [URA_APB_DATA_BITS-1:0] apb_prdata;
  logic apb_pslverr;
  logic irq;
  logic prt_vc_ar_valid_t1;
  ura_addr_rec_t prt_vc_ar_rec_t1;
  logic vc_prt_ar_ready_t1;
  logic prt_vc_aw_valid_t1;
  ura_addr_rec_t prt_vc_aw_rec_t1;
  logic vc_prt_aw_ready_t1;
  logic prt_vc_w_valid_t1;
  ura_w_rec_t prt_vc_w_rec_t1;
  logic vc_prt_w_ready_t1;
  logic prt_vc_r_valid_t1;
  ura_r_rec_t prt_vc_r_rec_t1;
  logic vc_prt_r_ready_t1;
  logic prt_vc_b_valid_t1;
  ura_b_rec_t prt_vc_b_rec_t1;
  logic vc_prt_b_ready_t1;
  logic prt_vc_strm_valid_t1;
  ura_strm_rec_t prt_vc_strm_rec_t1;
  logic vc_prt_strm_ready_t1;
  logic prt_vc_msg_valid_t1;
  ura_msg_rec_t prt_vc_msg_rec_t1;
  logic vc_prt_msg_ready_t1;
  logic vc_prt_ar_valid_r6;
  ura_addr_rec_t vc_prt_ar_rec_r6;
  logic prt_vc_ar_ready_r6;
  logic vc_prt_aw_valid_r6;
  ura_addr_rec_t vc_prt_aw_rec_r6;
  logic prt_vc_aw_ready_r6;
  logic vc_prt_w_valid_r6;
  ura_w_rec_t vc_prt_w_rec_r6;
  logic prt_vc_w_ready_r6;
  logic vc_prt_r_valid_r6;
  ura_r_rec_t vc_prt_r_rec_r6;
  logic prt_vc_r_ready_r6;
  logic vc_prt_b_valid_r6;
  ura_b_rec_t vc_prt_b_rec_r6;
  logic prt_vc_b_ready_r6;
  logic vc_prt_strm_valid_r6;
  ura_strm_rec_t vc_prt_strm_rec_r6;
  logic prt_vc_strm_ready_r6;
  logic vc_prt_msg_valid_r6;
  ura_msg_rec_t vc_prt_msg_rec_r6;
  logic prt_vc_msg_ready_r6;
  ura_csr_cfg_t csr_all_cfg;
  ura_prs_table_t csr_prs_table;
  logic prt_lan_fatal;
  ura_lan_status_t lan_csr_status;
  logic lan_all_down;
  ura_fec_e lan_all_fec_mode;
  ura_lan_evt_t lan_csr_evt;
  ura_itg_evt_t itg_csr_evt;
  ura_rty_evt_t rty_csr_evt;
  ura_prs_evt_t prs_csr_evt;
  ura_vc_evt_t vc_csr_evt;
  ura_fmt_evt_t fmt_csr_evt;

  ura_ports u_dut (.*);

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  task automatic fail(input string reason);
    $display("FAIL ports %s (time %0t)", reason, $time);
    $fatal(1, "FAIL ports %s", reason);
  endtask

  task automatic check(input bit condition, input string reason);
    checks++;
    if (!condition) begin
      fail(reason);
    end
  endtask

  function automatic logic [URA_AXI_DATA_BITS-1:0] beat_data(input logic [63:0] addr,
                                                             input int unsigned beat);
    return {addr ^ 64'hA5A5_0000_0000_0000, addr + 64'(beat) * 64'd16};
  endfunction

  //--------------------------------------------------------------------------
  // AXI agents. They drive one step after the main thread and sample the
  // handshakes of the coming clock edge one step later.
  //--------------------------------------------------------------------------

  typedef struct {
    logic [7:0]  id;
    logic [63:0] addr;
    int unsigned len;
    int unsigned beat;
    bit          down_seen;
    bit          err_seen;
  } burst_t;

  typedef struct {ura_r_rec_t rec;} beat_t;

  // Switches set by the test sequence
  bit sub_traffic_on;
  bit mgr_traffic_on;
  bit vc_r_hold;
  bit host_r_hold;
  bit host_b_hold;
  bit mem_ar_hold;
  bit mem_r_hold;
  int unsigned vc_r_release;
  int unsigned mem_r_release;
  int unsigned mgr_len_max;
  int unsigned sub_len_max;
  int unsigned ready_percent;

  // Subordinate side, the host and the scheduler model behind the port
  burst_t host_pending[IDS_USED][$];
  int unsigned host_outstanding;
  int unsigned host_issued;
  ura_addr_rec_t host_ar;
  bit host_ar_valid;
  ura_addr_rec_t vc_expect_ar[$];
  burst_t vc_owed[$];
  bit vc_r_valid;
  int unsigned vc_r_index;
  int unsigned slverr_beats;

  // Link-down edge, and whether the beat or response on RVALID or BVALID
  // then may still leave as it is
  bit down_before;
  bit down_rose;
  bit r_as_is;
  bit b_as_is;

  // Response records at the scheduler and the host, kept while log_on is set
  bit log_on;
  ura_r_rec_t vc_r_log[$];
  ura_r_rec_t host_r_log[$];
  ura_b_rec_t vc_b_log[$];
  ura_b_rec_t host_b_log[$];

  // Manager side, the scheduler model in front and the memory behind
  ura_addr_rec_t mgr_ar;
  bit mgr_ar_valid;
  ura_addr_rec_t mem_expect_ar[$];
  burst_t mem_bursts[$];
  bit mem_r_valid;
  int unsigned mem_r_index;
  bit mem_ar_over_down;
  ura_r_rec_t vc_expect_r[$];
  int unsigned mgr_delivered;
  int unsigned mgr_dropped;

  // A legal burst length for the burst type: WRAP takes 2, 4, 8 or 16 beats,
  // and a rare INCR burst takes the full 256
  function automatic logic [7:0] random_len(input logic [1:0] burst, input int unsigned len_max);
    if (burst == 2'd2) begin
      return 8'((2 << ($urandom % 4)) - 1);
    end else if (burst == 2'd1 && len_max >= 7 && ($urandom % 100) < 2) begin
      return 8'd255;
    end
    return 8'($urandom % (len_max + 1));
  endfunction

  function automatic ura_addr_rec_t random_ar(input int unsigned len_max);
    ura_addr_rec_t rec;
    rec = '0;
    rec.addr = {$urandom, $urandom & 32'hFFFF_FFF0};
    rec.attr.id = 8'($urandom % IDS_USED);
    rec.attr.burst = 2'($urandom % 3);
    rec.attr.len = random_len(rec.attr.burst, len_max);
    rec.attr.size = 3'($urandom % 5);
    rec.attr.lock = 1'($urandom);
    rec.attr.cache = 4'($urandom);
    rec.attr.prot = 3'($urandom);
    rec.attr.qos = 4'($urandom);
    rec.attr.region = 4'($urandom);
    return rec;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Index of a burst that is the oldest of its ID, or -1
  function automatic int pick_front(ref burst_t bursts[$]);
    int candidates[$];
    bit seen[IDS_USED];
    foreach (seen[i]) seen[i] = 1'b0;
    foreach (bursts[i]) begin
      if (!seen[bursts[i].id]) begin
        seen[bursts[i].id] = 1'b1;
        candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom%candidates.size()];
  endfunction

  task automatic agents_reset();
    foreach (host_pending[i]) host_pending[i].delete();
    host_outstanding = 0;
    host_ar_valid = 1'b0;
    vc_expect_ar.delete();
    vc_owed.delete();
    vc_r_valid   = 1'b0;
    r_as_is = 1'b0;
    b_as_is = 1'b0;
    mgr_ar_valid = 1'b0;
    mem_expect_ar.delete();
    mem_bursts.delete();
    mem_r_valid = 1'b0;
    mem_ar_over_down = 1'b0;
    vc_expect_r.delete();
  endtask

  // Sample the handshakes of the coming edge and update the models
  task automatic agents_sample();
    burst_t burst;
    ura_r_rec_t beat;
    bit mem_ar_taken;

    // Host AR
    if (s_axi_arvalid && s_axi_arready) begin
      burst = '{host_ar.attr.id, host_ar.addr, host_ar.attr.len, 0, lan_all_down, 1'b0};
      host_pending[host_ar.attr.id].push_back(burst);
      host_outstanding++;
      host_issued++;
      if (!lan_all_down) begin
        vc_expect_ar.push_back(host_ar);
      end
      host_ar_valid = 1'b0;
    end

    // Host R
    if (s_axi_rvalid && s_axi_rready) begin
      check(s_axi_rid < IDS_USED && host_pending[s_axi_rid].size() != 0, "R beat with no read");
      burst = host_pending[s_axi_rid][0];
      if (s_axi_rresp == RESP_SLVERR) begin
        check(burst.down_seen, "SLVERR on a read that never saw the link down");
        check(s_axi_rdata == '0, "SLVERR beat with data");
        burst.err_seen = 1'b1;
        slverr_beats++;
      end else begin
        check(s_axi_rresp == RESP_OKAY && !burst.err_seen, "OKAY beat after SLVERR in a burst");
        check(!burst.down_seen || r_as_is, "OKAY beat of a read that saw the link down");
        check(s_axi_rdata == beat_data(burst.addr, burst.beat), "R data");
      end
      if (log_on) host_r_log.push_back('{s_axi_rlast, s_axi_rresp, s_axi_rid, s_axi_rdata});
      r_as_is = 1'b0;
      check(s_axi_rlast == (burst.beat == burst.len), "RLAST position");
      burst.beat++;
      if (s_axi_rlast) begin
        void'(host_pending[s_axi_rid].pop_front());
        host_outstanding--;
      end else begin
        host_pending[s_axi_rid][0] = burst;
      end
    end

    // Scheduler takes the AR record
    if (prt_vc_ar_valid_t1 && vc_prt_ar_ready_t1 && !lan_all_down) begin
      check(vc_expect_ar.size() != 0, "AR record with no AR");
      check(prt_vc_ar_rec_t1 == vc_expect_ar[0], "AR record contents");
      burst = '{
          prt_vc_ar_rec_t1.attr.id,
          prt_vc_ar_rec_t1.addr,
          prt_vc_ar_rec_t1.attr.len,
          0,
          1'b0,
          1'b0
      };
      void'(vc_expect_ar.pop_front());
      vc_owed.push_back(burst);
    end

    // Scheduler hands over an R record
    if (vc_r_valid && prt_vc_r_ready_r6) begin
      if (log_on) vc_r_log.push_back(vc_prt_r_rec_r6);
      vc_owed[vc_r_index].beat++;
      if (vc_owed[vc_r_index].beat > vc_owed[vc_r_index].len) begin
        vc_owed.delete(vc_r_index);
        if (vc_r_hold && vc_r_release != 0) vc_r_release--;
      end
      vc_r_valid = 1'b0;
    end

    // Scheduler AR record into the manager
    if (mgr_ar_valid && prt_vc_ar_ready_r6) begin
      mem_expect_ar.push_back(mgr_ar);
      mgr_ar_valid = 1'b0;
    end

    // Memory takes the AR
    mem_ar_taken = m_axi_arvalid && m_axi_arready;
    if (mem_ar_taken) begin
      check(mem_expect_ar.size() != 0, "manager AR with no record");
      check(
          {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arlock,
             m_axi_arcache, m_axi_arprot, m_axi_arqos, m_axi_arregion} ==
            {mem_expect_ar[0].attr.id, mem_expect_ar[0].addr, mem_expect_ar[0].attr.len,
             mem_expect_ar[0].attr.size, mem_expect_ar[0].attr.burst, mem_expect_ar[0].attr.lock,
             mem_expect_ar[0].attr.cache, mem_expect_ar[0].attr.prot, mem_expect_ar[0].attr.qos,
             mem_expect_ar[0].attr.region},
          "manager AR contents");
      burst = '{m_axi_arid, m_axi_araddr, m_axi_arlen, 0, lan_all_down || mem_ar_over_down, 1'b0};
      void'(mem_expect_ar.pop_front());
      mem_bursts.push_back(burst);
      mem_ar_over_down = 1'b0;
    end

    // Memory R beat taken by the manager
    if (mem_r_valid && m_axi_rready) begin
      if (!mem_bursts[mem_r_index].down_seen && !lan_all_down) begin
        beat.id   = m_axi_rid;
        beat.data = m_axi_rdata;
        beat.resp = m_axi_rresp;
        beat.last = m_axi_rlast;
        vc_expect_r.push_back(beat);
      end else begin
        mgr_dropped++;
      end
      mem_bursts[mem_r_index].beat++;
      if (mem_bursts[mem_r_index].beat > mem_bursts[mem_r_index].len) begin
        mem_bursts.delete(mem_r_index);
        if (mem_r_hold && mem_r_release != 0) mem_r_release--;
      end
      mem_r_valid = 1'b0;
    end

    // Scheduler takes the R record from the manager
    if (prt_vc_r_valid_t1 && vc_prt_r_ready_t1 && !lan_all_down) begin
      check(vc_expect_r.size() != 0, "R record with no beat from memory");
      check(prt_vc_r_rec_t1 == vc_expect_r[0], "R record contents");
      void'(vc_expect_r.pop_front());
      mgr_delivered++;
    end

    // Link down clears the scheduler and its queues, old bursts are stale.
    // Only the beat on RVALID at the edge may still leave with OKAY.
    if (lan_all_down) begin
      if (down_rose) r_as_is = s_axi_rvalid && !s_axi_rready;
      foreach (host_pending[i, j]) host_pending[i][j].down_seen = 1'b1;
      vc_expect_ar.delete();
      vc_owed.delete();
      vc_r_valid   = 1'b0;
      mgr_ar_valid = 1'b0;
      foreach (mem_bursts[i]) mem_bursts[i].down_seen = 1'b1;
      vc_expect_r.delete();
      // Records not yet on ARVALID are dropped; the one on ARVALID is still issued
      if (m_axi_arvalid && !mem_ar_taken) begin
        while (mem_expect_ar.size() > 1) void'(mem_expect_ar.pop_back());
        mem_ar_over_down = 1'b1;
      end else begin
        mem_expect_ar.delete();
      end
    end
  endtask

  // Choose what every agent drives in this cycle
  task automatic agents_drive();
    int index;

    // Host AR and R ready
    if (!host_ar_valid && sub_traffic_on && chance(40)) begin
      host_ar = random_ar(sub_len_max);
      host_ar_valid = 1'b1;
    end
    s_axi_arvalid = host_ar_valid;
    s_axi_arid = host_ar.attr.id;
    s_axi_araddr = host_ar.addr;
    s_axi_arlen = host_ar.attr.len;
    s_axi_arsize = host_ar.attr.size;
    s_axi_arburst = host_ar.attr.burst;
    s_axi_arlock = host_ar.attr.lock;
    s_axi_arcache = host_ar.attr.cache;
    s_axi_arprot = host_ar.attr.prot;
    s_axi_arqos = host_ar.attr.qos;
    s_axi_arregion = host_ar.attr.region;
    s_axi_rready = !host_r_hold && chance(ready_percent);

    // Scheduler model on the subordinate side
    vc_prt_ar_ready_t1 = chance(ready_percent);
    if (!vc_r_valid && !lan_all_down && (!vc_r_hold || vc_r_release != 0) && chance(60)) begin
      index = pick_front(vc_owed);
      if (index >= 0) begin
        vc_r_valid = 1'b1;
        vc_r_index = index;
      end
    end
    vc_prt_r_valid_r6 = vc_r_valid;
    if (vc_r_valid) begin
      vc_prt_r_rec_r6.id   = vc_owed[vc_r_index].id;
      vc_prt_r_rec_r6.data = beat_data(vc_owed[vc_r_index].addr, vc_owed[vc_r_index].beat);
      vc_prt_r_rec_r6.resp = RESP_OKAY;
      vc_prt_r_rec_r6.last = (vc_owed[vc_r_index].beat == vc_owed[vc_r_index].len);
    end else begin
      vc_prt_r_rec_r6 = ura_r_rec_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    end

    // Scheduler model on the manager side
    if (!mgr_ar_valid && mgr_traffic_on && !lan_all_down && chance(40)) begin
      mgr_ar = random_ar(mgr_len_max);
      mgr_ar_valid = 1'b1;
    end
    vc_prt_ar_valid_r6 = mgr_ar_valid;
    vc_prt_ar_rec_r6 = mgr_ar;
    vc_prt_r_ready_t1 = chance(ready_percent);

    // Memory
    m_axi_arready = !mem_ar_hold && chance(ready_percent);
    // While responses are held, released bursts complete oldest first
    if (!mem_r_valid && (!mem_r_hold || mem_r_release != 0) && chance(60)) begin
      if (mem_r_hold) begin
        index = (mem_bursts.size() != 0) ? 0 : -1;
      end else begin
        index = pick_front(mem_bursts);
      end
      if (index >= 0) begin
        mem_r_valid = 1'b1;
        mem_r_index = index;
      end
    end
    m_axi_rvalid = mem_r_valid;
    if (mem_r_valid) begin
      m_axi_rid   = mem_bursts[mem_r_index].id;
      m_axi_rdata = beat_data(mem_bursts[mem_r_index].addr, mem_bursts[mem_r_index].beat);
      m_axi_rresp = (mem_bursts[mem_r_index].addr[4]) ? RESP_SLVERR : RESP_OKAY;
      m_axi_rlast = (mem_bursts[mem_r_index].beat == mem_bursts[mem_r_index].len);
    end
  endtask

  // During reset the agents offer junk on every channel, which must not be taken
  task automatic agents_in_reset();
    agents_reset();
    wr_reset();
    s_axi_arvalid = 1'b1;
    s_axi_rready = 1'b1;
    vc_prt_ar_ready_t1 = 1'b1;
    vc_prt_r_valid_r6 = 1'b1;
    vc_prt_ar_valid_r6 = 1'b1;
    vc_prt_r_ready_t1 = 1'b1;
    m_axi_arready = 1'b1;
    m_axi_rvalid = 1'b1;
    m_axi_bvalid = 1'b1;
    s_axi_awvalid = 1'b1;
    s_axi_wvalid = 1'b1;
    s_axi_bready = 1'b1;
    vc_prt_aw_ready_t1 = 1'b1;
    vc_prt_w_ready_t1 = 1'b1;
    vc_prt_b_valid_r6 = 1'b1;
    vc_prt_aw_valid_r6 = 1'b1;
    vc_prt_w_valid_r6 = 1'b1;
    vc_prt_b_ready_t1 = 1'b1;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    s_axis_tvalid = 1'b1;
    msg_in_valid = 1'b1;
  endtask

  task automatic agents_out_of_reset();
    m_axi_bvalid  = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_wvalid  = 1'b0;
    s_axis_tvalid = 1'b0;
    msg_in_valid  = 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // Message agents: a source at msg_in, the scheduler on both record sides and
  // a sink at msg_out. Messages carry running numbers, so a loss is a gap,
  // and only messages sent before a link-down may be lost. The scheduler takes and
  // drops records while the link is down, as the VC unit does.
  //--------------------------------------------------------------------------

  bit msg_traffic_on;
  longint unsigned msg_in_next;
  longint unsigned msg_in_taken;
  longint unsigned msg_vc_taken;
  longint unsigned msg_vc_expect;
  longint unsigned msg_in_down_mark;
  longint unsigned msg_rx_next;
  longint unsigned msg_rx_sent;
  longint unsigned msg_out_taken;
  longint unsigned msg_out_expect;
  longint unsigned msg_rx_down_mark;

  task automatic msg_reset();
    msg_in_next = 0;
    msg_in_taken = 0;
    msg_vc_taken = 0;
    msg_vc_expect = 0;
    msg_in_down_mark = 0;
    msg_rx_next = 0;
    msg_rx_sent = 0;
    msg_out_taken = 0;
    msg_out_expect = 0;
    msg_rx_down_mark = 0;
  endtask

  function automatic logic [63:0] msg_word(input longint unsigned number);
    return {32'hC0DE_0000 ^ 32'(number * 7), 32'(number)};
  endfunction

  task automatic msg_drive();
    if (!(msg_in_valid && !msg_in_ready)) begin
      msg_in_valid = msg_traffic_on && chance(60);
      msg_in_data = msg_in_valid ? msg_word(msg_in_next) : 64'($urandom);
    end
    if (!(vc_prt_msg_valid_r6 && !prt_vc_msg_ready_r6)) begin
      vc_prt_msg_valid_r6 = msg_traffic_on && !lan_all_down && chance(60);
      vc_prt_msg_rec_r6.data = msg_word(msg_rx_next);
    end
    vc_prt_msg_ready_t1 = chance(ready_percent);
    msg_out_ready = chance(ready_percent);
  endtask

  task automatic msg_sample();
    longint unsigned number;
    if (msg_in_valid && msg_in_ready) begin
      msg_in_taken++;
      msg_in_next++;
    end
    if (prt_vc_msg_valid_t1 && vc_prt_msg_ready_t1 && !lan_all_down) begin
      number = longint'(prt_vc_msg_rec_t1.data[31:0]);
      check(prt_vc_msg_rec_t1.data == msg_word(number), "message record data");
      check(number >= msg_vc_expect && (number == msg_vc_expect || number <= msg_in_down_mark),
            $sformatf("message record %0d, expected %0d", number, msg_vc_expect));
      msg_vc_expect = number + 1;
      msg_vc_taken++;
    end
    if (vc_prt_msg_valid_r6 && prt_vc_msg_ready_r6) begin
      msg_rx_sent++;
      msg_rx_next++;
    end
    if (msg_out_valid && msg_out_ready) begin
      number = longint'(msg_out_data[31:0]);
      check(msg_out_data == msg_word(number), "msg_out data");
      check(number >= msg_out_expect && (number == msg_out_expect || number <= msg_rx_down_mark),
            $sformatf("msg_out %0d, expected %0d", number, msg_out_expect));
      msg_out_expect = number + 1;
      msg_out_taken++;
    end

    // Only messages already sent when the link goes down may be lost
    if (lan_all_down) begin
      msg_in_down_mark = msg_in_next;
      msg_rx_down_mark = msg_rx_next;
    end
  endtask

  bit agents_on;

  always @(negedge clk) begin
    #1;
    if (agents_on) begin
      if (!rst_n) begin
        agents_in_reset();
      end else begin
        agents_drive();
        wr_drive();
        msg_drive();
        #1;
        down_rose = lan_all_down && !down_before;
        agents_sample();
        wr_sample();
        msg_sample();
      end
      down_before = lan_all_down;
    end
  end


  //--------------------------------------------------------------------------
  // AXI write agents, driven and sampled with the read agents
  //--------------------------------------------------------------------------

  typedef struct {
    logic [7:0]  id;
    logic [63:0] addr;
    int unsigned len;
    int unsigned beats;
    bit          aw_done;
    bit          down_seen;
  } write_t;

  function automatic logic [URA_AXI_STRB_BITS-1:0] beat_strb(input logic [63:0] addr,
                                                             input int unsigned beat);
    logic [URA_AXI_STRB_BITS-1:0] strb;
    strb = addr[47:32] ^ 16'(beat * 16'h1357);
    return (strb == '0) ? 16'h0001 : strb;
  endfunction

  bit wr_traffic_on;
  bit mgr_wr_traffic_on;
  bit vc_b_hold;
  int vc_b_held_id;
  bit mem_b_hold;
  int unsigned vc_b_release;
  int unsigned mem_b_release;
  int unsigned wr_len_max;

  // Subordinate side, host writes in AW order and the scheduler model behind the port
  write_t host_writes[$];
  int unsigned host_w_index;
  int unsigned host_aw_index;
  int unsigned host_w_beat;
  bit host_w_valid;
  int unsigned host_wr_outstanding;
  int unsigned host_wr_issued;
  int unsigned host_b_slverr;
  int host_b_order[IDS_USED][$];
  ura_addr_rec_t vc_expect_aw[$];
  ura_w_rec_t vc_expect_w[$];
  write_t vc_writes[$];
  int unsigned vc_w_done_ahead;
  bit vc_b_valid;
  int unsigned vc_b_index;

  // Manager side, the scheduler model sends AW and W records and memory answers with B
  write_t mgr_aw_todo[$];
  write_t mgr_w_todo[$];
  bit mgr_aw_valid;
  bit mgr_w_valid;
  ura_addr_rec_t mem_expect_aw[$];
  write_t mem_writes[$];
  int unsigned mem_w_burst;
  int unsigned mem_w_beat;
  bit mem_aw_over_down_wr;
  write_t mem_b_todo[$];
  bit mem_b_valid;
  int unsigned mem_b_index;
  ura_b_rec_t vc_expect_b[$];
  int unsigned mem_null_beats;
  int unsigned mem_b_dropped;
  int unsigned mgr_b_delivered;

  task automatic wr_reset();
    host_writes.delete();
    host_w_index = 0;
    host_aw_index = 0;
    host_w_beat = 0;
    host_w_valid = 1'b0;
    host_wr_outstanding = 0;
    foreach (host_b_order[i]) host_b_order[i].delete();
    vc_expect_aw.delete();
    vc_expect_w.delete();
    vc_writes.delete();
    vc_w_done_ahead = 0;
    vc_b_valid = 1'b0;
    mgr_aw_todo.delete();
    mgr_w_todo.delete();
    mgr_aw_valid = 1'b0;
    mgr_w_valid  = 1'b0;
    mem_expect_aw.delete();
    mem_writes.delete();
    mem_w_burst = 0;
    mem_w_beat = 0;
    mem_aw_over_down_wr = 1'b0;
    mem_b_todo.delete();
    mem_b_valid = 1'b0;
    vc_expect_b.delete();
  endtask

  // Burst type and size of a write are drawn from its address bits
  function automatic logic [1:0] write_burst(input logic [63:0] addr);
    return 2'(int'(addr[37:36]) % 3);
  endfunction

  function automatic write_t random_write();
    write_t write;
    write.id = 8'($urandom % IDS_USED);
    write.addr = {$urandom, $urandom & 32'hFFFF_FFF0};
    write.len = (wr_len_max > 3) ? int'(random_len(write_burst(write.addr), wr_len_max))
        : $urandom % (wr_len_max + 1);
    write.beats = 0;
    write.aw_done = 1'b0;
    write.down_seen = 1'b0;
    return write;
  endfunction

  function automatic ura_addr_rec_t write_aw(input write_t write);
    ura_addr_rec_t rec;
    rec = '0;
    rec.addr = write.addr;
    rec.attr.id = write.id;
    rec.attr.len = 8'(write.len);
    rec.attr.size = 3'(int'(write.addr[34:32]) % 5);
    rec.attr.burst = write_burst(write.addr);
    rec.attr.cache = write.addr[7:4];
    rec.attr.qos = write.addr[11:8];
    return rec;
  endfunction

  function automatic ura_w_rec_t write_beat(input write_t write, input int unsigned beat);
    ura_w_rec_t rec;
    rec.data   = beat_data(write.addr, beat);
    rec.strb_n = ~beat_strb(write.addr, beat);
    rec.last   = (beat == write.len);
    return rec;
  endfunction

  // Index of a complete write that is the oldest of its ID, or -1
  function automatic int pick_complete(ref write_t writes[$]);
    int candidates[$];
    bit seen[IDS_USED];
    foreach (seen[i]) seen[i] = 1'b0;
    foreach (writes[i]) begin
      if (!seen[writes[i].id]) begin
        seen[writes[i].id] = 1'b1;
        if (writes[i].aw_done && writes[i].beats > writes[i].len
            && int'(writes[i].id) != vc_b_held_id) begin
          candidates.push_back(i);
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom%candidates.size()];
  endfunction

  task automatic wr_sample();
    ura_addr_rec_t aw;
    ura_w_rec_t w;
    write_t write;
    int index;
    bit mem_aw_taken;

    // Host W, only ever taken after its AW
    if (s_axi_wvalid && s_axi_wready) begin
      write = host_writes[host_w_index];
      check(write.aw_done, "W beat taken before its AW");
      if (!write.down_seen && !lan_all_down) begin
        vc_expect_w.push_back(write_beat(write, host_w_beat));
      end
      host_w_beat++;
      if (host_w_beat > write.len) begin
        host_writes[host_w_index].beats = write.len + 1;
        host_w_index++;
        host_w_beat = 0;
      end
      host_w_valid = 1'b0;
    end

    // Host AW
    if (s_axi_awvalid && s_axi_awready) begin
      host_writes[host_aw_index].aw_done = 1'b1;
      host_writes[host_aw_index].down_seen |= lan_all_down;
      host_b_order[host_writes[host_aw_index].id].push_back(host_aw_index);
      if (!lan_all_down) vc_expect_aw.push_back(write_aw(host_writes[host_aw_index]));
      host_aw_index++;
      host_wr_outstanding++;
      host_wr_issued++;
    end

    // Host B
    if (s_axi_bvalid && s_axi_bready) begin
      check(s_axi_bid < IDS_USED && host_b_order[s_axi_bid].size() != 0, "B with no write");
      index = host_b_order[s_axi_bid].pop_front();
      write = host_writes[index];
      check(write.beats > write.len, "B before the last W beat");
      if (s_axi_bresp == RESP_SLVERR) begin
        check(write.down_seen, "SLVERR on a write that never saw the link down");
        host_b_slverr++;
      end else begin
        check(s_axi_bresp == RESP_OKAY, "B response");
        check(!write.down_seen || b_as_is, "OKAY response to a write that saw the link down");
      end
      if (log_on) host_b_log.push_back('{s_axi_bresp, s_axi_bid});
      b_as_is = 1'b0;
      host_wr_outstanding--;
    end

    // Scheduler takes AW and W records
    if (prt_vc_aw_valid_t1 && vc_prt_aw_ready_t1 && !lan_all_down) begin
      check(vc_expect_aw.size() != 0 && prt_vc_aw_rec_t1 == vc_expect_aw[0], "AW record");
      aw = vc_expect_aw.pop_front();
      write = '{aw.attr.id, aw.addr, int'(aw.attr.len), 0, 1'b1, 1'b0};
      if (vc_w_done_ahead != 0) begin
        write.beats = write.len + 1;
        vc_w_done_ahead--;
      end
      vc_writes.push_back(write);
    end
    if (prt_vc_w_valid_t1 && vc_prt_w_ready_t1 && !lan_all_down) begin
      check(vc_expect_w.size() != 0 && prt_vc_w_rec_t1 == vc_expect_w[0], "W record");
      void'(vc_expect_w.pop_front());
      // W records may overtake their AW record, bursts complete in AW order
      if (prt_vc_w_rec_t1.last) begin
        index = -1;
        foreach (vc_writes[i]) begin
          if (index < 0 && vc_writes[i].beats <= vc_writes[i].len) index = i;
        end
        if (index >= 0) begin
          vc_writes[index].beats = vc_writes[index].len + 1;
        end else begin
          vc_w_done_ahead++;
        end
      end
    end

    // Scheduler hands over a B record
    if (vc_b_valid && prt_vc_b_ready_r6) begin
      if (log_on) vc_b_log.push_back(vc_prt_b_rec_r6);
      vc_writes.delete(vc_b_index);
      if (vc_b_hold && vc_b_release != 0) vc_b_release--;
      vc_b_valid = 1'b0;
    end

    // Manager takes scheduler AW and W records
    if (mgr_aw_valid && prt_vc_aw_ready_r6) begin
      mem_expect_aw.push_back(write_aw(mgr_aw_todo[0]));
      void'(mgr_aw_todo.pop_front());
      mgr_aw_valid = 1'b0;
    end
    if (mgr_w_valid && prt_vc_w_ready_r6) begin
      mgr_w_todo[0].beats++;
      if (mgr_w_todo[0].beats > mgr_w_todo[0].len) void'(mgr_w_todo.pop_front());
      mgr_w_valid = 1'b0;
    end

    // WVALID only once its AW has been shown on AWVALID
    if (m_axi_wvalid) begin
      check(mem_w_burst < mem_writes.size() + int'(m_axi_awvalid), "WVALID ahead of its AW");
    end
    mem_aw_taken = m_axi_awvalid && m_axi_awready;
    if (mem_aw_taken) begin
      check(mem_expect_aw.size() != 0, "manager AW with no record");
      aw = mem_expect_aw.pop_front();
      check(
          {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
             m_axi_awqos} == {aw.attr.id, aw.addr, aw.attr.len, aw.attr.size, aw.attr.burst,
                              aw.attr.cache, aw.attr.qos},
          "manager AW contents");
      write = '{
          m_axi_awid,
          m_axi_awaddr,
          int'(m_axi_awlen),
          0,
          1'b1,
          lan_all_down || mem_aw_over_down_wr
      };
      mem_writes.push_back(write);
      mem_aw_over_down_wr = 1'b0;
    end
    if (m_axi_wvalid && m_axi_wready) begin
      write = (mem_w_burst < mem_writes.size()) ? mem_writes[mem_w_burst] : '{
          m_axi_awid,
          m_axi_awaddr,
          int'(m_axi_awlen),
          0,
          1'b0,
          mem_aw_over_down_wr
      };
      check(m_axi_wlast == (mem_w_beat == write.len), "manager WLAST position");
      if (m_axi_wstrb == '0) begin
        check(write.down_seen || lan_all_down, "null-strobe beat without a link-down");
        mem_null_beats++;
      end else begin
        check(m_axi_wdata == beat_data(write.addr, mem_w_beat) && m_axi_wstrb == beat_strb(
              write.addr, mem_w_beat), "manager W data");
      end
      mem_w_beat++;
      if (m_axi_wlast) begin
        mem_w_beat = 0;
        mem_w_burst++;
      end
    end

    // Memory B
    if (mem_b_valid && m_axi_bready) begin
      if (!mem_b_todo[mem_b_index].down_seen && !lan_all_down) begin
        vc_expect_b.push_back(ura_b_rec_t'({RESP_OKAY, m_axi_bid}));
      end else begin
        mem_b_dropped++;
      end
      mem_b_todo.delete(mem_b_index);
      mem_b_valid = 1'b0;
      if (mem_b_hold && mem_b_release != 0) mem_b_release--;
    end
    if (prt_vc_b_valid_t1 && vc_prt_b_ready_t1 && !lan_all_down) begin
      check(vc_expect_b.size() != 0 && prt_vc_b_rec_t1 == vc_expect_b[0], "B record");
      void'(vc_expect_b.pop_front());
      mgr_b_delivered++;
    end

    // Link down, only the response on BVALID at the edge may still be OKAY
    if (lan_all_down) begin
      if (down_rose) b_as_is = s_axi_bvalid && !s_axi_bready;
      foreach (host_writes[i]) host_writes[i].down_seen |= host_writes[i].aw_done;
      vc_expect_aw.delete();
      vc_expect_w.delete();
      vc_writes.delete();
      vc_w_done_ahead = 0;
      vc_b_valid = 1'b0;
      mgr_aw_todo.delete();
      mgr_w_todo.delete();
      mgr_aw_valid = 1'b0;
      mgr_w_valid  = 1'b0;
      foreach (mem_writes[i]) mem_writes[i].down_seen = 1'b1;
      foreach (mem_b_todo[i]) mem_b_todo[i].down_seen = 1'b1;
      vc_expect_b.delete();
      if (m_axi_awvalid && !mem_aw_taken) begin
        while (mem_expect_aw.size() > 1) void'(mem_expect_aw.pop_back());
        mem_aw_over_down_wr = 1'b1;
      end else begin
        mem_expect_aw.delete();
      end
    end

    // Bursts complete at the memory get a response
    while (mem_writes.size() != 0 && mem_w_burst != 0) begin
      mem_b_todo.push_back(mem_writes.pop_front());
      mem_w_burst--;
    end
  endtask

  task automatic wr_drive();
    int index;
    bit b_free;

    // Host AW and W, W may be offered before its AW is taken
    if (host_aw_index == host_writes.size() && wr_traffic_on && host_wr_outstanding < 40 && chance(
            30
        )) begin
      host_writes.push_back(random_write());
    end
    s_axi_awvalid = (host_aw_index < host_writes.size());
    if (s_axi_awvalid) begin
      {s_axi_awaddr, s_axi_awid, s_axi_awlen, s_axi_awsize, s_axi_awburst} = {
        host_writes[host_aw_index].addr,
        host_writes[host_aw_index].id,
        8'(host_writes[host_aw_index].len),
        write_aw(host_writes[host_aw_index]).attr.size,
        write_aw(host_writes[host_aw_index]).attr.burst
      };
      s_axi_awcache = host_writes[host_aw_index].addr[7:4];
      s_axi_awqos = host_writes[host_aw_index].addr[11:8];
      {s_axi_awlock, s_axi_awprot, s_axi_awregion} = '0;
    end
    if (!host_w_valid && host_w_index < host_writes.size() && chance(60)) host_w_valid = 1'b1;
    s_axi_wvalid = host_w_valid;
    if (host_w_valid) begin
      s_axi_wdata = beat_data(host_writes[host_w_index].addr, host_w_beat);
      s_axi_wstrb = beat_strb(host_writes[host_w_index].addr, host_w_beat);
      s_axi_wlast = (host_w_beat == host_writes[host_w_index].len);
    end
    s_axi_bready = !host_b_hold && chance(ready_percent);

    // Scheduler model on the subordinate side
    vc_prt_aw_ready_t1 = chance(ready_percent);
    vc_prt_w_ready_t1 = chance(ready_percent);
    if (!vc_b_valid && !lan_all_down && (!vc_b_hold || vc_b_release != 0) && chance(50)) begin
      index = pick_complete(vc_writes);
      if (index >= 0) begin
        vc_b_valid = 1'b1;
        vc_b_index = index;
      end
    end
    vc_prt_b_valid_r6 = vc_b_valid;
    vc_prt_b_rec_r6   = '0;
    if (vc_b_valid) vc_prt_b_rec_r6.id = vc_writes[vc_b_index].id;

    // Scheduler model on the manager side
    if (mgr_wr_traffic_on && !lan_all_down && mgr_aw_todo.size() < 8 && chance(30)) begin
      mgr_aw_todo.push_back(random_write());
      mgr_w_todo.push_back(mgr_aw_todo[$]);
    end
    if (!mgr_aw_valid && mgr_aw_todo.size() != 0 && chance(60)) mgr_aw_valid = 1'b1;
    vc_prt_aw_valid_r6 = mgr_aw_valid;
    vc_prt_aw_rec_r6   = mgr_aw_valid ? write_aw(mgr_aw_todo[0]) : '0;
    if (!mgr_w_valid && mgr_w_todo.size() != 0 && chance(60)) mgr_w_valid = 1'b1;
    vc_prt_w_valid_r6 = mgr_w_valid;
    if (mgr_w_valid) vc_prt_w_rec_r6 = write_beat(mgr_w_todo[0], mgr_w_todo[0].beats);
    vc_prt_b_ready_t1 = chance(ready_percent);

    // Memory
    m_axi_awready = !mem_ar_hold && chance(ready_percent);
    m_axi_wready = chance(ready_percent);
    b_free = !mem_b_hold || mem_b_release != 0;
    if (!mem_b_valid && mem_b_todo.size() != 0 && b_free && chance(50)) begin
      index = $urandom % mem_b_todo.size();
      // Same-ID responses stay in order
      for (int i = 0; i < index; i++) begin
        if (mem_b_todo[i].id == mem_b_todo[index].id) begin
          index = i;
          break;
        end
      end
      mem_b_valid = 1'b1;
      mem_b_index = index;
    end
    m_axi_bvalid = mem_b_valid;
    if (mem_b_valid) begin
      m_axi_bid   = mem_b_todo[mem_b_index].id;
      m_axi_bresp = RESP_OKAY;
    end
  endtask

  //--------------------------------------------------------------------------
  // Register model
  //--------------------------------------------------------------------------

  logic [31:0] model_ctrl[14];
  logic [31:0] model_prs[32][9];
  logic [31:0] model_count[NUM_COUNTERS];
  logic [4:0] model_irq_status;
  bit model_was_up;
  int unsigned model_up_pulses;
  int unsigned model_down_pulses;
  int unsigned model_fatal_pulses;
  int unsigned seen_up_pulses;
  int unsigned seen_down_pulses;
  int unsigned seen_fatal_pulses;
  ura_link_state_e model_state;

  function automatic logic [31:0] ctrl_mask(input int unsigned word);
    case (word)
      1: return 32'h0000_013C;
      6: return 32'h0000_001F;
      7: return 32'h0000_FFFF;
      8: return 32'h0000_FFFF;
      9: return 32'h0000_FFFF;
      10: return 32'h0000_03FC;
      11: return 32'h0000_001F;
      12: return 32'h0000_00FF;
      13: return 32'h00FF_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  task automatic model_reset();
    foreach (model_ctrl[i]) model_ctrl[i] = '0;
    model_ctrl[1]  = 32'h0000_0130;
    model_ctrl[7]  = 32'h0000_1111;
    model_ctrl[8]  = 32'd4096;
    model_ctrl[9]  = 32'd1024;
    model_ctrl[10] = 32'd256;
    model_ctrl[11] = 32'd16;
    model_ctrl[12] = 32'd32;
    model_ctrl[13] = 32'h0010_0000;
    foreach (model_prs[i, j]) model_prs[i][j] = '0;
    foreach (model_count[i]) model_count[i] = '0;
    model_irq_status = '0;
    model_was_up = 1'b0;
    model_state = URA_LINK_DOWN;
  endtask

  // Expected read data and error of an address
  task automatic model_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    int unsigned word;
    word = int'(addr) / 4;
    data = '0;
    err  = 1'b0;
    if (addr >= REG_PRS) begin
      if ((addr % 64) / 4 <= 8) begin
        data = model_prs[(int'(addr)-int'(REG_PRS))/64][(addr%64)/4];
      end else begin
        err = 1'b1;
      end
    end else if (addr >= REG_COUNTERS && addr < 12'h120) begin
      data = model_count[word-16];
    end else if (word < 14) begin
      case (word)
        0: data = 32'h5552_4132;
        2:
        data = {
          22'd0,
          lan_csr_status.rx_reversed,
          lan_csr_status.fec_mode,
          lan_csr_status.rx_width,
          lan_csr_status.tx_width,
          1'b0,
          lan_csr_status.state
        };
        3: data = 32'(lan_csr_status.rx_good_lanes);
        4: data = 32'(lan_csr_status.rx_locked_lanes);
        5: data = 32'(model_irq_status);
        default: data = model_ctrl[word];
      endcase
    end else begin
      err = 1'b1;
    end
  endtask

  task automatic model_write(input logic [11:0] addr, input logic [31:0] wdata,
                             input logic [3:0] strb, output bit err);
    logic [31:0] old;
    logic [31:0] mask;
    logic [31:0] merged;
    int unsigned word;
    model_read(addr, old, err);
    if (err) begin
      return;
    end
    mask   = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    merged = (old & ~mask) | (wdata & mask);
    word   = int'(addr) / 4;
    if (addr >= REG_PRS) begin
      if (model_state != URA_LINK_DOWN) begin
        err = 1'b1;
      end else if ((addr % 64) == 0) begin
        if (merged[13:8] > 6'd58 || (merged[0] && merged[3:1] == 3'd7)) begin
          err = 1'b1;
        end else begin
          model_prs[(int'(addr)-int'(REG_PRS))/64][0] = merged & 32'h1FF7_3F1F;
        end
      end else begin
        model_prs[(int'(addr)-int'(REG_PRS))/64][(addr%64)/4] = merged & 32'h803F_01FF;
      end
    end else if (addr >= REG_COUNTERS) begin
      model_count[word-16] = '0;
    end else if (word == 10 && merged[9:2] == 8'd0) begin
      err = 1'b1;
    end else if (word == 5) begin
      model_irq_status = model_irq_status & ~(wdata[4:0] & mask[4:0]);
    end else if (word == 1) begin
      if (((wdata & mask) & 32'h3) == 32'h1) model_up_pulses++;
      if ((wdata & mask) & 32'h2) model_down_pulses++;
      model_ctrl[1] = merged & ctrl_mask(1);
      if (model_ctrl[1][3:2] == 2'd3) model_ctrl[1][3:2] = 2'd2;
    end else if (ctrl_mask(word) != 0) begin
      model_ctrl[word] = merged & ctrl_mask(word);
    end
  endtask

  // Pulse monitors
  always @(posedge clk) begin
    if (rst_n) begin
      if (csr_all_cfg.link_up_req) seen_up_pulses++;
      if (csr_all_cfg.link_down_req) seen_down_pulses++;
      if (prt_lan_fatal) seen_fatal_pulses++;
    end
  end

  //--------------------------------------------------------------------------
  // APB and firmware calls
  //--------------------------------------------------------------------------

  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = write ? strb : 4'b0000;
    apb_pprot = 3'($urandom);
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    check(apb_pready === 1'b1, "PREADY in the access phase");
    rdata = apb_prdata;
    err   = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_paddr = 12'($urandom);
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    bit expect_err;
    model_write(addr, wdata, strb, expect_err);
    apb_xfer(1'b1, addr, wdata, strb, rdata, err);
    check(err == expect_err, $sformatf("PSLVERR of write to 0x%03h", addr));
  endtask

  task automatic reg_read_check(input logic [11:0] addr);
    logic [31:0] rdata;
    logic [31:0] expect_data;
    bit err;
    bit expect_err;
    model_read(addr, expect_data, expect_err);
    apb_xfer(1'b0, addr, '0, '0, rdata, err);
    check(err == expect_err, $sformatf("PSLVERR of read of 0x%03h", addr));
    if (!expect_err) begin
      check(rdata == expect_data, $sformatf(
            "read 0x%03h: got %08h expected %08h", addr, rdata, expect_data));
    end
  endtask

  task automatic ura_link_up(input int unsigned lanes, input logic [1:0] spare_mask,
                             input ura_fec_e fec);
    logic [1:0] width;
    width = (lanes == 16) ? 2'd0 : (lanes == 8) ? 2'd1 : 2'd2;
    reg_write(REG_LINK_CTRL, {23'd0, fec, 2'b00, spare_mask, width, 2'b01});
  endtask

  task automatic ura_link_down();
    logic [31:0] value;
    bit err;
    apb_xfer(1'b0, REG_LINK_CTRL, '0, '0, value, err);
    reg_write(REG_LINK_CTRL, value | 32'h2);
  endtask

  task automatic ura_parse_slot(input int unsigned slot_type, input ura_chan_e chan,
                                input int unsigned len_base, input int unsigned len_offset,
                                input int unsigned len_width, input bit next_state);
    reg_write(REG_PRS + 12'(slot_type * 64), {
              3'd0,
              9'(len_offset),
              1'b0,
              3'(len_width),
              2'b00,
              6'(len_base),
              3'b000,
              next_state,
              chan,
              1'b1
              });
  endtask

  task automatic ura_parse_entry(input int unsigned slot_type, input int unsigned field,
                                 input int unsigned offset, input int unsigned width);
    reg_write(REG_PRS + 12'(slot_type * 64 + 4 + field * 4), {
              1'b1, 9'd0, 6'(width - 1), 7'd0, 9'(offset)});
  endtask

  //--------------------------------------------------------------------------
  // Link status and events
  //--------------------------------------------------------------------------

  task automatic set_state(input ura_link_state_e state);
    @(negedge clk);
    if (state == URA_LINK_ACTIVE && model_state != URA_LINK_ACTIVE) begin
      model_irq_status[2] = 1'b1;
      model_was_up = 1'b1;
    end
    model_state = state;
    lan_csr_status.state = state;
  endtask

  // The DOWN event alone, as the lanes unit gives it when the link goes DOWN
  // or a recovery restarts as a fresh start
  task automatic pulse_down_event();
    @(negedge clk);
    lan_csr_evt = '0;
    lan_csr_evt.down = 1'b1;
    if (model_was_up) model_irq_status[1] = 1'b1;
    model_was_up = 1'b0;
    @(negedge clk);
    lan_csr_evt = '0;
    repeat (3) @(negedge clk);
  endtask

  task automatic pulse_events(input int unsigned cycles);
    int unsigned protocol;
    repeat (cycles) begin
      @(negedge clk);
      lan_csr_evt = '0;
      itg_csr_evt = '0;
      rty_csr_evt = '0;
      prs_csr_evt = '0;
      vc_csr_evt  = '0;
      fmt_csr_evt = '0;
      if (chance(60)) begin
        rty_csr_evt = ura_rty_evt_t'($urandom);
        itg_csr_evt = ura_itg_evt_t'({$urandom, $urandom});
        lan_csr_evt = ura_lan_evt_t'({$urandom, $urandom});
        fmt_csr_evt = ura_fmt_evt_t'($urandom);
        if (chance(20)) prs_csr_evt = ura_prs_evt_t'($urandom);
        if (chance(20)) vc_csr_evt = ura_vc_evt_t'($urandom);
      end
      model_count[0] += 32'(rty_csr_evt.flit_sent);
      model_count[1] += 32'(rty_csr_evt.flit_rcvd);
      model_count[2] += 32'(itg_csr_evt.crc_err);
      model_count[3] += 32'(itg_csr_evt.uncorrectable);
      for (int w = 0; w < 3; w++) model_count[4+w] += 32'(itg_csr_evt.corrected[w]);
      model_count[7] += 32'(rty_csr_evt.nak_sent);
      model_count[8] += 32'(rty_csr_evt.nak_rcvd);
      model_count[9] += 32'(rty_csr_evt.replay);
      model_count[10] += 32'(rty_csr_evt.ack_timeout);
      model_count[11] += 32'(rty_csr_evt.seq_gap);
      model_count[12] += 32'(rty_csr_evt.dup_drop);
      model_count[13] += 32'(rty_csr_evt.fifo_drop);
      protocol = prs_csr_evt.bad_slot + prs_csr_evt.bad_length + vc_csr_evt.queue_overflow
          + vc_csr_evt.credit_overflow;
      model_count[14] += 32'(protocol);
      model_count[15] += 32'(lan_csr_evt.recovery);
      for (int w = 0; w < 16; w++) begin
        model_count[16+int'(lan_csr_status.rx_word_lane[w])] += 32'(itg_csr_evt.word_corrected[w]);
      end
      for (int l = 0; l < 18; l++) begin
        model_count[34+l] += 32'(lan_csr_evt.marker_err[l]);
      end
      if (protocol != 0) begin
        model_fatal_pulses++;
        model_irq_status[0] = 1'b1;
      end
      if (lan_csr_evt.recovery) model_irq_status[3] = 1'b1;
      if (lan_csr_evt.train_timeout) model_irq_status[4] = 1'b1;
      if (lan_csr_evt.down && model_was_up) model_irq_status[1] = 1'b1;
      if (lan_csr_evt.down) model_was_up = 1'b0;
    end
    @(negedge clk);
    lan_csr_evt = '0;
    itg_csr_evt = '0;
    rty_csr_evt = '0;
    prs_csr_evt = '0;
    vc_csr_evt  = '0;
    fmt_csr_evt = '0;
    repeat (3) @(negedge clk);
  endtask

  // Configuration and table outputs against the model
  task automatic check_outputs();
    check(csr_all_cfg.width_cap == ura_width_e'(model_ctrl[1][3:2]), "cfg width_cap");
    check(csr_all_cfg.spare_mask == model_ctrl[1][5:4], "cfg spare_mask");
    check(csr_all_cfg.fec_mode == ura_fec_e'(model_ctrl[1][8]), "cfg fec_mode");
    check(csr_all_cfg.vc_weight == model_ctrl[7][15:0], "cfg vc_weight");
    check(csr_all_cfg.ack_timeout == model_ctrl[8][15:0], "cfg ack_timeout");
    check(csr_all_cfg.nak_timeout == model_ctrl[9][15:0], "cfg nak_timeout");
    check(csr_all_cfg.marker_interval == model_ctrl[10][9:0], "cfg marker_interval");
    check(csr_all_cfg.credit_interval == model_ctrl[11][4:0], "cfg credit_interval");
    check(csr_all_cfg.marker_err_limit == model_ctrl[12][7:0], "cfg marker_err_limit");
    check(csr_all_cfg.train_timeout == model_ctrl[13][23:0], "cfg train_timeout");
    for (int e = 0; e < 32; e++) begin
      check(csr_prs_table[e].valid == model_prs[e][0][0], "table valid");
      check(csr_prs_table[e].chan == ura_chan_e'(model_prs[e][0][3:1]), "table chan");
      check(csr_prs_table[e].next_state == model_prs[e][0][4], "table next_state");
      check(csr_prs_table[e].len_base == model_prs[e][0][13:8], "table len_base");
      check(csr_prs_table[e].len_width == model_prs[e][0][18:16], "table len_width");
      check(csr_prs_table[e].len_offset == model_prs[e][0][28:20], "table len_offset");
      for (int f = 0; f < 8; f++) begin
        check(csr_prs_table[e].field[f].offset == model_prs[e][f+1][8:0], "field offset");
        check(csr_prs_table[e].field[f].width_m1 == model_prs[e][f+1][21:16], "field width");
        check(csr_prs_table[e].field[f].en == model_prs[e][f+1][31], "field en");
      end
    end
    check(irq == |(model_irq_status & model_ctrl[6][4:0]), "irq level");
    check(seen_up_pulses == model_up_pulses, "link_up_req pulses");
    check(seen_down_pulses == model_down_pulses, "link_down_req pulses");
    check(seen_fatal_pulses == model_fatal_pulses, "prt_lan_fatal pulses");
  endtask

  function automatic logic [11:0] random_addr();
    case ($urandom % 6)
      0: return 12'(($urandom % 16) * 4);
      1: return 12'h040 + 12'(($urandom % 56) * 4);
      2, 3: return REG_PRS + 12'(($urandom % 32) * 64 + ($urandom % 16) * 4);
      4: return 12'(($urandom % 1024) * 4);
      default: return 12'h004 + 12'(($urandom % 2) * 4);
    endcase
  endfunction

  //--------------------------------------------------------------------------
  // Test sequences
  //--------------------------------------------------------------------------

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    lan_all_down = 1'b1;
    repeat (cycles) begin
      @(negedge clk);
      #2;
      check(
          !s_axi_arready && !m_axi_rready && !apb_pready && !prt_vc_r_ready_r6 &&
            !prt_vc_ar_ready_r6 && !s_axi_awready && !s_axi_wready && !m_axi_bready &&
            !s_axis_tready && !msg_in_ready,
          "a ready is high in reset");
      check(
          !s_axi_rvalid && !m_axi_arvalid && !prt_vc_ar_valid_t1 && !prt_vc_r_valid_t1 &&
            !s_axi_bvalid && !m_axi_awvalid && !m_axi_wvalid && !prt_vc_aw_valid_t1 &&
            !prt_vc_w_valid_t1 && !prt_vc_b_valid_t1 && !prt_vc_aw_ready_r6 &&
            !prt_vc_w_ready_r6 && !prt_vc_b_ready_r6 && !m_axis_tvalid && !msg_out_valid &&
            !prt_vc_strm_valid_t1 && !prt_vc_msg_valid_t1 && !prt_vc_strm_ready_r6 &&
            !prt_vc_msg_ready_r6,
          "a valid is high in reset");
    end
    model_reset();
    seen_up_pulses = 0;
    seen_down_pulses = 0;
    seen_fatal_pulses = 0;
    model_up_pulses = 0;
    model_down_pulses = 0;
    model_fatal_pulses = 0;
    lan_csr_status.state = URA_LINK_DOWN;
  endtask

  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
    agents_out_of_reset();
  endtask

  task automatic wait_quiet(input string what);
    int unsigned cycles;
    cycles = 0;
    while (host_outstanding != 0 || vc_owed.size() != 0 || mem_bursts.size() != 0 ||
           vc_expect_r.size() != 0 || host_ar_valid || mgr_ar_valid || s_axi_rvalid ||
           mem_expect_ar.size() != 0 || host_wr_outstanding != 0 ||
           host_aw_index < host_writes.size() || host_w_index < host_writes.size() ||
           vc_writes.size() != 0 || mgr_aw_todo.size() != 0 || mgr_w_todo.size() != 0 ||
           mem_writes.size() != 0 || mem_b_todo.size() != 0 || vc_expect_b.size() != 0 ||
           mem_w_burst != 0 || s_axi_bvalid || m_axi_wvalid) begin
      @(negedge clk);
      cycles++;
      if (cycles > TIMEOUT_CYCLES) begin
        fail($sformatf(
             "%s: traffic did not drain (reads %0d/%0d/%0d, writes %0d/%0d/%0d/%0d)",
             what,
             host_outstanding,
             vc_owed.size(),
             mem_bursts.size(),
             host_wr_outstanding,
             vc_writes.size(),
             mem_writes.size(),
             mem_b_todo.size()
             ));
      end
    end
    checks++;
  endtask

  task automatic test_register_reset_values();
    for (int a = 0; a < 12'h120; a += 4) reg_read_check(12'(a));
    for (int i = 0; i < 40; i++)
      reg_read_check(REG_PRS + 12'(($urandom % 32) * 64 + ($urandom % 16) * 4));
    reg_read_check(12'h7FC);
    check_outputs();
  endtask

  // Word to lane map as the lanes unit makes it: W distinct physical lanes, word w on lane w mod W
  task automatic random_word_lanes();
    int unsigned lanes[$];
    int unsigned width;
    for (int l = 0; l < 18; l++) lanes.push_back(l);
    lanes.shuffle();
    width = 16 >> ($urandom % 3);
    for (int w = 0; w < 16; w++) lan_csr_status.rx_word_lane[w] = 5'(lanes[w%width]);
  endtask

  task automatic test_register_random(input int unsigned operations);
    logic [11:0] addr;
    logic [ 3:0] strb;
    for (int i = 0; i < operations; i++) begin
      case ($urandom % 8)
        0: pulse_events(1 + $urandom % 6);
        1: begin
          // Status inputs change only between accesses
          @(negedge clk);
          lan_csr_status.rx_good_lanes = 18'($urandom);
          lan_csr_status.rx_locked_lanes = 18'($urandom);
          lan_csr_status.tx_width = ura_width_e'($urandom % 3);
          lan_csr_status.rx_width = ura_width_e'($urandom % 3);
          lan_csr_status.fec_mode = ura_fec_e'($urandom % 2);
          lan_csr_status.rx_reversed = 1'($urandom);
          random_word_lanes();
          set_state(chance(50) ? URA_LINK_DOWN : ura_link_state_e'($urandom % 6));
          @(negedge clk);
        end
        2, 3, 4: begin
          addr = random_addr();
          strb = chance(70) ? 4'hF : 4'($urandom);
          reg_write(addr, chance(20) ? (32'($urandom % 80) << 8) : $urandom, strb);
        end
        default: reg_read_check(random_addr());
      endcase
      if (i % 16 == 0) begin
        repeat (2) @(negedge clk);
        check_outputs();
      end
    end
    repeat (2) @(negedge clk);
    check_outputs();
  endtask

  task automatic test_firmware_calls();
    set_state(URA_LINK_DOWN);
    ura_parse_slot(int'(URA_SLOT_W_PART), URA_CHAN_W, 19, 0, 0, 1'b0);
    ura_parse_entry(4, 2, 96, 40);
    ura_parse_entry(4, 0, 24, 64);
    ura_link_up(16, 2'b11, URA_FEC_SSC3);
    ura_link_up(8, 2'b01, URA_FEC_NONE);
    repeat (2) @(negedge clk);
    check_outputs();
    check(
        csr_prs_table[4].valid && csr_prs_table[4].chan == URA_CHAN_W &&
          csr_prs_table[4].len_base == 6'd19,
        "ura_parse_slot entry");
    check(
        csr_prs_table[4].field[2].en && csr_prs_table[4].field[2].offset == 9'd96 &&
          csr_prs_table[4].field[2].width_m1 == 6'd39,
        "ura_parse_entry field");
    check(csr_all_cfg.width_cap == URA_WIDTH_8 && csr_all_cfg.fec_mode == URA_FEC_NONE,
          "ura_link_up configuration");
    // Table writes are refused unless the link is down
    set_state(URA_LINK_TRAIN);
    ura_parse_entry(5, 1, 8, 8);
    set_state(URA_LINK_ACTIVE);
    ura_parse_slot(6, URA_CHAN_B, 2, 0, 0, 1'b0);
    ura_link_down();
    set_state(URA_LINK_DOWN);
    ura_parse_slot(7, URA_CHAN_STRM, 59, 0, 0, 1'b0);
    ura_parse_slot(7, URA_CHAN_STRM, 58, 0, 0, 1'b0);
    repeat (2) @(negedge clk);
    check_outputs();
  endtask

  task automatic run_traffic(input int unsigned cycles, input bit with_down);
    int unsigned remaining;
    sub_traffic_on = 1'b1;
    mgr_traffic_on = 1'b1;
    wr_traffic_on = 1'b1;
    mgr_wr_traffic_on = 1'b1;
    remaining = cycles;
    while (remaining > 0) begin
      @(negedge clk);
      remaining--;
      if (with_down && chance(1)) begin
        lan_all_down = 1'b1;
        repeat (1 + $urandom % 40) @(negedge clk);
        lan_all_down = 1'b0;
      end
    end
    sub_traffic_on = 1'b0;
    mgr_traffic_on = 1'b0;
    wr_traffic_on = 1'b0;
    mgr_wr_traffic_on = 1'b0;
    wait_quiet(with_down ? "traffic with link-down" : "traffic");
  endtask

  // Fill all 32 read slots and check the 33rd waits until a read completes
  task automatic test_outstanding_bound();
    int unsigned issued_before;
    vc_r_hold = 1'b1;
    vc_r_release = 0;
    ready_percent = 100;
    sub_len_max = 0;
    sub_traffic_on = 1'b1;
    repeat (400) @(negedge clk);
    check(host_outstanding == URA_AXI_OUTSTANDING, $sformatf(
          "outstanding reads at the bound: %0d", host_outstanding));
    check(host_ar_valid && !s_axi_arready, "33rd read is held");

    // Each completed read lets exactly one more in
    for (int released = 1; released <= 3; released++) begin
      issued_before = host_issued;
      vc_r_release  = released;
      repeat (100) @(negedge clk);
      check(vc_r_release == 0 && host_issued == issued_before + released, $sformatf(
            "reads taken after %0d completions: %0d", released, host_issued - issued_before));
      check(host_outstanding == URA_AXI_OUTSTANDING && host_ar_valid && !s_axi_arready,
            "read bound after completions");
    end
    sub_traffic_on = 1'b0;
    vc_r_hold = 1'b0;
    wait_quiet("outstanding bound");
    ready_percent = 70;
  endtask

  // Fill all 32 write slots and check the 33rd waits until a write completes
  task automatic test_write_bound();
    int unsigned issued_before;
    vc_b_hold = 1'b1;
    vc_b_release = 0;
    ready_percent = 100;
    wr_len_max = 0;
    wr_traffic_on = 1'b1;
    repeat (400) @(negedge clk);
    check(host_wr_outstanding == URA_AXI_OUTSTANDING, $sformatf(
          "outstanding writes at the bound: %0d", host_wr_outstanding));
    check(s_axi_awvalid && !s_axi_awready, "33rd write is held");

    // Each completed write lets exactly one more in
    for (int released = 1; released <= 3; released++) begin
      issued_before = host_wr_issued;
      vc_b_release  = released;
      repeat (100) @(negedge clk);
      check(vc_b_release == 0 && host_wr_issued == issued_before + released, $sformatf(
            "writes taken after %0d completions: %0d", released, host_wr_issued - issued_before));
      check(host_wr_outstanding == URA_AXI_OUTSTANDING && s_axi_awvalid && !s_axi_awready,
            "write bound after completions");
    end
    wr_traffic_on = 1'b0;
    vc_b_hold = 1'b0;
    wait_quiet("write bound");
    ready_percent = 70;
    wr_len_max = 7;
  endtask

  // Manager reads toward memory, which takes every AR and holds back the R beats
  task automatic test_mgr_read_bound();
    int unsigned waited;
    mem_r_hold = 1'b1;
    mem_r_release = 0;
    ready_percent = 100;
    mgr_len_max = 3;
    mgr_traffic_on = 1'b1;
    repeat (300) @(negedge clk);
    check(mem_bursts.size() == URA_AXI_OUTSTANDING, $sformatf(
          "manager reads at the bound: %0d", mem_bursts.size()));
    check(mgr_ar_valid && !prt_vc_ar_ready_r6 && !m_axi_arvalid, "33rd manager read is held");

    // With ARREADY low, the read let in by one completion waits in the output
    // register and still counts, so the one after it is refused
    mem_ar_hold = 1'b1;
    mem_r_release = 1;
    waited = 0;
    while (!m_axi_arvalid && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(m_axi_arvalid && mem_r_release == 0, "read after one completion reaches ARVALID");
    repeat (30) @(negedge clk);
    check(mem_bursts.size() == URA_AXI_OUTSTANDING - 1 && mem_expect_ar.size() == 1, $sformatf(
          "manager reads with one on ARVALID: %0d issued, %0d waiting",
          mem_bursts.size(),
          mem_expect_ar.size()
          ));
    check(mgr_ar_valid && !prt_vc_ar_ready_r6, "manager read behind ARVALID is held");
    mem_ar_hold = 1'b0;
    repeat (30) @(negedge clk);
    check(mem_bursts.size() == URA_AXI_OUTSTANDING && mem_expect_ar.size() == 0 && !m_axi_arvalid,
          "manager read bound after ARVALID is taken");

    // A few completions with ARREADY high refill exactly to the bound
    for (int released = 2; released <= 4; released++) begin
      mem_r_release = released;
      repeat (100) @(negedge clk);
      check(mem_r_release == 0 && mem_bursts.size() == URA_AXI_OUTSTANDING && !m_axi_arvalid,
            $sformatf("manager reads after %0d completions: %0d", released, mem_bursts.size()));
    end
    mgr_traffic_on = 1'b0;
    mem_r_hold = 1'b0;
    wait_quiet("manager read bound");
    ready_percent = 70;
    mgr_len_max   = 7;
  endtask

  // Writes taken by memory and not yet answered
  function automatic int unsigned mem_writes_open();
    return mem_writes.size() + mem_b_todo.size();
  endfunction

  // Manager writes toward memory, which takes every AW and W and holds back the B responses
  task automatic test_mgr_write_bound();
    int unsigned waited;
    mem_b_hold = 1'b1;
    mem_b_release = 0;
    ready_percent = 100;
    wr_len_max = 3;
    mgr_wr_traffic_on = 1'b1;
    repeat (400) @(negedge clk);
    check(mem_writes_open() == URA_AXI_OUTSTANDING, $sformatf(
          "manager writes at the bound: %0d", mem_writes_open()));
    check(mgr_aw_valid && !prt_vc_aw_ready_r6 && !m_axi_awvalid, "33rd manager write is held");

    // The address hold also lowers AWREADY, so the write let in waits on AWVALID
    mem_ar_hold = 1'b1;
    mem_b_release = 1;
    waited = 0;
    while (!m_axi_awvalid && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(m_axi_awvalid && mem_b_release == 0, "write after one completion reaches AWVALID");
    repeat (30) @(negedge clk);
    check(mem_writes_open() == URA_AXI_OUTSTANDING - 1 && mem_expect_aw.size() == 1, $sformatf(
          "manager writes with one on AWVALID: %0d issued, %0d waiting",
          mem_writes_open(),
          mem_expect_aw.size()
          ));
    check(mgr_aw_valid && !prt_vc_aw_ready_r6, "manager write behind AWVALID is held");
    mem_ar_hold = 1'b0;
    repeat (30) @(negedge clk);
    check(mem_writes_open() == URA_AXI_OUTSTANDING && mem_expect_aw.size() == 0 && !m_axi_awvalid,
          "manager write bound after AWVALID is taken");

    for (int released = 2; released <= 4; released++) begin
      mem_b_release = released;
      repeat (100) @(negedge clk);
      check(mem_b_release == 0 && mem_writes_open() == URA_AXI_OUTSTANDING && !m_axi_awvalid,
            $sformatf("manager writes after %0d completions: %0d", released, mem_writes_open()));
    end
    mgr_wr_traffic_on = 1'b0;
    mem_b_hold = 1'b0;
    wait_quiet("manager write bound");
    ready_percent = 70;
    wr_len_max = 7;
  endtask

  // Link goes down with writes outstanding, some with W beats still to come
  task automatic test_down_with_writes_outstanding();
    int unsigned slverr_before;
    int unsigned null_before;
    vc_b_hold = 1'b1;
    wr_len_max = 15;
    wr_traffic_on = 1'b1;
    mgr_wr_traffic_on = 1'b1;
    repeat (300) @(negedge clk);
    check(host_wr_outstanding > 8, "writes outstanding before link-down");
    slverr_before = host_b_slverr;
    null_before   = mem_null_beats;
    mem_ar_hold   = 1'b1;
    repeat (20) @(negedge clk);
    lan_all_down = 1'b1;
    repeat (5 + $urandom % 50) @(negedge clk);
    mem_ar_hold = 1'b0;
    repeat (200) @(negedge clk);
    wr_traffic_on = 1'b0;
    mgr_wr_traffic_on = 1'b0;
    wait_quiet("write SLVERR completion");
    check(host_b_slverr > slverr_before, "SLVERR responses seen");
    check(mem_null_beats > null_before, "null-strobe beats seen");
    @(negedge clk);
    lan_all_down = 1'b0;
    vc_b_hold = 1'b0;
    wr_len_max = 7;
  endtask

  // One write waits for its response while 40 later writes of other IDs
  // complete, more than the table holds, then the link goes down
  task automatic test_down_with_old_write_held();
    write_t write;
    int unsigned slverr_before;
    int unsigned waited;
    slverr_before = host_b_slverr;
    vc_b_held_id = 0;
    for (int i = 0; i <= 40; i++) begin
      write = random_write();
      write.id = (i == 0) ? 8'd0 : 8'(1 + i % (IDS_USED - 1));
      write.len = 0;
      host_writes.push_back(write);
    end
    waited = 0;
    while (host_w_index < host_writes.size() || host_wr_outstanding != 1) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) fail("later writes behind a held response did not complete");
    end
    check(vc_writes.size() == 1 && vc_writes[0].id == 0, "held write at the scheduler");

    // The held write and writes taken while down all get SLVERR
    lan_all_down = 1'b1;
    for (int i = 0; i < 4; i++) begin
      write = random_write();
      write.id = 8'(i);
      host_writes.push_back(write);
    end
    wait_quiet("held write after link-down");
    check(host_b_slverr == slverr_before + 5, $sformatf(
          "SLVERR responses after a held write: %0d", host_b_slverr - slverr_before));

    // Scheduler responses flow again once the link is back
    @(negedge clk);
    lan_all_down = 1'b0;
    vc_b_held_id = -1;
    for (int i = 0; i < 8; i++) host_writes.push_back(random_write());
    wait_quiet("writes after a held write");
    check(host_b_slverr == slverr_before + 5, "OKAY responses after the link is back");
  endtask

  // RREADY and BREADY are held low with two scheduler records in each output
  // register when the link goes down. The record on RVALID or BVALID leaves as
  // it is, the one behind it as SLVERR (an R beat with zero data), and every
  // other beat or response still owed is SLVERR.
  task automatic test_down_with_responses_waiting();
    ura_addr_rec_t read;
    write_t write;
    ura_r_rec_t first_r;
    ura_r_rec_t second_r;
    ura_b_rec_t first_b;
    ura_b_rec_t second_b;
    int unsigned beats_owed;
    int unsigned reads_owed;
    int unsigned lasts;
    int unsigned complete;
    int unsigned slverr_before;
    int unsigned b_slverr_before;
    int unsigned issued_before;
    int unsigned wr_issued_before;
    int unsigned waited;

    // Three reads and four writes reach the scheduler, which answers none yet
    ready_percent = 100;
    vc_r_hold = 1'b1;
    vc_r_release = 0;
    vc_b_hold = 1'b1;
    vc_b_release = 0;
    for (int i = 0; i < 4; i++) begin
      write = random_write();
      write.id = 8'(i);
      write.len = i % 2;
      host_writes.push_back(write);
    end
    for (int i = 0; i < 3; i++) begin
      read = random_ar(0);
      read.attr.id = 8'(i);
      read.attr.burst = 2'd1;
      read.attr.len = 8'(i + 1);
      waited = 0;
      while (host_ar_valid && waited < 100) begin
        @(negedge clk);
        waited++;
      end
      host_ar = read;
      host_ar_valid = 1'b1;
    end
    waited = 0;
    complete = 0;
    while ((vc_owed.size() != 3 || complete != 4) && waited < 200) begin
      @(negedge clk);
      waited++;
      complete = 0;
      foreach (vc_writes[i]) complete += int'(vc_writes[i].beats > vc_writes[i].len);
    end
    check(vc_owed.size() == 3 && complete == 4, "reads and writes waiting at the scheduler");

    // The host stops taking responses and the scheduler fills both registers
    host_r_hold = 1'b1;
    host_b_hold = 1'b1;
    vc_r_log.delete();
    host_r_log.delete();
    vc_b_log.delete();
    host_b_log.delete();
    log_on = 1'b1;
    vc_r_hold = 1'b0;
    vc_b_hold = 1'b0;
    waited = 0;
    while ((vc_r_log.size() < 2 || vc_b_log.size() < 2) && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    repeat (5) @(negedge clk);
    check(vc_r_log.size() == 2 && s_axi_rvalid && !prt_vc_r_ready_r6, $sformatf(
          "R output register full, %0d beats taken", vc_r_log.size()));
    check(vc_b_log.size() == 2 && s_axi_bvalid && !prt_vc_b_ready_r6, $sformatf(
          "B output register full, %0d responses taken", vc_b_log.size()));
    first_r = vc_r_log[0];
    first_b = vc_b_log[0];
    second_r = vc_r_log[1];
    second_r.resp = RESP_SLVERR;
    second_r.data = '0;
    second_b = vc_b_log[1];
    second_b.resp = RESP_SLVERR;
    beats_owed = 0;
    foreach (host_pending[i, j]) beats_owed += host_pending[i][j].len + 1 - host_pending[i][j].beat;
    reads_owed = host_outstanding;
    slverr_before = slverr_beats;
    b_slverr_before = host_b_slverr;

    // Link down, the records on the outputs stay as they are
    @(negedge clk);
    lan_all_down = 1'b1;
    repeat (3) @(negedge clk);
    check(s_axi_rvalid && ura_r_rec_t'({s_axi_rlast, s_axi_rresp, s_axi_rid, s_axi_rdata})
          == first_r, "beat on RVALID changed at the link-down");
    check(s_axi_bvalid && ura_b_rec_t'({s_axi_bresp, s_axi_bid}) == first_b,
          "response on BVALID changed at the link-down");
    host_r_hold = 1'b0;
    host_b_hold = 1'b0;
    wait_quiet("responses waiting at a link-down");
    log_on = 1'b0;

    check(host_r_log.size() == beats_owed, $sformatf(
          "R beats after the link-down: %0d, expected %0d", host_r_log.size(), beats_owed));
    check(host_r_log[0] == first_r, "beat on RVALID at the link-down");
    check(host_r_log[1] == second_r, $sformatf(
          "beat behind RVALID at the link-down: resp %0d id %0d last %0d",
          host_r_log[1].resp,
          host_r_log[1].id,
          host_r_log[1].last
          ));
    lasts = 0;
    foreach (host_r_log[i]) begin
      lasts += int'(host_r_log[i].last);
      if (i > 0) begin
        check(host_r_log[i].resp == RESP_SLVERR && host_r_log[i].data == '0,
              "beat after the link-down");
      end
    end
    check(lasts == reads_owed && slverr_beats - slverr_before == beats_owed - 1,
          "reads finished after the link-down");
    check(host_b_log.size() == 4, $sformatf(
          "B responses after the link-down: %0d", host_b_log.size()));
    check(host_b_log[0] == first_b, "response on BVALID at the link-down");
    check(host_b_log[1] == second_b, $sformatf(
          "response behind BVALID at the link-down: resp %0d id %0d",
          host_b_log[1].resp,
          host_b_log[1].id
          ));
    check(host_b_log[2].resp == RESP_SLVERR && host_b_log[3].resp == RESP_SLVERR
          && host_b_slverr - b_slverr_before == 3, "responses after the link-down");

    // Link back, reads and writes complete with OKAY
    @(negedge clk);
    lan_all_down = 1'b0;
    ready_percent = 70;
    slverr_before = slverr_beats;
    b_slverr_before = host_b_slverr;
    issued_before = host_issued;
    wr_issued_before = host_wr_issued;
    sub_traffic_on = 1'b1;
    wr_traffic_on = 1'b1;
    repeat (150) @(negedge clk);
    sub_traffic_on = 1'b0;
    wr_traffic_on = 1'b0;
    wait_quiet("traffic after responses waited at a link-down");
    check(host_issued > issued_before && host_wr_issued > wr_issued_before
          && slverr_beats == slverr_before && host_b_slverr == b_slverr_before,
          "reads and writes after the link is back");
  endtask

  // Link goes down with every read slot in use and the scheduler silent
  task automatic test_down_with_reads_outstanding();
    int unsigned slverr_before;
    vc_r_hold = 1'b1;
    sub_len_max = 15;
    sub_traffic_on = 1'b1;
    repeat (300) @(negedge clk);
    sub_traffic_on = 1'b0;
    repeat (5) @(negedge clk);
    check(host_outstanding > 8, "reads outstanding slverr_before link-down");
    slverr_before = slverr_beats;
    @(negedge clk);
    lan_all_down = 1'b1;
    wait_quiet("SLVERR completion");
    check(slverr_beats > slverr_before, "SLVERR beats seen");
    // Reads taken while the link stays down are answered the same way
    sub_traffic_on = 1'b1;
    repeat (200) @(negedge clk);
    sub_traffic_on = 1'b0;
    wait_quiet("reads while down");
    @(negedge clk);
    lan_all_down = 1'b0;
    vc_r_hold = 1'b0;
    sub_len_max = 7;
  endtask

  // A counter write loses the event of its own access cycle and keeps the one before
  task automatic test_counter_clear_race();
    int unsigned rty_counters[9] = '{0, 1, 7, 8, 9, 10, 11, 12, 13};
    int unsigned cleared;
    for (int round = 0; round < 8; round++) begin
      cleared = rty_counters[$urandom%9];
      @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b1;
      apb_paddr = 12'h040 + 12'(cleared * 4);
      apb_pwdata = $urandom;
      apb_pstrb = 4'($urandom);
      rty_csr_evt = '1;
      @(negedge clk);
      apb_penable = 1'b1;
      rty_csr_evt = '1;
      #1;
      check(!apb_pslverr, "counter clear accepted");
      @(negedge clk);
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      rty_csr_evt = '0;
      foreach (rty_counters[i]) model_count[rty_counters[i]] += 2;
      model_count[cleared] = 1;
      repeat (3) @(negedge clk);
      foreach (rty_counters[i]) reg_read_check(12'h040 + 12'(rty_counters[i] * 4));
    end
  endtask

  // Interrupt status is set by events and cleared by writing ones
  task automatic test_irq();
    for (int round = 0; round < 20; round++) begin
      reg_write(REG_IRQ_ENABLE, $urandom);
      pulse_events(1 + $urandom % 4);
      if (chance(50)) begin
        set_state(chance(50) ? URA_LINK_ACTIVE : URA_LINK_RECOVERY);
        if (chance(70)) begin
          set_state(URA_LINK_DOWN);
          pulse_down_event();
        end else begin
          set_state(URA_LINK_TRAIN);
        end
      end
      repeat (2) @(negedge clk);
      reg_read_check(REG_IRQ_STATUS);
      check_outputs();
      reg_write(REG_IRQ_STATUS, $urandom, chance(80) ? 4'hF : 4'($urandom));
      reg_read_check(REG_IRQ_STATUS);
      check_outputs();
    end
    reg_write(REG_IRQ_STATUS, '1);
    reg_read_check(REG_IRQ_STATUS);
    check(!irq, "irq low after every status bit is cleared");
    set_state(URA_LINK_DOWN);
  endtask

  // LINK_DOWN follows the DOWN event of a link that reached ACTIVE: a restart
  // in a recovery sets it, a failed bring-up does not
  task automatic test_link_down_irq();
    reg_write(REG_IRQ_STATUS, '1);
    set_state(URA_LINK_TRAIN);
    set_state(URA_LINK_DOWN);
    pulse_down_event();
    reg_read_check(REG_IRQ_STATUS);
    check(!model_irq_status[1], "no LINK_DOWN after a failed bring-up");
    set_state(URA_LINK_TRAIN);
    set_state(URA_LINK_CONFIG);
    set_state(URA_LINK_ACTIVE);
    set_state(URA_LINK_RECOVERY);
    set_state(URA_LINK_CONFIG);
    pulse_down_event();
    reg_read_check(REG_IRQ_STATUS);
    check(model_irq_status[1], "LINK_DOWN after a fresh-start restart in a recovery");
    reg_write(REG_IRQ_STATUS, '1);
    pulse_down_event();
    reg_read_check(REG_IRQ_STATUS);
    set_state(URA_LINK_ACTIVE);
    set_state(URA_LINK_RECOVERY);
    set_state(URA_LINK_DESKEW);
    set_state(URA_LINK_DOWN);
    pulse_down_event();
    reg_read_check(REG_IRQ_STATUS);
    check(model_irq_status[1], "LINK_DOWN after DOWN from DESKEW in a recovery");
    reg_write(REG_IRQ_STATUS, '1);
    reg_read_check(REG_IRQ_STATUS);
    check_outputs();
  endtask

  // MARKER_INTERVAL below four and a valid parser entry of channel 7 are refused
  task automatic test_refused_writes();
    set_state(URA_LINK_DOWN);
    for (int value = 0; value < 8; value++) reg_write(REG_MARKER_INTERVAL, 32'(value));
    reg_write(REG_MARKER_INTERVAL, 32'h0000_0300, 4'b0010);
    reg_write(REG_MARKER_INTERVAL, 32'h0000_0000, 4'b0010);
    reg_write(REG_MARKER_INTERVAL, 32'd256);
    reg_read_check(REG_MARKER_INTERVAL);
    for (int chan = 0; chan < 8; chan++) begin
      reg_write(REG_PRS + 12'(3 * 64), {19'd0, 6'd20, 3'd0, 3'(chan), 1'b1});
      reg_write(REG_PRS + 12'(3 * 64), {19'd0, 6'd20, 3'd0, 3'(chan), 1'b0});
      reg_read_check(REG_PRS + 12'(3 * 64));
    end
    reg_write(REG_PRS + 12'(3 * 64), 32'h0000_0001, 4'b0001);
    reg_write(REG_PRS + 12'(3 * 64), 32'h0000_0000);
    check_outputs();
  endtask

  // An AR and an AW waiting across a link-down are issued later and their responses dropped
  task automatic test_ar_held_across_down();
    int unsigned dropped_before;
    int unsigned waited;
    dropped_before = mgr_dropped + mem_b_dropped;
    mem_ar_hold = 1'b1;
    mgr_traffic_on = 1'b1;
    mgr_wr_traffic_on = 1'b1;
    waited = 0;
    while (!(m_axi_arvalid && m_axi_awvalid) && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    mgr_traffic_on = 1'b0;
    mgr_wr_traffic_on = 1'b0;
    check(m_axi_arvalid && m_axi_awvalid, "AR and AW on the bus before link-down");
    lan_all_down = 1'b1;
    repeat (1 + $urandom % 3) @(negedge clk);
    lan_all_down = 1'b0;
    repeat (1 + $urandom % 5) @(negedge clk);
    mem_ar_hold = 1'b0;
    wait_quiet("AR held across link-down");
    check(mgr_dropped + mem_b_dropped > dropped_before + 1,
          "responses of the held AR and AW dropped");
  endtask

  // Messages both ways with link-downs, every loss counted in MSG_DROPS
  task automatic test_messages(input int unsigned cycles);
    int unsigned waited;
    longint unsigned lost;
    reg_write(REG_COUNTERS + 12'(55 * 4), '0);
    msg_traffic_on = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (chance(1)) begin
        lan_all_down = 1'b1;
        repeat (1 + $urandom % 20) @(negedge clk);
        lan_all_down = 1'b0;
      end
    end
    msg_traffic_on = 1'b0;
    waited = 0;
    while ((msg_in_valid || prt_vc_msg_valid_t1 || vc_prt_msg_valid_r6 || msg_out_valid)
           && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    check(waited < 200, "message traffic did not drain");
    lost = (msg_in_taken - msg_vc_taken) + (msg_rx_sent - msg_out_taken);
    check(msg_vc_taken > cycles / 4 && msg_out_taken > cycles / 4, $sformatf(
          "too few messages: %0d out, %0d in", msg_vc_taken, msg_out_taken));
    check(lost > 0, "no message was lost at a link-down");
    model_count[55] = 32'(lost);
    reg_read_check(REG_COUNTERS + 12'(55 * 4));
    $display("messages %0d and %0d delivered, %0d dropped", msg_vc_taken, msg_out_taken, lost);
  endtask

  // Reset in mid-traffic, then a transfer in the first cycle after release
  task automatic test_reset_mid_traffic();
    logic [31:0] rdata;
    bit err;
    ura_addr_rec_t first_ar;
    int unsigned waited;
    sub_traffic_on = 1'b1;
    mgr_traffic_on = 1'b1;
    wr_traffic_on = 1'b1;
    mgr_wr_traffic_on = 1'b1;
    repeat (100 + $urandom % 100) @(negedge clk);
    sub_traffic_on = 1'b0;
    mgr_traffic_on = 1'b0;
    wr_traffic_on = 1'b0;
    mgr_wr_traffic_on = 1'b0;
    apply_reset(3 + $urandom % 4);
    check_outputs();
    // AR and APB setup in the first cycle out of reset
    first_ar = random_ar(3);
    @(negedge clk);
    rst_n = 1'b1;
    lan_all_down = 1'b0;
    agents_out_of_reset();
    host_ar = first_ar;
    host_ar_valid = 1'b1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = REG_ID;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    rdata = apb_prdata;
    err   = apb_pslverr;
    check(apb_pready && !err && rdata == 32'h5552_4132, "APB read in the first cycle after reset");
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    waited = 0;
    while (host_ar_valid && waited < 10) begin
      @(negedge clk);
      waited++;
    end
    check(!host_ar_valid, "AR offered in the first cycle after reset is taken");
    wait_quiet("first read after reset");
    check_outputs();
  endtask

  //--------------------------------------------------------------------------
  // Main
  //--------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    agents_on = 1'b0;
    ready_percent = 70;
    sub_len_max = 7;
    vc_r_hold = 1'b0;
    host_r_hold = 1'b0;
    host_b_hold = 1'b0;
    log_on = 1'b0;
    mem_ar_hold = 1'b0;
    mem_r_hold = 1'b0;
    mem_b_hold = 1'b0;
    vc_r_release = 0;
    vc_b_release = 0;
    mem_r_release = 0;
    mem_b_release = 0;
    mgr_len_max = 7;
    wr_traffic_on = 1'b0;
    mgr_wr_traffic_on = 1'b0;
    vc_b_hold = 1'b0;
    vc_b_held_id = -1;
    wr_len_max = 7;
    host_wr_issued = 0;
    host_b_slverr = 0;
    mem_null_beats = 0;
    mem_b_dropped = 0;
    mgr_b_delivered = 0;
    sub_traffic_on = 1'b0;
    mgr_traffic_on = 1'b0;
    slverr_beats = 0;
    host_issued = 0;
    mgr_delivered = 0;
    mgr_dropped = 0;

    // Idle inputs. Reset falls after time zero so that it is an edge.
    rst_n = 1'b1;
    {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awlock} = '0;
    {s_axi_awcache, s_axi_awprot, s_axi_awqos, s_axi_awregion, s_axi_awvalid} = '0;
    {s_axi_wdata, s_axi_wstrb, s_axi_wlast, s_axi_wvalid, s_axi_bready} = '0;
    {m_axi_awready, m_axi_wready, m_axi_bid, m_axi_bresp, m_axi_bvalid} = '0;
    {s_axis_tvalid, s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser} = '0;
    {m_axis_tready, msg_in_valid, msg_in_data, msg_out_ready} = '0;
    {vc_prt_aw_ready_t1, vc_prt_w_ready_t1, vc_prt_b_ready_t1} = '0;
    {vc_prt_strm_ready_t1, vc_prt_msg_ready_t1} = '0;
    {vc_prt_aw_valid_r6, vc_prt_aw_rec_r6, vc_prt_w_valid_r6, vc_prt_w_rec_r6} = '0;
    {vc_prt_b_valid_r6, vc_prt_b_rec_r6, vc_prt_strm_valid_r6, vc_prt_strm_rec_r6} = '0;
    {vc_prt_msg_valid_r6, vc_prt_msg_rec_r6} = '0;
    {s_axi_arvalid, s_axi_rready, vc_prt_ar_ready_t1, vc_prt_r_valid_r6} = '0;
    {vc_prt_ar_valid_r6, vc_prt_r_ready_t1, m_axi_arready, m_axi_rvalid} = '0;
    vc_prt_r_rec_r6 = '0;
    vc_prt_ar_rec_r6 = '0;
    {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} = '0;
    {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_arlock} = '0;
    {s_axi_arcache, s_axi_arprot, s_axi_arqos, s_axi_arregion} = '0;
    {apb_paddr, apb_psel, apb_penable, apb_pwrite, apb_pwdata, apb_pstrb, apb_pprot} = '0;
    lan_csr_status = '0;
    lan_all_down = 1'b1;
    lan_all_fec_mode = URA_FEC_SSC3;
    {lan_csr_evt, itg_csr_evt, rty_csr_evt, prs_csr_evt, vc_csr_evt, fmt_csr_evt} = '0;
    agents_reset();
    wr_reset();
    msg_reset();
    msg_traffic_on = 1'b0;
    #1 rst_n = 1'b0;

    // Reset from power-up
    agents_on = 1'b1;
    apply_reset(4);
    release_reset();
    repeat (2) @(negedge clk);

    // Registers
    test_register_reset_values();
    test_firmware_calls();
    test_register_random(600);
    test_irq();
    test_link_down_irq();
    test_refused_writes();
    test_counter_clear_race();

    // AXI paths
    set_state(URA_LINK_ACTIVE);
    @(negedge clk);
    lan_all_down = 1'b0;
    run_traffic(3000, 1'b0);
    test_down_with_responses_waiting();
    test_outstanding_bound();
    test_down_with_reads_outstanding();
    test_write_bound();
    test_mgr_read_bound();
    test_mgr_write_bound();
    test_down_with_writes_outstanding();
    test_down_with_old_write_held();
    repeat (10) test_ar_held_across_down();
    run_traffic(6000, 1'b1);
    test_reset_mid_traffic();
    run_traffic(2000, 1'b1);
    test_messages(4000);

    check(host_issued > 500 && mgr_delivered > 500, $sformatf(
          "too little traffic: %0d reads, %0d manager beats", host_issued, mgr_delivered));
    check(mgr_dropped > 0 && slverr_beats > 0, "link-down cases not reached");
    check(host_wr_issued > 500 && mgr_b_delivered > 100 && host_b_slverr > 0 && mem_b_dropped > 0,
          "too little write traffic");
    $display("reads %0d, SLVERR beats %0d, manager beats delivered %0d, dropped %0d", host_issued,
             slverr_beats, mgr_delivered, mgr_dropped);
    $display(
        "writes %0d, SLVERR responses %0d, manager responses delivered %0d, dropped %0d, null beats %0d",
        host_wr_issued, host_b_slverr, mgr_b_delivered, mem_b_dropped, mem_null_beats);
    $display("PASS ports %0d checks", checks);
    $finish;
  end

endmodule
