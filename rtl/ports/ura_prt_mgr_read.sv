// AXI4 manager read path
//
// We send AR records from the VC scheduler out through an output register
// and register every R beat from memory into the record for the scheduler.
// A tracker follows the issued bursts so that, after a link-down, the beats
// of bursts issued before it are taken from memory and dropped.
module ura_prt_mgr_read
  import ura_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic [URA_AXI_ID_BITS-1:0] m_axi_arid,
    output logic [URA_AXI_ADDR_BITS-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    output logic [3:0] m_axi_arregion,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [URA_AXI_ID_BITS-1:0] m_axi_rid,
    input logic [URA_AXI_DATA_BITS-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic vc_prt_ar_valid_r6,
    input ura_addr_rec_t vc_prt_ar_rec_r6,
    output logic prt_vc_ar_ready_r6,
    output logic prt_vc_r_valid_t1,
    output ura_r_rec_t prt_vc_r_rec_t1,
    input logic vc_prt_r_ready_t1,
    input logic lan_all_down
);

  localparam int unsigned COUNT_BITS = $clog2(URA_AXI_OUTSTANDING + 1);

  typedef struct packed {
    logic       stale;
    ura_r_rec_t rec;
  } r_entry_t;

  ura_addr_rec_t ar_out_rec;
  logic ar_slice_ready;
  logic [1:0] ar_slice_count;
  logic ar_room;
  logic ar_issue;
  logic ar_stale_q;

  r_entry_t r_in_entry;
  r_entry_t r_out_entry;
  logic r_slice_valid;
  logic r_accept;
  logic [1:0] r_slice_count;

  logic [COUNT_BITS-1:0] track_count;
  logic beat_hit;
  logic beat_last;
  logic beat_stale;
  logic drain_valid;
  logic [URA_AXI_ID_BITS-1:0] drain_id;
  logic drain_last;
  logic stale_any;

  // Room for a new AR counts the bursts still in the output register
  assign ar_room = ({1'b0, track_count} + (COUNT_BITS + 1)'(ar_slice_count))
      < (COUNT_BITS + 1)'(URA_AXI_OUTSTANDING);
  assign prt_vc_ar_ready_r6 = ar_slice_ready && ar_room && !lan_all_down;

  // AR output register. A burst already on ARVALID stays there until it is
  // taken, because AXI does not allow it to be withdrawn.
  ura_prt_skid #(
      .WIDTH($bits(ura_addr_rec_t)),
      .FLUSH_MAIN(1'b0)
  ) u_ar_slice (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .in_valid(vc_prt_ar_valid_r6 && ar_room && !lan_all_down),
      .in_ready(ar_slice_ready),
      .in_data(vc_prt_ar_rec_r6),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data(ar_out_rec),
      .count(ar_slice_count)
  );

  assign m_axi_arid = ar_out_rec.attr.id;
  assign m_axi_araddr = ar_out_rec.addr;
  assign m_axi_arlen = ar_out_rec.attr.len;
  assign m_axi_arsize = ar_out_rec.attr.size;
  assign m_axi_arburst = ar_out_rec.attr.burst;
  assign m_axi_arlock = ar_out_rec.attr.lock;
  assign m_axi_arcache = ar_out_rec.attr.cache;
  assign m_axi_arprot = ar_out_rec.attr.prot;
  assign m_axi_arqos = ar_out_rec.attr.qos;
  assign m_axi_arregion = ar_out_rec.attr.region;
  assign ar_issue = m_axi_arvalid && m_axi_arready;

  // An AR held on the bus across a link-down belongs to the old link
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_stale_q <= 1'b0;
    end else if (ar_issue) begin
      ar_stale_q <= 1'b0;
    end else if (lan_all_down && m_axi_arvalid) begin
      ar_stale_q <= 1'b1;
    end
  end

  ura_prt_track #(
      .DEPTH(URA_AXI_OUTSTANDING)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .age_all(lan_all_down),
      .alloc_valid(ar_issue),
      .alloc_id(m_axi_arid),
      .alloc_len(m_axi_arlen),
      .alloc_w_open('0),
      .w_done(1'b0),
      .alloc_stale(lan_all_down || ar_stale_q),
      .beat_valid(r_accept),
      .beat_id(m_axi_rid),
      .beat_hit(beat_hit),
      .beat_last(beat_last),
      .beat_stale(beat_stale),
      .drain_valid(drain_valid),
      .drain_id(drain_id),
      .drain_last(drain_last),
      .stale_any(stale_any),
      .count(track_count)
  );

  // R input register. Stale beats pass through it and are dropped at its
  // output, so RREADY never waits on the ID lookup.
  assign r_accept = m_axi_rvalid && m_axi_rready;

  always_comb begin
    r_in_entry.stale = beat_stale || lan_all_down;
    r_in_entry.rec.id = m_axi_rid;
    r_in_entry.rec.data = m_axi_rdata;
    r_in_entry.rec.resp = m_axi_rresp;
    r_in_entry.rec.last = m_axi_rlast;
  end

  ura_prt_skid #(
      .WIDTH($bits(r_entry_t))
  ) u_r_slice (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .in_valid(m_axi_rvalid),
      .in_ready(m_axi_rready),
      .in_data(r_in_entry),
      .out_valid(r_slice_valid),
      .out_ready(vc_prt_r_ready_t1 || r_out_entry.stale),
      .out_data(r_out_entry),
      .count(r_slice_count)
  );

  assign prt_vc_r_valid_t1 = r_slice_valid && !r_out_entry.stale;
  assign prt_vc_r_rec_t1   = r_out_entry.rec;

  /* verilator lint_off UNUSEDSIGNAL */  // drain and burst-end lookups are not needed on this side
  logic unused_track;
  assign unused_track = stale_any ^ beat_hit ^ beat_last ^ drain_valid ^ drain_last ^ (^drain_id)
      ^ (^r_slice_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
