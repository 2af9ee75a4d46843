// AXI4 subordinate read path
//
// We register each AR into the record that goes to the VC scheduler and
// send the R records that come back out through an output register. A
// tracker holds every accepted read until its last beat so that, when the
// link goes down, we can finish each one with SLVERR beats ourselves. Reads
// taken while the link is down go straight to that drain.
module ura_prt_sub_read
  import ura_pkg::*;
  import ura_ports_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [URA_AXI_ID_BITS-1:0] s_axi_arid,
    input logic [URA_AXI_ADDR_BITS-1:0] s_axi_araddr,
    input logic [7:0] s_axi_arlen,
    input logic [2:0] s_axi_arsize,
    input logic [1:0] s_axi_arburst,
    input logic s_axi_arlock,
    input logic [3:0] s_axi_arcache,
    input logic [2:0] s_axi_arprot,
    input logic [3:0] s_axi_arqos,
    input logic [3:0] s_axi_arregion,
    input logic s_axi_arvalid,
    output logic s_axi_arready,
    output logic [URA_AXI_ID_BITS-1:0] s_axi_rid,
    output logic [URA_AXI_DATA_BITS-1:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic s_axi_rlast,
    output logic s_axi_rvalid,
    input logic s_axi_rready,
    output logic prt_vc_ar_valid_t1,
    output ura_addr_rec_t prt_vc_ar_rec_t1,
    input logic vc_prt_ar_ready_t1,
    input logic vc_prt_r_valid_r6,
    input ura_r_rec_t vc_prt_r_rec_r6,
    output logic prt_vc_r_ready_r6,
    input logic lan_all_down
);

  localparam int unsigned COUNT_BITS = $clog2(URA_AXI_OUTSTANDING + 1);
  localparam ura_r_rec_t R_MARK_MASK = '{last: 1'b0, resp: '1, id: '0, data: '1};
  localparam ura_r_rec_t R_MARK_DATA = '{last: 1'b0, resp: URA_RESP_SLVERR, id: '0, data: '0};

  ura_addr_rec_t ar_rec;
  logic ar_slice_ready;
  logic ar_room;
  logic ar_accept;
  logic [1:0] ar_slice_count;
  logic [1:0] r_slice_count;
  logic [COUNT_BITS-1:0] outstanding_q;

  logic r_slice_ready;
  logic r_slice_valid;
  ura_r_rec_t r_slice_rec;
  ura_r_rec_t r_drain_rec;
  ura_r_rec_t r_out_rec;
  logic r_load;
  logic r_done;

  logic drain_valid;
  logic [URA_AXI_ID_BITS-1:0] drain_id;
  logic drain_last;
  logic stale_any;
  logic beat_hit;
  logic beat_last;
  logic beat_stale;
  logic [COUNT_BITS-1:0] track_count;

  // AR record
  always_comb begin
    ar_rec = '0;
    ar_rec.addr = s_axi_araddr;
    ar_rec.attr.id = s_axi_arid;
    ar_rec.attr.len = s_axi_arlen;
    ar_rec.attr.size = s_axi_arsize;
    ar_rec.attr.burst = s_axi_arburst;
    ar_rec.attr.lock = s_axi_arlock;
    ar_rec.attr.cache = s_axi_arcache;
    ar_rec.attr.prot = s_axi_arprot;
    ar_rec.attr.qos = s_axi_arqos;
    ar_rec.attr.region = s_axi_arregion;
  end

  assign ar_room = (outstanding_q != COUNT_BITS'(URA_AXI_OUTSTANDING));
  assign s_axi_arready = ar_slice_ready && ar_room;
  assign ar_accept = s_axi_arvalid && s_axi_arready;

  // Port input register, emptied on link-down
  ura_prt_skid #(
      .WIDTH($bits(ura_addr_rec_t))
  ) u_ar_slice (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .in_valid(s_axi_arvalid && ar_room && !lan_all_down),
      .in_ready(ar_slice_ready),
      .in_data(ar_rec),
      .out_valid(prt_vc_ar_valid_t1),
      .out_ready(vc_prt_ar_ready_t1),
      .out_data(prt_vc_ar_rec_t1),
      .count(ar_slice_count)
  );

  // Outstanding reads, from AR acceptance to the RLAST beat
  assign r_done = s_axi_rvalid && s_axi_rready && s_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (ar_accept != r_done) begin
      outstanding_q <= ar_accept ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  ura_prt_track #(
      .DEPTH(URA_AXI_OUTSTANDING)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .age_all(lan_all_down),
      .alloc_valid(ar_accept),
      .alloc_id(s_axi_arid),
      .alloc_len(s_axi_arlen),
      .alloc_w_open('0),
      .w_done(1'b0),
      .alloc_stale(lan_all_down),
      .beat_valid(r_load),
      .beat_id(r_slice_rec.id),
      .beat_hit(beat_hit),
      .beat_last(beat_last),
      .beat_stale(beat_stale),
      .drain_valid(drain_valid),
      .drain_id(drain_id),
      .drain_last(drain_last),
      .stale_any(stale_any),
      .count(track_count)
  );

  // Drain beats have priority, and the scheduler side waits while the link
  // is down, so an R record never overtakes the SLVERR beats of its ID.
  always_comb begin
    r_drain_rec = '0;
    r_drain_rec.id = drain_id;
    r_drain_rec.resp = URA_RESP_SLVERR;
    r_drain_rec.last = drain_last;
  end

  assign prt_vc_r_ready_r6 = r_slice_ready && !lan_all_down && !drain_valid;
  assign r_slice_valid = drain_valid || (vc_prt_r_valid_r6 && !lan_all_down);
  assign r_slice_rec = drain_valid ? r_drain_rec : vc_prt_r_rec_r6;
  assign r_load = r_slice_valid && r_slice_ready;

  // R output register. A beat of the old link waiting behind RVALID at the
  // link-down turns into an SLVERR beat with zero data.
  ura_prt_skid #(
      .WIDTH($bits(ura_r_rec_t)),
      .FLUSH_MARK(1'b1),
      .MARK_MASK(R_MARK_MASK),
      .MARK_DATA(R_MARK_DATA)
  ) u_r_slice (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .in_valid(r_slice_valid),
      .in_ready(r_slice_ready),
      .in_data(r_slice_rec),
      .out_valid(s_axi_rvalid),
      .out_ready(s_axi_rready),
      .out_data(r_out_rec),
      .count(r_slice_count)
  );

  assign s_axi_rid   = r_out_rec.id;
  assign s_axi_rdata = r_out_rec.data;
  assign s_axi_rresp = r_out_rec.resp;
  assign s_axi_rlast = r_out_rec.last;

  /* verilator lint_off UNUSEDSIGNAL */  // lookups and fill levels are not needed on this side
  logic unused_track;
  assign unused_track = stale_any ^ beat_hit ^ beat_last ^ beat_stale ^ (^track_count) ^ (^ar_slice_count)
      ^ (^r_slice_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
