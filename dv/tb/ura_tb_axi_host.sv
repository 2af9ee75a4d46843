// AXI4 host on the subordinate port of one adapter
`timescale 1ps / 1ps
module ura_tb_axi_host
  import ura_pkg::*;
  import ura_tb_pkg::*;
#(
    parameter int SIDE = 0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Write channels, idle
    output logic [  URA_AXI_ID_BITS-1:0] awid,
    output logic [URA_AXI_ADDR_BITS-1:0] awaddr,
    output logic [                  7:0] awlen,
    output logic [                  2:0] awsize,
    output logic [                  1:0] awburst,
    output logic                         awlock,
    output logic [                  3:0] awcache,
    output logic [                  2:0] awprot,
    output logic [                  3:0] awqos,
    output logic [                  3:0] awregion,
    output logic                         awvalid,
    input  logic                         awready,
    output logic [URA_AXI_DATA_BITS-1:0] wdata,
    output logic [URA_AXI_STRB_BITS-1:0] wstrb,
    output logic                         wlast,
    output logic                         wvalid,
    input  logic                         wready,
    input  logic [  URA_AXI_ID_BITS-1:0] bid,
    input  logic [                  1:0] bresp,
    input  logic                         bvalid,
    output logic                         bready,
    // Read channels
    output logic [  URA_AXI_ID_BITS-1:0] arid,
    output logic [URA_AXI_ADDR_BITS-1:0] araddr,
    output logic [                  7:0] arlen,
    output logic [                  2:0] arsize,
    output logic [                  1:0] arburst,
    output logic                         arlock,
    output logic [                  3:0] arcache,
    output logic [                  2:0] arprot,
    output logic [                  3:0] arqos,
    output logic [                  3:0] arregion,
    output logic                         arvalid,
    input  logic                         arready,
    input  logic [  URA_AXI_ID_BITS-1:0] rid,
    input  logic [URA_AXI_DATA_BITS-1:0] rdata,
    input  logic [                  1:0] rresp,
    input  logic                         rlast,
    input  logic                         rvalid,
    output logic                         rready
);

  // Knobs
  int ar_gap_percent = 0;
  int r_stall_percent = 0;
  int max_outstanding = URA_AXI_OUTSTANDING;
  bit link_down = 0;

  // Commands waiting for AR and the read armed for the first cycle after reset
  ura_addr_rec_t commands[$];
  bit exit_read_armed = 0;
  ura_addr_rec_t exit_read;

  longint unsigned issued = 0;
  longint unsigned probe_cycle = 0;
  bit probe_armed = 0;

  // Previous cycle, for the stability checks
  logic r_held;
  logic [URA_AXI_ID_BITS-1:0] r_held_id;
  logic [URA_AXI_DATA_BITS-1:0] r_held_data;
  logic [1:0] r_held_resp;
  logic r_held_last;

  assign awid = '0;
  assign awaddr = '0;
  assign awlen = '0;
  assign awsize = '0;
  assign awburst = '0;
  assign awlock = 1'b0;
  assign awcache = '0;
  assign awprot = '0;
  assign awqos = '0;
  assign awregion = '0;
  assign awvalid = 1'b0;
  assign wdata = '0;
  assign wstrb = '0;
  assign wlast = 1'b0;
  assign wvalid = 1'b0;
  assign bready = 1'b1;

  function automatic void queue_read(ura_addr_rec_t rec);
    commands.push_back(rec);
  endfunction

  function automatic void arm_exit_read(ura_addr_rec_t rec);
    exit_read = rec;
    exit_read_armed = 1;
  endfunction

  function automatic void drop_commands();
    commands.delete();
  endfunction

  function automatic bit idle();
    return commands.size() == 0 && !arvalid && model.host_outstanding(SIDE) == 0;
  endfunction

  task automatic drive_ar(ura_addr_rec_t rec);
    arid <= rec.attr.id;
    araddr <= rec.addr;
    arlen <= rec.attr.len;
    arsize <= rec.attr.size;
    arburst <= rec.attr.burst;
    arlock <= rec.attr.lock;
    arcache <= rec.attr.cache;
    arprot <= rec.attr.prot;
    arqos <= rec.attr.qos;
    arregion <= rec.attr.region;
  endtask

  function automatic ura_addr_rec_t current_ar();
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

  initial begin
    arvalid = 1'b0;
    rready  = 1'b0;
    r_held  = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      // Nothing is accepted while in reset
      if (arready) tb_fail($sformatf("host %s: ARREADY high during reset", side_name(SIDE)));
      if (rvalid) tb_fail($sformatf("host %s: RVALID high during reset", side_name(SIDE)));
      if (bvalid) tb_fail($sformatf("host %s: BVALID high during reset", side_name(SIDE)));
      if (awready || wready) begin
        tb_fail($sformatf("host %s: AWREADY or WREADY high during reset", side_name(SIDE)));
      end
      commands.delete();
      rready <= 1'b0;
      r_held <= 1'b0;
      if (exit_read_armed) begin
        drive_ar(exit_read);
        arvalid <= 1'b1;
        exit_read_armed = 0;
      end else begin
        arvalid <= 1'b0;
      end
    end else begin
      // AR handshake and next request
      if (arvalid && arready) begin
        model.host_read(SIDE, current_ar(), link_down);
        issued++;
      end
      if (!arvalid || arready) begin
        if (commands.size() != 0 && model.host_outstanding(
                SIDE
            ) + ((arvalid && arready) ? 1 : 0) < max_outstanding &&
                ($urandom % 100) >= ar_gap_percent) begin
          drive_ar(commands.pop_front());
          arvalid <= 1'b1;
          if (probe_armed && probe_cycle == 0) probe_cycle = cycle + 1;
        end else begin
          arvalid <= 1'b0;
        end
      end

      // R beats
      if (r_held && (!rvalid || rid != r_held_id || rdata != r_held_data || rresp != r_held_resp ||
                     rlast != r_held_last)) begin
        tb_fail($sformatf(
                "host %s: R payload changed or RVALID dropped before RREADY", side_name(SIDE)));
      end
      if (rvalid && rready) model.host_beat(SIDE, rid, rdata, rresp, rlast);
      r_held <= rvalid && !rready;
      r_held_id <= rid;
      r_held_data <= rdata;
      r_held_resp <= rresp;
      r_held_last <= rlast;
      rready <= ($urandom % 100) >= r_stall_percent;

      if (bvalid) tb_fail($sformatf("host %s: BVALID with no write issued", side_name(SIDE)));
    end
  end

endmodule
