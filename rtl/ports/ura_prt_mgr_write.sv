// AXI4 manager write path
//
// We send AW and W records from the VC scheduler to memory through output
// registers and register B responses into the record for the scheduler. A
// queue holds the length of every AW that has appeared on AWVALID, and W
// beats are loaded only for the burst at its head, so WVALID never runs ahead
// of its AW. After a link-down the bursts already started are completed with
// null-strobe beats and their responses are dropped.
module ura_prt_mgr_write
  import ura_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic [URA_AXI_ID_BITS-1:0] m_axi_awid,
    output logic [URA_AXI_ADDR_BITS-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    output logic [3:0] m_axi_awregion,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [URA_AXI_DATA_BITS-1:0] m_axi_wdata,
    output logic [URA_AXI_STRB_BITS-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [URA_AXI_ID_BITS-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic vc_prt_aw_valid_r6,
    input ura_addr_rec_t vc_prt_aw_rec_r6,
    output logic prt_vc_aw_ready_r6,
    input logic vc_prt_w_valid_r6,
    input ura_w_rec_t vc_prt_w_rec_r6,
    output logic prt_vc_w_ready_r6,
    output logic prt_vc_b_valid_t1,
    output ura_b_rec_t prt_vc_b_rec_t1,
    input logic vc_prt_b_ready_t1,
    input logic lan_all_down
);

  localparam int unsigned DEPTH = URA_AXI_OUTSTANDING;
  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned INDEX_BITS = $clog2(DEPTH);

  typedef struct packed {
    logic       stale;
    ura_b_rec_t rec;
  } b_entry_t;

  typedef struct packed {
    logic [URA_AXI_STRB_BITS-1:0] strb;
    logic                         last;
    logic [URA_AXI_DATA_BITS-1:0] data;
  } w_beat_t;

  ura_addr_rec_t aw_out_rec;
  logic aw_slice_ready;
  logic [1:0] aw_slice_count;
  logic aw_room;
  logic aw_issue;
  logic aw_stale_q;
  logic aw_shown_q;
  logic aw_new;

  logic [DEPTH-1:0][7:0] plan_len_q;
  logic [DEPTH-1:0] plan_stale_q;
  logic [INDEX_BITS-1:0] plan_head_q;
  logic [INDEX_BITS-1:0] plan_tail_q;
  logic [COUNT_BITS-1:0] plan_count_q;
  logic [7:0] w_beat_q;
  logic plan_ready;
  logic plan_stale;
  logic plan_last;
  logic w_slice_valid;
  logic w_slice_ready;
  logic w_load;
  w_beat_t w_in_beat;
  w_beat_t w_out_beat;
  logic [1:0] w_slice_count;

  b_entry_t b_in_entry;
  b_entry_t b_out_entry;
  logic b_slice_valid;
  logic b_accept;
  logic [1:0] b_slice_count;

  logic [COUNT_BITS-1:0] track_count;
  logic beat_hit;
  logic beat_last;
  logic beat_stale;
  logic drain_valid;
  logic [URA_AXI_ID_BITS-1:0] drain_id;
  logic drain_last;
  logic stale_any;

  // AW output register, counted against the outstanding bound
  assign aw_room = ({1'b0, track_count} + (COUNT_BITS + 1)'(aw_slice_count))
      < (COUNT_BITS + 1)'(DEPTH);
  assign prt_vc_aw_ready_r6 = aw_slice_ready && aw_room && !lan_all_down;

  ura_prt_skid #(
      .WIDTH($bits(ura_addr_rec_t)),
      .FLUSH_MAIN(1'b0)
  ) u_aw_slice (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .in_valid(vc_prt_aw_valid_r6 && aw_room && !lan_all_down),
      .in_ready(aw_slice_ready),
      .in_data(vc_prt_aw_rec_r6),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data(aw_out_rec),
      .count(aw_slice_count)
  );

  assign m_axi_awid = aw_out_rec.attr.id;
  assign m_axi_awaddr = aw_out_rec.addr;
  assign m_axi_awlen = aw_out_rec.attr.len;
  assign m_axi_awsize = aw_out_rec.attr.size;
  assign m_axi_awburst = aw_out_rec.attr.burst;
  assign m_axi_awlock = aw_out_rec.attr.lock;
  assign m_axi_awcache = aw_out_rec.attr.cache;
  assign m_axi_awprot = aw_out_rec.attr.prot;
  assign m_axi_awqos = aw_out_rec.attr.qos;
  assign m_axi_awregion = aw_out_rec.attr.region;
  assign aw_issue = m_axi_awvalid && m_axi_awready;
  assign aw_new = m_axi_awvalid && !aw_shown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_shown_q <= 1'b0;
      aw_stale_q <= 1'b0;
    end else begin
      aw_shown_q <= m_axi_awvalid && !m_axi_awready;
      if (aw_issue) begin
        aw_stale_q <= 1'b0;
      end else if (lan_all_down && m_axi_awvalid) begin
        aw_stale_q <= 1'b1;
      end
    end
  end

  // W plan, one entry per AW shown on AWVALID whose W burst is not yet loaded
  assign plan_ready = (plan_count_q != '0);
  assign plan_stale = plan_stale_q[plan_head_q];
  assign plan_last  = (w_beat_q == plan_len_q[plan_head_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_stale_q <= '0;
      plan_head_q <= '0;
      plan_tail_q <= '0;
      plan_count_q <= '0;
      w_beat_q <= '0;
    end else begin
      if (lan_all_down) begin
        plan_stale_q <= '1;
      end else if (aw_new) begin
        plan_stale_q[plan_tail_q] <= 1'b0;
      end
      if (aw_new) begin
        plan_tail_q <= plan_tail_q + 1'b1;
      end
      if (w_load && plan_last) begin
        plan_head_q <= plan_head_q + 1'b1;
        w_beat_q <= '0;
      end else if (w_load) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
      if (aw_new != (w_load && plan_last)) begin
        plan_count_q <= aw_new ? plan_count_q + 1'b1 : plan_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_new) begin
      plan_len_q[plan_tail_q] <= m_axi_awlen;
    end
  end

  // W beats from the scheduler, or null-strobe beats for a stale burst
  assign prt_vc_w_ready_r6 = w_slice_ready && plan_ready && !plan_stale && !lan_all_down;
  assign w_slice_valid = plan_ready && (plan_stale || (vc_prt_w_valid_r6 && !lan_all_down));
  assign w_load = w_slice_valid && w_slice_ready;

  always_comb begin
    w_in_beat.data = plan_stale ? '0 : vc_prt_w_rec_r6.data;
    w_in_beat.strb = plan_stale ? '0 : ~vc_prt_w_rec_r6.strb_n;
    w_in_beat.last = plan_last;
  end

  ura_prt_skid #(
      .WIDTH($bits(w_beat_t)),
      .FLUSH_MAIN(1'b0)
  ) u_w_slice (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(w_slice_valid),
      .in_ready(w_slice_ready),
      .in_data(w_in_beat),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data(w_out_beat),
      .count(w_slice_count)
  );

  assign m_axi_wdata = w_out_beat.data;
  assign m_axi_wstrb = w_out_beat.strb;
  assign m_axi_wlast = w_out_beat.last;

  // Issued writes, to drop the responses of the old link
  ura_prt_track #(
      .DEPTH(DEPTH)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .age_all(lan_all_down),
      .alloc_valid(aw_issue),
      .alloc_id(m_axi_awid),
      .alloc_len('0),
      .alloc_stale(lan_all_down || aw_stale_q),
      .alloc_w_open('0),
      .w_done(1'b0),
      .beat_valid(b_accept),
      .beat_id(m_axi_bid),
      .beat_hit(beat_hit),
      .beat_last(beat_last),
      .beat_stale(beat_stale),
      .drain_valid(drain_valid),
      .drain_id(drain_id),
      .drain_last(drain_last),
      .stale_any(stale_any),
      .count(track_count)
  );

  // B input register, stale responses dropped at its output
  assign b_accept = m_axi_bvalid && m_axi_bready;

  always_comb begin
    b_in_entry.stale = beat_stale || lan_all_down;
    b_in_entry.rec.id = m_axi_bid;
    b_in_entry.rec.resp = m_axi_bresp;
  end

  ura_prt_skid #(
      .WIDTH($bits(b_entry_t))
  ) u_b_slice (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .in_valid(m_axi_bvalid),
      .in_ready(m_axi_bready),
      .in_data(b_in_entry),
      .out_valid(b_slice_valid),
      .out_ready(vc_prt_b_ready_t1 || b_out_entry.stale),
      .out_data(b_out_entry),
      .count(b_slice_count)
  );

  assign prt_vc_b_valid_t1 = b_slice_valid && !b_out_entry.stale;
  assign prt_vc_b_rec_t1   = b_out_entry.rec;

  /* verilator lint_off UNUSEDSIGNAL */  // WLAST is rebuilt from AWLEN, drain lookups are not needed here
  logic unused_track;
  assign unused_track = vc_prt_w_rec_r6.last ^ beat_hit ^ beat_last ^ drain_valid ^ drain_last
      ^ (^drain_id) ^ stale_any ^ (^w_slice_count) ^ (^b_slice_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
