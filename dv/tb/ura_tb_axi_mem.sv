// AXI4 memory on the manager port of one adapter
`timescale 1ps / 1ps
module ura_tb_axi_mem
  import ura_pkg::*;
  import ura_tb_pkg::*;
#(
    parameter int SIDE = 0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Write channels, never used by read traffic
    input  logic [  URA_AXI_ID_BITS-1:0] awid,
    input  logic [URA_AXI_ADDR_BITS-1:0] awaddr,
    input  logic [                  7:0] awlen,
    input  logic [                  2:0] awsize,
    input  logic [                  1:0] awburst,
    input  logic                         awlock,
    input  logic [                  3:0] awcache,
    input  logic [                  2:0] awprot,
    input  logic [                  3:0] awqos,
    input  logic [                  3:0] awregion,
    input  logic                         awvalid,
    output logic                         awready,
    input  logic [URA_AXI_DATA_BITS-1:0] wdata,
    input  logic [URA_AXI_STRB_BITS-1:0] wstrb,
    input  logic                         wlast,
    input  logic                         wvalid,
    output logic                         wready,
    output logic [  URA_AXI_ID_BITS-1:0] bid,
    output logic [                  1:0] bresp,
    output logic                         bvalid,
    input  logic                         bready,
    // Read channels
    input  logic [  URA_AXI_ID_BITS-1:0] arid,
    input  logic [URA_AXI_ADDR_BITS-1:0] araddr,
    input  logic [                  7:0] arlen,
    input  logic [                  2:0] arsize,
    input  logic [                  1:0] arburst,
    input  logic                         arlock,
    input  logic [                  3:0] arcache,
    input  logic [                  2:0] arprot,
    input  logic [                  3:0] arqos,
    input  logic [                  3:0] arregion,
    input  logic                         arvalid,
    output logic                         arready,
    output logic [  URA_AXI_ID_BITS-1:0] rid,
    output logic [URA_AXI_DATA_BITS-1:0] rdata,
    output logic [                  1:0] rresp,
    output logic                         rlast,
    output logic                         rvalid,
    input  logic                         rready
);

  typedef struct {
    ura_addr_rec_t rec;
    int beat;
    longint unsigned ready_cycle;
  } mem_burst_t;

  // Knobs
  int ar_stall_percent = 0;
  int r_gap_percent = 0;
  int max_delay = 0;

  mem_burst_t bursts[$];
  bit active = 0;
  int active_index = 0;
  longint unsigned ar_count = 0;
  longint unsigned beat_count = 0;
  longint unsigned probe_cycle = 0;
  bit probe_armed = 0;

  // Previous cycle, for the stability check
  logic ar_held;
  ura_addr_rec_t ar_held_rec;

  assign awready = 1'b1;
  assign wready = 1'b1;
  assign bid = '0;
  assign bresp = '0;
  assign bvalid = 1'b0;

  function automatic ura_addr_rec_t seen_ar();
    ura_addr_rec_t rec;
    rec.addr = araddr;
    rec.attr.id = arid;
    rec.attr.len = arlen;
    rec.attr.size = arsize;
    rec.attr.burst = arburst;
    rec.attr.lock = arlock;
    rec.attr.cache = arcache;
    rec.attr.prot = arprot;
    rec.attr.qos = arqos;
    rec.attr.region = arregion;
    return rec;
  endfunction

  function automatic bit idle();
    return bursts.size() == 0 && !rvalid;
  endfunction

  // Oldest burst of a random ID among those ready to go
  function automatic int pick_burst();
    int candidates[$];
    bit seen_id[int];
    foreach (bursts[i]) begin
      if (!seen_id.exists(int'(bursts[i].rec.attr.id))) begin
        seen_id[int'(bursts[i].rec.attr.id)] = 1;
        if (bursts[i].ready_cycle <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  task automatic drive_beat(mem_burst_t burst);
    logic [63:0] addr;
    addr = beat_address(burst.rec.addr, burst.rec.attr.len, burst.rec.attr.size,
                        burst.rec.attr.burst, burst.beat);
    rid   <= burst.rec.attr.id;
    rdata <= memory_word(SIDE, addr);
    rresp <= RESP_OKAY;
    rlast <= (burst.beat == int'(burst.rec.attr.len));
  endtask

  initial begin
    arready = 1'b0;
    rvalid  = 1'b0;
    ar_held = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (arvalid) tb_fail($sformatf("memory %s: ARVALID high during reset", side_name(SIDE)));
      bursts.delete();
      active = 0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      ar_held <= 1'b0;
    end else begin
      // AR
      if (ar_held && (!arvalid || seen_ar() != ar_held_rec)) begin
        tb_fail($sformatf(
                "memory %s: AR payload changed or ARVALID dropped before ARREADY", side_name(SIDE)
                ));
      end
      if (arvalid && probe_armed && probe_cycle == 0) probe_cycle = cycle;
      if (arvalid && arready) begin
        mem_burst_t burst;
        model.manager_ar_seen(SIDE, seen_ar());
        burst.rec = seen_ar();
        burst.beat = 0;
        burst.ready_cycle = cycle + longint'($urandom_range(0, max_delay));
        bursts.push_back(burst);
        ar_count++;
      end
      ar_held <= arvalid && !arready;
      ar_held_rec <= seen_ar();
      arready <= ($urandom % 100) >= ar_stall_percent;

      // R
      if (rvalid && rready) begin
        ura_r_rec_t rec;
        rec.id   = rid;
        rec.data = rdata;
        rec.resp = rresp;
        rec.last = rlast;
        model.manager_beat(SIDE, rec);
        beat_count++;
        bursts[active_index].beat++;
        if (rlast) begin
          bursts.delete(active_index);
          active = 0;
        end
      end
      if (!rvalid || rready) begin
        if (!active) begin
          active_index = pick_burst();
          active = (active_index >= 0);
        end
        if (active && ($urandom % 100) >= r_gap_percent) begin
          drive_beat(bursts[active_index]);
          rvalid <= 1'b1;
        end else begin
          rvalid <= 1'b0;
        end
      end

      if (awvalid || wvalid) begin
        tb_fail($sformatf("memory %s: AWVALID or WVALID with no write issued", side_name(SIDE)));
      end
    end
  end

endmodule
