// Protocol checks on the ports unit, bound into every ura_ports instance
module ura_ports_checker
  import ura_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [URA_AXI_ID_BITS-1:0] s_axi_arid,
    input logic [7:0] s_axi_arlen,
    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic [URA_AXI_ID_BITS-1:0] s_axi_rid,
    input logic [URA_AXI_DATA_BITS-1:0] s_axi_rdata,
    input logic [1:0] s_axi_rresp,
    input logic s_axi_rlast,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic s_axi_wlast,
    input logic [URA_AXI_ID_BITS-1:0] s_axi_bid,
    input logic [1:0] s_axi_bresp,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [URA_AXI_ID_BITS-1:0] m_axi_arid,
    input logic [URA_AXI_ADDR_BITS-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [URA_AXI_ID_BITS-1:0] m_axi_awid,
    input logic [URA_AXI_ADDR_BITS-1:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [URA_AXI_DATA_BITS-1:0] m_axi_wdata,
    input logic [URA_AXI_STRB_BITS-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic s_axis_tready,
    input logic m_axis_tvalid,
    input logic msg_in_valid,
    input logic msg_in_ready,
    input logic msg_out_valid,
    input logic msg_out_ready,
    input logic [URA_MSG_BITS-1:0] msg_out_data,
    input logic [URA_APB_ADDR_BITS-1:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic apb_pready,
    input logic apb_pslverr,
    input ura_prs_table_t csr_prs_table,
    input ura_lan_status_t lan_csr_status,
    input logic prt_vc_ar_valid_t1,
    input ura_addr_rec_t prt_vc_ar_rec_t1,
    input logic vc_prt_ar_ready_t1,
    input logic prt_vc_r_valid_t1,
    input ura_r_rec_t prt_vc_r_rec_t1,
    input logic vc_prt_r_ready_t1,
    input logic prt_vc_r_ready_r6,
    input logic prt_vc_ar_ready_r6,
    input logic prt_vc_aw_valid_t1,
    input ura_addr_rec_t prt_vc_aw_rec_t1,
    input logic vc_prt_aw_ready_t1,
    input logic prt_vc_w_valid_t1,
    input ura_w_rec_t prt_vc_w_rec_t1,
    input logic vc_prt_w_ready_t1,
    input logic prt_vc_b_valid_t1,
    input ura_b_rec_t prt_vc_b_rec_t1,
    input logic vc_prt_b_ready_t1,
    input logic prt_vc_aw_ready_r6,
    input logic prt_vc_w_ready_r6,
    input logic prt_vc_b_ready_r6,
    input logic prt_vc_strm_valid_t1,
    input logic prt_vc_strm_ready_r6,
    input logic prt_vc_msg_valid_t1,
    input ura_msg_rec_t prt_vc_msg_rec_t1,
    input logic vc_prt_msg_ready_t1,
    input logic prt_vc_msg_ready_r6,
    input logic prt_lan_fatal,
    input logic lan_all_down,
    input logic [ura_ports_pkg::URA_COUNTERS-1:0][ura_ports_pkg::URA_COUNTER_ADD_BITS-1:0] count_add
);

  localparam int unsigned IDS = 1 << URA_AXI_ID_BITS;

  // Reference count of reads and burst lengths per ID
  int unsigned outstanding;
  int unsigned burst_len[IDS][$];
  int unsigned beat_count[IDS];
  logic rlast_expected;
  logic rlast_known;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
      for (int i = 0; i < IDS; i++) begin
        burst_len[i].delete();
        beat_count[i] <= 0;
      end
    end else begin
      if (s_axi_arvalid && s_axi_arready) begin
        burst_len[s_axi_arid].push_back(int'(s_axi_arlen));
      end
      if (s_axi_rvalid && s_axi_rready && (burst_len[s_axi_rid].size() != 0)) begin
        if (s_axi_rlast) begin
          beat_count[s_axi_rid] <= 0;
          void'(burst_len[s_axi_rid].pop_front());
        end else begin
          beat_count[s_axi_rid] <= beat_count[s_axi_rid] + 1;
        end
      end
      outstanding <= outstanding + int'(s_axi_arvalid && s_axi_arready)
          - int'(s_axi_rvalid && s_axi_rready && s_axi_rlast);
    end
  end

  // Writes outstanding from AW to B, W bursts owed by accepted AWs, and on
  // the manager side AWs shown on AWVALID against W bursts sent
  int unsigned writes_outstanding;
  int unsigned w_bursts_owed;
  int unsigned m_aw_issued;
  int unsigned m_w_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_outstanding <= 0;
      w_bursts_owed <= 0;
      m_aw_issued <= 0;
      m_w_done <= 0;
    end else begin
      writes_outstanding <= writes_outstanding + int'(s_axi_awvalid && s_axi_awready)
          - int'(s_axi_bvalid && s_axi_bready);
      w_bursts_owed <= w_bursts_owed + int'(s_axi_awvalid && s_axi_awready)
          - int'(s_axi_wvalid && s_axi_wready && s_axi_wlast);
      m_aw_issued <= m_aw_issued + int'(m_axi_awvalid && m_axi_awready);
      m_w_done <= m_w_done + int'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
    end
  end

  // Manager bursts from the address handshake to the RLAST beat or the B response
  int unsigned m_reads_outstanding;
  int unsigned m_writes_outstanding;
  logic settled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_reads_outstanding <= 0;
      m_writes_outstanding <= 0;
      settled <= 1'b0;
    end else begin
      m_reads_outstanding <= m_reads_outstanding + int'(m_axi_arvalid && m_axi_arready)
          - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      m_writes_outstanding <= m_writes_outstanding + int'(m_axi_awvalid && m_axi_awready)
          - int'(m_axi_bvalid && m_axi_bready);
      settled <= 1'b1;
    end
  end

  always @(*) begin
    rlast_known = (burst_len[s_axi_rid].size() != 0);
    rlast_expected = rlast_known && (beat_count[s_axi_rid] == burst_len[s_axi_rid][0]);
  end

  // Subordinate R channel
  a_s_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  a_s_r_known_burst :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> rlast_known);

  a_s_r_last_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && s_axi_rready |-> (s_axi_rlast == rlast_expected));

  a_s_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= URA_AXI_OUTSTANDING);

  a_s_ar_held_at_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding == URA_AXI_OUTSTANDING |-> !s_axi_arready);

  // An empty input register takes an AR whenever a slot is free
  a_s_ar_taken_below_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled && !prt_vc_ar_valid_t1 && outstanding < URA_AXI_OUTSTANDING |-> s_axi_arready);

  // Subordinate write channels
  a_s_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wready |-> w_bursts_owed > 0);

  a_s_write_bound :
  assert property (@(posedge clk) disable iff (!rst_n) writes_outstanding <= URA_AXI_OUTSTANDING);

  a_s_aw_held_at_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    writes_outstanding == URA_AXI_OUTSTANDING |-> !s_axi_awready);

  a_s_aw_taken_below_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled && !prt_vc_aw_valid_t1 && writes_outstanding < URA_AXI_OUTSTANDING
        |-> s_axi_awready);

  a_s_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  // Manager write channels
  a_m_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));

  a_m_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // A burst on AWVALID counts against the bound, and an empty output register
  // takes a record whenever a slot is free. ARVALID and AWVALID low mean the
  // register is empty, because its spare entry only fills behind a valid one.
  a_m_write_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_writes_outstanding + int'(m_axi_awvalid) <= URA_AXI_OUTSTANDING);

  a_m_aw_taken_below_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled && !lan_all_down && !m_axi_awvalid && m_writes_outstanding < URA_AXI_OUTSTANDING
        |-> prt_vc_aw_ready_r6);

  a_m_w_behind_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> (m_w_done < m_aw_issued + int'(m_axi_awvalid)));

  a_vc_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || lan_all_down)
    prt_vc_aw_valid_t1 && !vc_prt_aw_ready_t1 |=> prt_vc_aw_valid_t1 && $stable(
      prt_vc_aw_rec_t1
  ));

  a_vc_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || lan_all_down)
    prt_vc_w_valid_t1 && !vc_prt_w_ready_t1 |=> prt_vc_w_valid_t1 && $stable(
      prt_vc_w_rec_t1
  ));

  a_vc_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n || lan_all_down)
    prt_vc_b_valid_t1 && !vc_prt_b_ready_t1 |=> prt_vc_b_valid_t1 && $stable(
      prt_vc_b_rec_t1
  ));

  // Manager AR channel
  a_m_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  a_m_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_reads_outstanding + int'(m_axi_arvalid) <= URA_AXI_OUTSTANDING);

  a_m_ar_taken_below_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled && !lan_all_down && !m_axi_arvalid && m_reads_outstanding < URA_AXI_OUTSTANDING
        |-> prt_vc_ar_ready_r6);

  // Records to the scheduler; a link-down may empty the registers
  a_vc_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || lan_all_down)
    prt_vc_ar_valid_t1 && !vc_prt_ar_ready_t1 |=> prt_vc_ar_valid_t1 && $stable(
      prt_vc_ar_rec_t1
  ));

  a_vc_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n || lan_all_down)
    prt_vc_r_valid_t1 && !vc_prt_r_ready_t1 |=> prt_vc_r_valid_t1 && $stable(
      prt_vc_r_rec_t1
  ));

  a_vc_quiet_when_down :
  assert property (@(posedge clk) disable iff (!rst_n)
    lan_all_down |-> !prt_vc_r_ready_r6 && !prt_vc_ar_ready_r6 && !prt_vc_aw_ready_r6
        && !prt_vc_w_ready_r6 && !prt_vc_b_ready_r6);

  // APB
  a_apb_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable |-> apb_pready);

  a_apb_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable);

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable);

  // Parser table writes only while the link is DOWN
  logic table_hit;

  assign table_hit = (apb_paddr >= ura_ports_pkg::URA_REG_PRS_BASE)
      && (apb_paddr[2+:ura_ports_pkg::URA_PRS_WORD_BITS] <= ura_ports_pkg::URA_PRS_WORD_BITS'(URA_REC_FIELDS));

  a_table_static_when_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    lan_csr_status.state != URA_LINK_DOWN |=> $stable(
      csr_prs_table
  ));

  a_table_write_refused_when_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && apb_pready && apb_pwrite && table_hit
        && lan_csr_status.state != URA_LINK_DOWN |-> apb_pslverr);

  // Messages
  a_msg_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_out_valid && !msg_out_ready |=> msg_out_valid && $stable(
      msg_out_data
  ));

  a_vc_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n || lan_all_down)
    prt_vc_msg_valid_t1 && !vc_prt_msg_ready_t1 |=> prt_vc_msg_valid_t1 && $stable(
      prt_vc_msg_rec_t1
  ));

  // Messages offered while the link is down are taken
  a_msg_taken_when_down :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled && lan_all_down && $past(
      lan_all_down
  ) |-> msg_in_ready);

  // Nothing is taken or offered in reset, nor in the first cycle after it
  logic quiet;

  assign quiet = !s_axi_arready && !s_axi_awready && !s_axi_wready && !m_axi_rready
      && !m_axi_bready && !s_axis_tready && !msg_in_ready && !apb_pready && !prt_vc_r_ready_r6
      && !prt_vc_ar_ready_r6 && !s_axi_rvalid && !s_axi_bvalid && !m_axi_arvalid
      && !m_axi_awvalid && !m_axi_wvalid && !m_axis_tvalid && !msg_out_valid
      && !prt_vc_ar_valid_t1 && !prt_vc_r_valid_t1 && !prt_vc_aw_valid_t1 && !prt_vc_w_valid_t1
      && !prt_vc_b_valid_t1 && !prt_vc_aw_ready_r6 && !prt_vc_w_ready_r6 && !prt_vc_b_ready_r6
      && !prt_vc_strm_valid_t1 && !prt_vc_strm_ready_r6 && !prt_vc_msg_valid_t1
      && !prt_vc_msg_ready_r6 && !prt_lan_fatal;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> quiet);

  a_first_cycle_quiet :
  assert property (@(posedge clk) rst_n && !settled |-> quiet);

  // Every error counter counts at least once
  covergroup cg_error_counter with function sample (int index);
    cp_counter: coverpoint index {
      bins crc_err = {ura_ports_pkg::URA_CNT_CRC_ERR};
      bins fec_uncorr = {ura_ports_pkg::URA_CNT_FEC_UNCORR};
      bins fec_corr_way[] = {[ura_ports_pkg::URA_CNT_FEC_CORR_WAY0 :
                              ura_ports_pkg::URA_CNT_FEC_CORR_WAY0 + URA_FEC_WAYS - 1]};
      bins nak_sent = {ura_ports_pkg::URA_CNT_NAK_SENT};
      bins nak_rcvd = {ura_ports_pkg::URA_CNT_NAK_RCVD};
      bins replays = {ura_ports_pkg::URA_CNT_REPLAYS};
      bins ack_timeouts = {ura_ports_pkg::URA_CNT_ACK_TIMEOUTS};
      bins seq_gaps = {ura_ports_pkg::URA_CNT_SEQ_GAPS};
      bins dup_drops = {ura_ports_pkg::URA_CNT_DUP_DROPS};
      bins fifo_drops = {ura_ports_pkg::URA_CNT_FIFO_DROPS};
      bins protocol_errors = {ura_ports_pkg::URA_CNT_PROTOCOL_ERRORS};
      bins recoveries = {ura_ports_pkg::URA_CNT_RECOVERIES};
      bins lane_corr[] = {[ura_ports_pkg::URA_CNT_LANE_CORR :
                           ura_ports_pkg::URA_CNT_LANE_CORR + URA_NUM_PHY_LANES - 1]};
      bins lane_marker_err[] = {[ura_ports_pkg::URA_CNT_LANE_MARKER_ERR :
                                 ura_ports_pkg::URA_CNT_LANE_MARKER_ERR + URA_NUM_PHY_LANES - 1]};
      bins strm_in_drops = {ura_ports_pkg::URA_CNT_STRM_IN_DROPS};
      bins strm_out_drops = {ura_ports_pkg::URA_CNT_STRM_OUT_DROPS};
      bins strm_trunc = {ura_ports_pkg::URA_CNT_STRM_TRUNC};
      bins msg_drops = {ura_ports_pkg::URA_CNT_MSG_DROPS};
    }
  endgroup

  cg_error_counter error_counter = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < ura_ports_pkg::URA_COUNTERS; index++) begin
        if (count_add[index] != '0) error_counter.sample(index);
      end
    end
  end

endmodule

bind ura_ports ura_ports_checker u_ports_checker (
    .*,
    .count_add(u_regs.count_add)
);
