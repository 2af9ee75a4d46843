// AXI4-Stream sink on the stream output of one adapter
`timescale 1ps / 1ps
module ura_tb_stream_sink
  import ura_pkg::*;
  import ura_tb_pkg::*;
#(
    parameter int SIDE = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          tvalid,
    output logic                          tready,
    input  logic [URA_STRM_DATA_BITS-1:0] tdata,
    input  logic [URA_STRM_KEEP_BITS-1:0] tkeep,
    input  logic                          tlast,
    input  logic [URA_STRM_USER_BITS-1:0] tuser
);

  // Knobs
  int stall_percent = 0;

  longint unsigned beats = 0;
  longint unsigned bytes = 0;
  longint unsigned first_cycle = 0;
  longint unsigned last_cycle = 0;
  longint unsigned probe_cycle = 0;
  bit probe_armed = 0;

  // Previous cycle, for the stability check
  logic held;
  logic [URA_STRM_DATA_BITS-1:0] held_data;
  logic [URA_STRM_KEEP_BITS-1:0] held_keep;
  logic held_last;
  logic [URA_STRM_USER_BITS-1:0] held_user;

  initial begin
    tready = 1'b0;
    held   = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (tvalid) tb_fail($sformatf("stream sink %s: TVALID high during reset", side_name(SIDE)));
      tready <= (stall_percent == 0);
      held   <= 1'b0;
    end else begin
      if (held && (!tvalid || tdata != held_data || tkeep != held_keep || tlast != held_last ||
                   tuser != held_user)) begin
        tb_fail($sformatf(
                "stream sink %s: payload changed or TVALID dropped before TREADY", side_name(SIDE)));
      end
      if (tvalid && probe_armed && probe_cycle == 0) probe_cycle = cycle;
      if (tvalid && tready) begin
        model.sink_beat(SIDE, tdata, tkeep, tlast, tuser);
        if (beats == 0) first_cycle = cycle;
        last_cycle = cycle;
        beats++;
        bytes += longint'($countones(tkeep));
      end
      held <= tvalid && !tready;
      held_data <= tdata;
      held_keep <= tkeep;
      held_last <= tlast;
      held_user <= tuser;
      tready <= ($urandom % 100) >= stall_percent;
    end
  end

endmodule
