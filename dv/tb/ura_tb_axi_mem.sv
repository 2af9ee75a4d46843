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
    // Write channels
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

  typedef struct {
    ura_addr_rec_t rec;
    int beat;
    bit nulled;
  } mem_write_t;

  typedef struct {
    ura_b_rec_t rec;
    longint unsigned ready_cycle;
  } mem_b_t;

  // Knobs
  int ar_stall_percent = 0;
  int r_gap_percent = 0;
  int max_delay = 0;
  int aw_stall_percent = 0;
  int w_stall_percent = 0;
  int b_gap_percent = 0;
  // Every B response of this ID waits until it is set back to -1
  int b_hold_id = -1;

  // Writes: bursts owed data, and responses owed
  mem_write_t writes[$];
  mem_b_t responses[$];
  int b_index = 0;
  longint unsigned aw_count = 0;
  longint unsigned w_count = 0;
  longint unsigned b_count = 0;
  longint unsigned null_bursts = 0;
  logic aw_held;
  ura_addr_rec_t aw_held_rec;
  logic w_held;
  logic [URA_AXI_DATA_BITS-1:0] w_held_data;
  logic [URA_AXI_STRB_BITS-1:0] w_held_strb;
  logic w_held_last;

  ura_tb_probe ar_probe = new();
  ura_tb_probe aw_probe = new();
  ura_tb_probe w_probe = new();
  ura_tb_probe r_probe = new();
  ura_tb_probe b_probe = new();

  mem_burst_t bursts[$];
  bit active = 0;
  int active_index = 0;
  longint unsigned ar_count = 0;
  longint unsigned beat_count = 0;

  // Previous cycle, for the stability check
  logic ar_held;
  ura_addr_rec_t ar_held_rec;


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

  function automatic ura_addr_rec_t seen_aw();
    ura_addr_rec_t rec;
    rec.addr = awaddr;
    rec.attr.id = awid;
    rec.attr.len = awlen;
    rec.attr.size = awsize;
    rec.attr.burst = awburst;
    rec.attr.lock = awlock;
    rec.attr.cache = awcache;
    rec.attr.prot = awprot;
    rec.attr.qos = awqos;
    rec.attr.region = awregion;
    return rec;
  endfunction

  function automatic bit idle();
    return bursts.size() == 0 && !rvalid && writes.size() == 0 && responses.size() == 0 &&
        !bvalid;
  endfunction

  // Responses held back by b_hold_id
  function automatic int b_held();
    int count = 0;
    foreach (responses[i]) if (int'(responses[i].rec.id) == b_hold_id) count++;
    return count;
  endfunction

  // Oldest response of a random ID among those ready to go
  function automatic int pick_response();
    int candidates[$];
    bit seen_id[int];
    foreach (responses[i]) begin
      if (int'(responses[i].rec.id) == b_hold_id) continue;
      if (!seen_id.exists(int'(responses[i].rec.id))) begin
        seen_id[int'(responses[i].rec.id)] = 1;
        if (responses[i].ready_cycle <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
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
    rresp <= model.memory_read_resp(addr);
    rlast <= (burst.beat == int'(burst.rec.attr.len));
  endtask

  initial begin
    arready = 1'b0;
    rvalid  = 1'b0;
    ar_held = 1'b0;
    awready = 1'b0;
    wready  = 1'b0;
    bvalid  = 1'b0;
    aw_held = 1'b0;
    w_held  = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (arvalid) tb_fail($sformatf("memory %s: ARVALID high during reset", side_name(SIDE)));
      if (awvalid || wvalid) begin
        tb_fail($sformatf("memory %s: AWVALID or WVALID high during reset", side_name(SIDE)));
      end
      if (bready) tb_fail($sformatf("memory %s: BREADY high during reset", side_name(SIDE)));
      writes.delete();
      responses.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_held <= 1'b0;
      w_held  <= 1'b0;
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
      ar_probe.mark(arvalid, cycle);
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
          r_probe.mark(1, cycle + 1);
        end else begin
          rvalid <= 1'b0;
        end
      end

      // AW
      if (aw_held && (!awvalid || seen_aw() != aw_held_rec)) begin
        tb_fail($sformatf(
                "memory %s: AW payload changed or AWVALID dropped before AWREADY", side_name(SIDE)
                ));
      end
      aw_probe.mark(awvalid, cycle);
      if (awvalid && awready) begin
        mem_write_t wr;
        model.manager_aw_seen(SIDE, seen_aw());
        wr.rec = seen_aw();
        wr.beat = 0;
        wr.nulled = 0;
        writes.push_back(wr);
        aw_count++;
      end
      aw_held <= awvalid && !awready;
      aw_held_rec <= seen_aw();
      awready <= ($urandom % 100) >= aw_stall_percent;

      // W, taken only for a burst whose AW was accepted. The manager may offer
      // it once the AW is on AWVALID, never earlier.
      if (w_held && (!wvalid || wdata != w_held_data || wstrb != w_held_strb ||
                     wlast != w_held_last)) begin
        tb_fail($sformatf(
                "memory %s: W payload changed or WVALID dropped before WREADY", side_name(SIDE)));
      end
      if (wvalid && writes.size() == 0 && !awvalid && !(awvalid && awready)) begin
        tb_fail($sformatf("memory %s: WVALID with no AW accepted or on AWVALID", side_name(SIDE)));
      end
      w_probe.mark(wvalid, cycle);
      if (wvalid && wready) begin
        bit null_beat;
        if (writes.size() == 0) begin
          tb_fail($sformatf("memory %s: W beat taken with no burst", side_name(SIDE)));
        end
        null_beat = model.manager_w_seen(SIDE, wdata, wstrb, wlast);
        if (writes[0].nulled && wstrb != '0) begin
          tb_fail($sformatf(
                  "memory %s: write id %0d addr %h beat %0d has strobes %h after a null beat",
                  side_name(
                      SIDE
                  ),
                  writes[0].rec.attr.id,
                  writes[0].rec.addr,
                  writes[0].beat,
                  wstrb
                  ));
        end
        if (null_beat && !writes[0].nulled) begin
          writes[0].nulled = 1;
          null_bursts++;
        end
        if (wlast != (writes[0].beat == int'(writes[0].rec.attr.len))) begin
          tb_fail($sformatf(
                  "memory %s: write id %0d addr %h beat %0d of %0d has WLAST %0d",
                  side_name(
                      SIDE
                  ),
                  writes[0].rec.attr.id,
                  writes[0].rec.addr,
                  writes[0].beat,
                  int'(writes[0].rec.attr.len) + 1,
                  wlast
                  ));
        end
        w_count++;
        writes[0].beat++;
        if (wlast) begin
          mem_b_t response;
          response.rec.id = writes[0].rec.attr.id;
          response.rec.resp = model.memory_write_resp(writes[0].rec.addr);
          response.ready_cycle = cycle + longint'($urandom_range(0, max_delay));
          responses.push_back(response);
          void'(writes.pop_front());
        end
      end
      w_held <= wvalid && !wready;
      w_held_data <= wdata;
      w_held_strb <= wstrb;
      w_held_last <= wlast;
      wready <= (writes.size() != 0 || (awvalid && awready)) && ($urandom % 100) >= w_stall_percent;

      // B
      if (bvalid && bready) begin
        model.manager_b(SIDE, responses[b_index].rec);
        responses.delete(b_index);
        b_count++;
      end
      if (!bvalid || bready) begin
        b_index = pick_response();
        if (b_index >= 0 && ($urandom % 100) >= b_gap_percent) begin
          bid <= responses[b_index].rec.id;
          bresp <= responses[b_index].rec.resp;
          bvalid <= 1'b1;
          b_probe.mark(1, cycle + 1);
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
