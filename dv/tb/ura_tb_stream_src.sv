// AXI4-Stream source on the stream input of one adapter
`timescale 1ps / 1ps
module ura_tb_stream_src
  import ura_pkg::*;
  import ura_tb_pkg::*;
#(
    parameter int SIDE = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          tvalid,
    input  logic                          tready,
    output logic [URA_STRM_DATA_BITS-1:0] tdata,
    output logic [URA_STRM_KEEP_BITS-1:0] tkeep,
    output logic                          tlast,
    output logic [URA_STRM_USER_BITS-1:0] tuser
);

  typedef struct {
    logic [URA_STRM_DATA_BITS-1:0] data;
    logic [URA_STRM_KEEP_BITS-1:0] keep;
    logic last;
    logic [URA_STRM_USER_BITS-1:0] user;
    bit first;
  } beat_t;

  // Knobs: sparse beats keep a random set of byte lanes, dense beats all of them
  int gap_percent = 0;
  bit sparse = 1;
  int null_beat_percent = 5;
  int null_last_percent = 3;
  bit link_down = 0;

  // Dense packets whose bytes forge lane words in their flits (training_lane -1: notice words only)
  bit forged = 0;
  int forged_training_lane = -1;

  beat_t beats[$];
  beat_t exit_beats[$];
  bit exit_armed = 0;
  ura_tb_packet packet;
  bit packet_open = 0;
  longint unsigned packets_sent = 0;
  longint unsigned bytes_sent = 0;
  longint unsigned beats_sent = 0;
  longint unsigned probe_cycle = 0;
  bit probe_armed = 0;

  function automatic bit idle();
    return beats.size() == 0 && !tvalid;
  endfunction

  // Beats of one packet of length data bytes
  function automatic void make_packet(int length, ref beat_t out[$]);
    beat_t beat;
    logic [63:0] stamp;
    int left, count, placed;
    stamp = {$urandom, $urandom};
    left = length;
    beat.first = 1;
    while (left > 0) begin
      for (int w = 0; w < URA_STRM_DATA_BITS / 32; w++) beat.data[32*w+:32] = $urandom;
      if (forged) begin
        for (int b = 0; b < URA_STRM_KEEP_BITS; b++) begin
          beat.data[8*b+:8] = forged_stream_byte(length - left + b, forged_training_lane);
        end
      end
      beat.user = beat.first ? stamp : {$urandom, $urandom};
      beat.keep = '0;
      if (!sparse) begin
        count = (left > 64) ? 64 : left;
        beat.keep = (count == 64) ? '1 : ((64'd1 << count) - 1);
      end else if (($urandom % 100) < null_beat_percent) begin
        count = 0;
      end else begin
        count = int'($urandom_range(1, (left > 64) ? 64 : left));
        placed = 0;
        while (placed < count) begin
          int lane;
          lane = int'($urandom_range(0, 63));
          if (!beat.keep[lane]) begin
            beat.keep[lane] = 1'b1;
            placed++;
          end
        end
      end
      left -= count;
      beat.last = (left == 0) && !(sparse && ($urandom % 100) < null_last_percent);
      out.push_back(beat);
      beat.first = 0;
    end
    if (!out[$].last) begin
      beat.keep = '0;
      beat.last = 1;
      beat.user = {$urandom, $urandom};
      out.push_back(beat);
    end
  endfunction

  function automatic void queue_packet(int length);
    make_packet(length, beats);
  endfunction

  // A packet with no kept bytes, in one or more beats
  function automatic void queue_empty_packet(int count);
    beat_t beat;
    beat.first = 1;
    beat.user = {$urandom, $urandom};
    for (int i = 0; i < count; i++) begin
      for (int w = 0; w < URA_STRM_DATA_BITS / 32; w++) beat.data[32*w+:32] = $urandom;
      beat.keep = '0;
      beat.last = (i == count - 1);
      beats.push_back(beat);
      beat.first = 0;
      beat.user = {$urandom, $urandom};
    end
  endfunction

  // A packet of given bytes in full beats, for tests that shape the payload
  function automatic void queue_data_packet(logic [7:0] data[$]);
    beat_t beat;
    int count;
    beat.first = 1;
    beat.user = {$urandom, $urandom};
    for (int start = 0; start < data.size(); start += URA_STRM_KEEP_BITS) begin
      count = (data.size() - start > URA_STRM_KEEP_BITS) ? URA_STRM_KEEP_BITS : data.size() - start;
      beat.data = '0;
      for (int i = 0; i < count; i++) beat.data[8*i+:8] = data[start+i];
      beat.keep = (count == URA_STRM_KEEP_BITS) ? '1 : ((64'd1 << count) - 1);
      beat.last = (start + count == data.size());
      beats.push_back(beat);
      beat.first = 0;
      beat.user = {$urandom, $urandom};
    end
  endfunction

  function automatic void arm_exit_packet(int length);
    exit_beats.delete();
    make_packet(length, exit_beats);
    exit_armed = 1;
  endfunction

  // Beats of a packet already started or offered stay, so that it ends with tlast
  function automatic void drop_packets();
    int keep_to;
    keep_to = -1;
    if (packet_open || tvalid) begin
      foreach (beats[i]) begin
        if (beats[i].last) begin
          keep_to = i;
          break;
        end
      end
    end
    while (beats.size() > keep_to + 1) void'(beats.pop_back());
  endfunction

  task automatic drive(beat_t beat);
    tdata <= beat.data;
    tkeep <= beat.keep;
    tlast <= beat.last;
    tuser <= beat.user;
  endtask

  initial begin
    tvalid = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (tready) tb_fail($sformatf("stream source %s: TREADY high during reset", side_name(SIDE)));
      beats.delete();
      packet_open = 0;
      if (exit_armed) begin
        beats = exit_beats;
        drive(beats[0]);
        tvalid <= 1'b1;
        exit_armed = 0;
      end else begin
        tvalid <= 1'b0;
      end
    end else begin
      if (tvalid && tready) begin
        beat_t beat;
        beat = beats.pop_front();

        // Read packet before it is set, because otherwise the simulator (5.052)
        // turns it into a local of this block and loses it between beats
        if (!beat.first && packet == null) begin
          tb_fail($sformatf("stream source %s: beat taken before any packet start", side_name(SIDE)));
        end
        if (beat.first) begin
          packet = model.stream_start(SIDE, beat.user, link_down);
          packet_open = 1;
        end
        for (int i = 0; i < URA_STRM_KEEP_BITS; i++) begin
          if (beat.keep[i]) packet.data.push_back(beat.data[8*i+:8]);
        end
        bytes_sent += longint'($countones(beat.keep));
        beats_sent++;
        if (beat.last) begin
          packet.complete = 1;
          packet_open = 0;
          packets_sent++;
        end
      end
      if (!tvalid || tready) begin
        if (beats.size() != 0 && ($urandom % 100) >= gap_percent) begin
          drive(beats[0]);
          tvalid <= 1'b1;
          if (probe_armed && probe_cycle == 0) probe_cycle = cycle + 1;
        end else begin
          tvalid <= 1'b0;
        end
      end
    end
  end

endmodule
