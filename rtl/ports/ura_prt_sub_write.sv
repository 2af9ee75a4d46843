// AXI4 subordinate write path
//
// We register AW and W into their records for the VC scheduler and send B
// records back out through an output register. W beats are taken only once
// their AW has been accepted, and a small queue of stale flags in AW order
// tells whether a W burst still goes to the link or is dropped. On link-down
// every outstanding write is finished with an SLVERR response, each one as
// soon as its W burst is complete.
module ura_prt_sub_write
  import ura_pkg::*;
  import ura_ports_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [URA_AXI_ID_BITS-1:0] s_axi_awid,
    input logic [URA_AXI_ADDR_BITS-1:0] s_axi_awaddr,
    input logic [7:0] s_axi_awlen,
    input logic [2:0] s_axi_awsize,
    input logic [1:0] s_axi_awburst,
    input logic s_axi_awlock,
    input logic [3:0] s_axi_awcache,
    input logic [2:0] s_axi_awprot,
    input logic [3:0] s_axi_awqos,
    input logic [3:0] s_axi_awregion,
    input logic s_axi_awvalid,
    output logic s_axi_awready,
    input logic [URA_AXI_DATA_BITS-1:0] s_axi_wdata,
    input logic [URA_AXI_STRB_BITS-1:0] s_axi_wstrb,
    input logic s_axi_wlast,
    input logic s_axi_wvalid,
    output logic s_axi_wready,
    output logic [URA_AXI_ID_BITS-1:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    output logic s_axi_bvalid,
    input logic s_axi_bready,
    output logic prt_vc_aw_valid_t1,
    output ura_addr_rec_t prt_vc_aw_rec_t1,
    input logic vc_prt_aw_ready_t1,
    output logic prt_vc_w_valid_t1,
    output ura_w_rec_t prt_vc_w_rec_t1,
    input logic vc_prt_w_ready_t1,
    input logic vc_prt_b_valid_r6,
    input ura_b_rec_t vc_prt_b_rec_r6,
    output logic prt_vc_b_ready_r6,
    input logic lan_all_down
);

  localparam int unsigned DEPTH = URA_AXI_OUTSTANDING;
  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned INDEX_BITS = $clog2(DEPTH);
  localparam ura_b_rec_t B_MARK_MASK = '{resp: '1, id: '0};
  localparam ura_b_rec_t B_MARK_DATA = '{resp: URA_RESP_SLVERR, id: '0};

  ura_addr_rec_t aw_rec;
  ura_w_rec_t w_rec;
  logic aw_slice_ready;
  logic aw_room;
  logic aw_accept;
  logic [COUNT_BITS-1:0] outstanding_q;

  logic [DEPTH-1:0] order_stale_q;
  logic [INDEX_BITS-1:0] order_head_q;
  logic [INDEX_BITS-1:0] order_tail_q;
  logic [COUNT_BITS-1:0] order_count_q;
  logic [COUNT_BITS-1:0] order_count_d;
  logic w_expected;
  logic w_drop;
  logic w_slice_ready;
  logic w_accept;
  logic w_last_accept;

  ura_b_rec_t b_drain_rec;
  ura_b_rec_t b_slice_rec;
  ura_b_rec_t b_out_rec;
  logic b_slice_valid;
  logic b_slice_ready;
  logic b_load;
  logic b_done;

  logic drain_valid;
  logic [URA_AXI_ID_BITS-1:0] drain_id;
  logic drain_last;
  logic stale_any;
  logic beat_hit;
  logic beat_last;
  logic beat_stale;
  logic [COUNT_BITS-1:0] track_count;
  logic [1:0] aw_slice_count;
  logic [1:0] w_slice_count;
  logic [1:0] b_slice_count;

  // AW record
  always_comb begin
    aw_rec = '0;
    aw_rec.addr = s_axi_awaddr;
    aw_rec.attr.id = s_axi_awid;
    aw_rec.attr.len = s_axi_awlen;
    aw_rec.attr.size = s_axi_awsize;
    aw_rec.attr.burst = s_axi_awburst;
    aw_rec.attr.lock = s_axi_awlock;
    aw_rec.attr.cache = s_axi_awcache;
    aw_rec.attr.prot = s_axi_awprot;
    aw_rec.attr.qos = s_axi_awqos;
    aw_rec.attr.region = s_axi_awregion;
  end

  assign aw_room = (outstanding_q != COUNT_BITS'(DEPTH));
  assign s_axi_awready = aw_slice_ready && aw_room;
  assign aw_accept = s_axi_awvalid && s_axi_awready;

  ura_prt_skid #(
      .WIDTH($bits(ura_addr_rec_t))
  ) u_aw_slice (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .in_valid(s_axi_awvalid && aw_room && !lan_all_down),
      .in_ready(aw_slice_ready),
      .in_data(aw_rec),
      .out_valid(prt_vc_aw_valid_t1),
      .out_ready(vc_prt_aw_ready_t1),
      .out_data(prt_vc_aw_rec_t1),
      .count(aw_slice_count)
  );

  // W bursts in AW order, each marked stale if the link went down since its AW
  assign w_expected = (order_count_q != '0);
  assign w_drop = order_stale_q[order_head_q] || lan_all_down;
  assign s_axi_wready = w_expected && (w_drop || w_slice_ready);
  assign w_accept = s_axi_wvalid && s_axi_wready;
  assign w_last_accept = w_accept && s_axi_wlast;
  assign order_count_d = order_count_q + COUNT_BITS'(aw_accept) - COUNT_BITS'(w_last_accept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_stale_q <= '0;
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (lan_all_down) begin
        order_stale_q <= '1;
      end else if (aw_accept) begin
        order_stale_q[order_tail_q] <= 1'b0;
      end
      if (aw_accept) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (w_last_accept) begin
        order_head_q <= order_head_q + 1'b1;
      end
      order_count_q <= order_count_d;
    end
  end

  always_comb begin
    w_rec.data   = s_axi_wdata;
    w_rec.strb_n = ~s_axi_wstrb;
    w_rec.last   = s_axi_wlast;
  end

  ura_prt_skid #(
      .WIDTH($bits(ura_w_rec_t))
  ) u_w_slice (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .in_valid(s_axi_wvalid && w_expected && !w_drop),
      .in_ready(w_slice_ready),
      .in_data(w_rec),
      .out_valid(prt_vc_w_valid_t1),
      .out_ready(vc_prt_w_ready_t1),
      .out_data(prt_vc_w_rec_t1),
      .count(w_slice_count)
  );

  // Writes outstanding from AW acceptance to the B handshake
  assign b_done = s_axi_bvalid && s_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (aw_accept != b_done) begin
      outstanding_q <= aw_accept ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // A new write waits for every W burst still open after this cycle, its own
  // included, which is the next order queue count
  ura_prt_track #(
      .DEPTH (DEPTH),
      .WAIT_W(1'b1)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .age_all(lan_all_down),
      .alloc_valid(aw_accept),
      .alloc_id(s_axi_awid),
      .alloc_len('0),
      .alloc_stale(lan_all_down),
      .alloc_w_open(order_count_d),
      .w_done(w_last_accept),
      .beat_valid(b_load),
      .beat_id(b_slice_rec.id),
      .beat_hit(beat_hit),
      .beat_last(beat_last),
      .beat_stale(beat_stale),
      .drain_valid(drain_valid),
      .drain_id(drain_id),
      .drain_last(drain_last),
      .stale_any(stale_any),
      .count(track_count)
  );

  // B responses. Records from the scheduler wait while any old write is
  // unfinished, so a new write never overtakes an old one with its ID.
  always_comb begin
    b_drain_rec.id   = drain_id;
    b_drain_rec.resp = URA_RESP_SLVERR;
  end

  assign prt_vc_b_ready_r6 = b_slice_ready && !lan_all_down && !stale_any;
  assign b_slice_valid = drain_valid || (vc_prt_b_valid_r6 && !lan_all_down && !stale_any);
  assign b_slice_rec = drain_valid ? b_drain_rec : vc_prt_b_rec_r6;
  assign b_load = b_slice_valid && b_slice_ready;

  // A response of the old link waiting behind BVALID at the link-down turns
  // into SLVERR, like every other write outstanding then
  ura_prt_skid #(
      .WIDTH($bits(ura_b_rec_t)),
      .FLUSH_MARK(1'b1),
      .MARK_MASK(B_MARK_MASK),
      .MARK_DATA(B_MARK_DATA)
  ) u_b_slice (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .in_valid(b_slice_valid),
      .in_ready(b_slice_ready),
      .in_data(b_slice_rec),
      .out_valid(s_axi_bvalid),
      .out_ready(s_axi_bready),
      .out_data(b_out_rec),
      .count(b_slice_count)
  );

  assign s_axi_bid   = b_out_rec.id;
  assign s_axi_bresp = b_out_rec.resp;

  /* verilator lint_off UNUSEDSIGNAL */  // lookups and fill levels are not needed on this side
  logic unused_track;
  assign unused_track = beat_hit ^ beat_last ^ beat_stale ^ drain_last ^ (^track_count)
      ^ (^aw_slice_count) ^ (^w_slice_count) ^ (^b_slice_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
