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
    // Write channels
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
  int aw_gap_percent = 0;
  int w_gap_percent = 0;
  int b_stall_percent = 0;
  int w_early_percent = 0;
  int max_outstanding = URA_AXI_OUTSTANDING;
  int max_write_outstanding = URA_AXI_OUTSTANDING;
  bit link_down = 0;

  // Commands waiting for AR or AW, and the accesses armed for the first cycle after reset
  ura_addr_rec_t commands[$];
  bit exit_read_armed = 0;
  ura_addr_rec_t exit_read;
  ura_tb_write write_commands[$];
  ura_tb_write w_bursts[$];
  ura_tb_write aw_current;
  bit exit_write_armed = 0;
  ura_tb_write exit_write;

  longint unsigned issued = 0;
  longint unsigned writes_issued = 0;
  longint unsigned w_beats = 0;
  ura_tb_probe ar_probe = new();
  ura_tb_probe aw_probe = new();
  ura_tb_probe w_probe = new();
  ura_tb_probe b_probe = new();
  ura_tb_probe r_probe = new();
  int write_peak = 0;

  // Previous cycle, for the stability checks
  logic r_held;
  logic [URA_AXI_ID_BITS-1:0] r_held_id;
  logic [URA_AXI_DATA_BITS-1:0] r_held_data;
  logic [1:0] r_held_resp;
  logic r_held_last;
  logic b_held;
  logic [URA_AXI_ID_BITS-1:0] b_held_id;
  logic [1:0] b_held_resp;

  function automatic void queue_read(ura_addr_rec_t rec);
    commands.push_back(rec);
  endfunction

  // Write data may go out ahead of its AW, in AW order
  function automatic void queue_write(ura_tb_write wr);
    wr.beats_sent = 0;
    wr.aw_done = 0;
    wr.w_queued = 0;
    write_commands.push_back(wr);
    if (($urandom % 100) < w_early_percent) begin
      foreach (write_commands[i]) begin
        if (!write_commands[i].w_queued) begin
          write_commands[i].w_queued = 1;
          w_bursts.push_back(write_commands[i]);
        end
      end
    end
  endfunction

  function automatic void arm_exit_read(ura_addr_rec_t rec);
    exit_read = rec;
    exit_read_armed = 1;
  endfunction

  function automatic void arm_exit_write(ura_tb_write wr);
    wr.beats_sent = 0;
    wr.aw_done = 0;
    wr.w_queued = 1;
    exit_write = wr;
    exit_write_armed = 1;
  endfunction

  function automatic void drop_commands();
    // Writes whose data is already offered stay, so W never changes under WVALID
    commands.delete();
    while (write_commands.size() != 0 && !write_commands[$].w_queued) begin
      void'(write_commands.pop_back());
    end
  endfunction

  function automatic bit idle();
    return commands.size() == 0 && !arvalid && model.host_outstanding(SIDE) == 0 &&
        write_commands.size() == 0 && !awvalid && !wvalid && w_bursts.size() == 0 &&
        model.host_writes_outstanding(SIDE) == 0;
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

  task automatic drive_aw(ura_addr_rec_t rec);
    awid <= rec.attr.id;
    awaddr <= rec.addr;
    awlen <= rec.attr.len;
    awsize <= rec.attr.size;
    awburst <= rec.attr.burst;
    awlock <= rec.attr.lock;
    awcache <= rec.attr.cache;
    awprot <= rec.attr.prot;
    awqos <= rec.attr.qos;
    awregion <= rec.attr.region;
  endtask

  task automatic drive_w(ura_tb_write wr);
    wdata <= wr.data[wr.beats_sent];
    wstrb <= wr.strb[wr.beats_sent];
    wlast <= (wr.beats_sent == int'(wr.rec.attr.len));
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
    awvalid = 1'b0;
    wvalid  = 1'b0;
    rready  = 1'b0;
    bready  = 1'b0;
    r_held  = 1'b0;
    b_held  = 1'b0;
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
      write_commands.delete();
      w_bursts.delete();
      rready <= 1'b0;
      bready <= 1'b0;
      r_held <= 1'b0;
      b_held <= 1'b0;
      if (exit_read_armed) begin
        drive_ar(exit_read);
        arvalid <= 1'b1;
        exit_read_armed = 0;
      end else begin
        arvalid <= 1'b0;
      end
      if (exit_write_armed) begin
        aw_current = exit_write;
        drive_aw(exit_write.rec);
        awvalid <= 1'b1;
        w_bursts.push_back(exit_write);
        drive_w(exit_write);
        wvalid <= 1'b1;
        exit_write_armed = 0;
      end else begin
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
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
          ar_probe.mark(1, cycle + 1);
        end else begin
          arvalid <= 1'b0;
        end
      end

      // AW handshake and next request
      if (awvalid && awready) begin
        model.host_write(SIDE, aw_current, link_down);
        writes_issued++;
        if (model.host_writes_outstanding(SIDE) > write_peak) begin
          write_peak = model.host_writes_outstanding(SIDE);
        end
      end
      if (!awvalid || awready) begin
        if (write_commands.size() != 0 && model.host_writes_outstanding(
                SIDE
            ) < max_write_outstanding && ($urandom % 100) >= aw_gap_percent) begin
          aw_current = write_commands.pop_front();
          drive_aw(aw_current.rec);
          awvalid <= 1'b1;
          if (!aw_current.w_queued) begin
            aw_current.w_queued = 1;
            w_bursts.push_back(aw_current);
          end
          aw_probe.mark(1, cycle + 1);
        end else begin
          awvalid <= 1'b0;
        end
      end

      // W beats, in AW order; the subordinate may take none before its AW
      if (wvalid && wready) begin
        ura_tb_write wr;
        wr = w_bursts[0];
        if (!wr.aw_done) begin
          tb_fail($sformatf(
                  "host %s: W beat %0d of write id %0d addr %h accepted before its AW",
                  side_name(
                      SIDE
                  ),
                  wr.beats_sent,
                  wr.rec.attr.id,
                  wr.rec.addr
                  ));
        end
        model.host_write_beat(SIDE, wr, wr.beats_sent);
        wr.beats_sent++;
        w_beats++;
        if (wr.beats_sent == int'(wr.rec.attr.len) + 1) void'(w_bursts.pop_front());
      end
      if (!wvalid || wready) begin
        if (w_bursts.size() != 0 && ($urandom % 100) >= w_gap_percent) begin
          drive_w(w_bursts[0]);
          wvalid <= 1'b1;
          w_probe.mark(1, cycle + 1);
        end else begin
          wvalid <= 1'b0;
        end
      end

      // R beats
      if (r_held && (!rvalid || rid != r_held_id || rdata != r_held_data || rresp != r_held_resp ||
                     rlast != r_held_last)) begin
        tb_fail($sformatf(
                "host %s: R payload changed or RVALID dropped before RREADY", side_name(SIDE)));
      end
      r_probe.mark(rvalid, cycle);
      if (rvalid && rready) model.host_beat(SIDE, rid, rdata, rresp, rlast);
      r_held <= rvalid && !rready;
      r_held_id <= rid;
      r_held_data <= rdata;
      r_held_resp <= rresp;
      r_held_last <= rlast;
      rready <= ($urandom % 100) >= r_stall_percent;

      // B responses
      if (b_held && (!bvalid || bid != b_held_id || bresp != b_held_resp)) begin
        tb_fail($sformatf(
                "host %s: B payload changed or BVALID dropped before BREADY", side_name(SIDE)));
      end
      b_probe.mark(bvalid, cycle);
      if (bvalid && bready) model.host_b(SIDE, bid, bresp);
      b_held <= bvalid && !bready;
      b_held_id <= bid;
      b_held_resp <= bresp;
      bready <= ($urandom % 100) >= b_stall_percent;
    end
  end

endmodule
