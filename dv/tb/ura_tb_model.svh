// Transaction-level reference model, included in ura_tb_pkg

// One write burst as the host issues it
class ura_tb_write;
  ura_addr_rec_t rec;
  logic [URA_AXI_DATA_BITS-1:0] data[$];
  logic [URA_AXI_STRB_BITS-1:0] strb[$];
  int beats_sent;
  bit w_queued;
  bit aw_done;
  bit may_fail;
  bit must_fail;
  longint unsigned issue_cycle;
endclass

// One W beat the far memory should see
typedef struct {
  logic [URA_AXI_DATA_BITS-1:0] data;
  logic [URA_AXI_STRB_BITS-1:0] strb;
  logic last;
  bit optional;
} w_expect_t;

// One stream packet: chunk bytes are the timestamp, then the data
class ura_tb_packet;
  int number;
  logic [63:0] timestamp;
  logic [7:0] data[$];
  bit complete;
  bit optional;
  bit dropped;
  longint unsigned first_cycle;
endclass

typedef struct {
  logic [URA_MSG_BITS-1:0] data;
  bit optional;
} msg_expect_t;

// Transaction-level reference model. Direction d carries traffic from side d
// to side 1-d, so a read from host d is an AR in direction d and its R beats
// return in direction 1-d.
class ura_tb_model;
  read_burst_t host_pending[SIDES][$];
  ar_expect_t manager_ar[SIDES][$];
  slot_expect_t wire_slots[SIDES][URA_NUM_CHAN][$];
  longint unsigned reads_done[SIDES];
  longint unsigned beats_checked[SIDES];
  longint unsigned slverr_reads[SIDES];
  longint unsigned ar_checked[SIDES];
  longint unsigned okay_deadline[SIDES];
  bit resp_varied = 0;
  longint unsigned r_resp_seen[4] = '{0, 0, 0, 0};
  longint unsigned b_resp_seen[4] = '{0, 0, 0, 0};
  bit link_lost[SIDES];

  // Writes: bursts at the host until their B, and what the far memory should see
  ura_tb_write host_writes[SIDES][$];
  ar_expect_t manager_aw[SIDES][$];
  w_expect_t manager_w[SIDES][$];
  bit manager_lost[SIDES];
  longint unsigned writes_done[SIDES];
  longint unsigned slverr_writes[SIDES];
  longint unsigned aw_checked[SIDES];
  longint unsigned w_checked[SIDES];
  longint unsigned w_null_beats[SIDES];

  // Stream, by direction: packets expected on the lanes and at the sink
  ura_tb_packet strm_wire[SIDES][$];
  ura_tb_packet strm_sink[SIDES][$];
  ura_tb_packet wire_packet[SIDES];
  bit wire_open[SIDES];
  int wire_byte[SIDES];
  ura_tb_packet sink_packet[SIDES];
  bit sink_open[SIDES];
  int sink_byte[SIDES];
  bit strm_lost[SIDES];
  int packet_number;
  longint unsigned packets_done[SIDES];
  longint unsigned packets_truncated[SIDES];
  longint unsigned packets_dropped[SIDES];
  longint unsigned stream_bytes[SIDES];
  longint unsigned chunks_checked[SIDES];

  // Messages, by direction
  msg_expect_t msg_expect[SIDES][$];
  bit msg_lost[SIDES];
  longint unsigned msgs_done[SIDES];
  longint unsigned msgs_dropped[SIDES];

  // Slot arrival on the lanes, for latency probes
  longint unsigned slot_cycle[SIDES][URA_NUM_CHAN];
  longint unsigned slot_beat[SIDES][URA_NUM_CHAN];
  int slot_offset[SIDES][URA_NUM_CHAN];
  bit slot_probe[SIDES][URA_NUM_CHAN];

  function new();
    for (int s = 0; s < SIDES; s++) begin
      reads_done[s] = 0;
      beats_checked[s] = 0;
      slverr_reads[s] = 0;
      ar_checked[s] = 0;
      okay_deadline[s] = '1;
      link_lost[s] = 0;
      manager_lost[s] = 0;
      writes_done[s] = 0;
      slverr_writes[s] = 0;
      aw_checked[s] = 0;
      w_checked[s] = 0;
      w_null_beats[s] = 0;
      wire_open[s] = 0;
      wire_byte[s] = 0;
      sink_open[s] = 0;
      sink_byte[s] = 0;
      strm_lost[s] = 0;
      packets_done[s] = 0;
      packets_truncated[s] = 0;
      packets_dropped[s] = 0;
      stream_bytes[s] = 0;
      chunks_checked[s] = 0;
      msg_lost[s] = 0;
      msgs_done[s] = 0;
      msgs_dropped[s] = 0;
      for (int c = 0; c < URA_NUM_CHAN; c++) slot_probe[s][c] = 0;
    end
    packet_number = 0;
  endfunction

  // Host side: a read was accepted at s_axi of side
  function void host_read(int side, ura_addr_rec_t rec, bit link_down);
    read_burst_t  burst;
    ar_expect_t   expect_ar;
    slot_expect_t expect_slot;
    burst.id = int'(rec.attr.id);
    burst.addr = rec.addr;
    burst.len = rec.attr.len;
    burst.size = rec.attr.size;
    burst.burst = rec.attr.burst;
    burst.beats_done = 0;
    burst.may_fail = link_lost[side];
    burst.must_fail = link_down;
    burst.failing = link_down;
    burst.issue_cycle = cycle;
    host_pending[side].push_back(burst);
    if (!link_down) begin
      expect_ar.rec = rec;
      expect_ar.optional = 0;
      manager_ar[side].push_back(expect_ar);
      expect_slot.slot = encode_addr(URA_CHAN_AR, rec);
      expect_slot.optional = 0;
      wire_slots[side][URA_CHAN_AR].push_back(expect_slot);
    end
  endfunction

  // Host side: one R beat seen at s_axi of side
  function void host_beat(int side, logic [7:0] id, logic [URA_AXI_DATA_BITS-1:0] data,
                          logic [1:0] resp, logic last);
    int index;
    int low, high;
    logic [63:0] addr;
    logic [ 7:0] expect_byte;
    index = -1;
    foreach (host_pending[side][i]) begin
      if (host_pending[side][i].id == int'(id)) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      tb_fail($sformatf("host %s: R beat with id %0d and no read outstanding", side_name(side), id
              ));
      return;
    end
    r_resp_seen[resp]++;
    begin
      read_burst_t burst;
      burst = host_pending[side][index];
      if (resp == RESP_OKAY && burst.may_fail && cycle > okay_deadline[side]) begin
        tb_fail($sformatf(
                "host %s: id %0d addr %h beat %0d OKAY after the link read DOWN",
                side_name(
                    side
                ),
                id,
                burst.addr,
                burst.beats_done
                ));
      end
      if (resp == RESP_SLVERR && (burst.may_fail || burst.must_fail)) begin
        burst.failing = 1;
      end else if (burst.failing) begin
        tb_fail($sformatf(
                "host %s: id %0d addr %h beat %0d resp %0d, expected SLVERR after an earlier SLVERR beat or while the link is down",
                side_name(
                    side
                ),
                id,
                burst.addr,
                burst.beats_done,
                resp
                ));
      end else if (resp != memory_read_resp(beat_address(burst.addr, burst.len, burst.size,
                                                         burst.burst, burst.beats_done))) begin
        tb_fail($sformatf(
                "host %s: id %0d addr %h beat %0d resp %0d, expected %0d",
                side_name(
                    side
                ),
                id,
                burst.addr,
                burst.beats_done,
                resp,
                memory_read_resp(beat_address(burst.addr, burst.len, burst.size, burst.burst,
                                              burst.beats_done))
                ));
      end else begin
        addr = beat_address(burst.addr, burst.len, burst.size, burst.burst, burst.beats_done);
        beat_lanes(addr, burst.size, low, high);
        for (int b = low; b <= high; b++) begin
          expect_byte = memory_byte(1 - side, {addr[63:4], 4'h0} + 64'(b));
          if (data[8*b+:8] != expect_byte) begin
            tb_fail($sformatf(
                    "host %s: id %0d addr %h beat %0d byte lane %0d expected %02x seen %02x",
                    side_name(
                        side
                    ),
                    id,
                    burst.addr,
                    burst.beats_done,
                    b,
                    expect_byte,
                    data[8*b+:8]
                    ));
          end
        end
      end
      if (last != (burst.beats_done == int'(burst.len))) begin
        tb_fail($sformatf(
                "host %s: id %0d addr %h beat %0d of %0d has RLAST %0d",
                side_name(
                    side
                ),
                id,
                burst.addr,
                burst.beats_done,
                int'(burst.len) + 1,
                last
                ));
      end
      beats_checked[side]++;
      burst.beats_done++;
      if (last) begin
        if (burst.failing) slverr_reads[side]++;
        reads_done[side]++;
        host_pending[side].delete(index);
      end else begin
        host_pending[side][index] = burst;
      end
    end
  endfunction

  function int host_outstanding(int side);
    return host_pending[side].size();
  endfunction

  // Reads outstanding when a link goes down may complete with SLVERR
  // Reads outstanding when a link goes down, and reads issued until it is
  // brought up again, may complete with SLVERR
  function void host_link_lost(int side);
    foreach (host_pending[side][i]) host_pending[side][i].may_fail = 1;
    link_lost[side] = 1;
  endfunction

  function void host_link_back(int side);
    link_lost[side] = 0;
  endfunction

  // Manager side: an AR seen at m_axi of side came from the far host
  function void manager_ar_seen(int side, ura_addr_rec_t rec);
    int dir;
    dir = 1 - side;
    forever begin
      if (manager_ar[dir].size() == 0) begin
        tb_fail($sformatf(
                "memory %s: AR id %0d addr %h with no read outstanding at host %s",
                side_name(
                    side
                ),
                rec.attr.id,
                rec.addr,
                side_name(
                    dir
                )
                ));
        return;
      end
      if (manager_ar[dir][0].rec == rec || !manager_ar[dir][0].optional) break;
      void'(manager_ar[dir].pop_front());
    end
    begin
      ar_expect_t expected;
      expected = manager_ar[dir].pop_front();
      if (expected.rec != rec) begin
        tb_fail($sformatf(
                "memory %s: AR %0d expected id %0d addr %h len %0d size %0d burst %0d attr %h, seen id %0d addr %h len %0d size %0d burst %0d attr %h",
                side_name(
                    side
                ),
                ar_checked[side],
                expected.rec.attr.id,
                expected.rec.addr,
                expected.rec.attr.len,
                expected.rec.attr.size,
                expected.rec.attr.burst,
                expected.rec.attr,
                rec.attr.id,
                rec.addr,
                rec.attr.len,
                rec.attr.size,
                rec.attr.burst,
                rec.attr
                ));
      end
    end
    ar_checked[side]++;
  endfunction

  // Manager side: memory of side returned an R beat into m_axi
  function void manager_beat(int side, ura_r_rec_t rec);
    slot_expect_t expect_slot;
    expect_slot.slot = encode_r(rec);
    expect_slot.optional = 0;
    wire_slots[side][URA_CHAN_R].push_back(expect_slot);
  endfunction

  // Everything in flight is forgotten when a side restarts, along with the
  // stream and message state of its own sink
  function void flush_side(int side);
    host_pending[side].delete();
    host_writes[side].delete();
    sink_open[side] = 0;
    foreach (strm_sink[1-side][i]) strm_sink[1-side][i].optional = 1;
    foreach (strm_sink[side][i]) strm_sink[side][i].optional = 1;
    foreach (strm_wire[side][i]) strm_wire[side][i].optional = 1;
    foreach (msg_expect[1-side][i]) msg_expect[1-side][i].optional = 1;
    foreach (msg_expect[side][i]) msg_expect[side][i].optional = 1;
  endfunction

  // In-flight expectations may or may not be met once a side resets
  function void make_optional();
    for (int d = 0; d < SIDES; d++) begin
      foreach (manager_ar[d][i]) manager_ar[d][i].optional = 1;
      foreach (manager_aw[d][i]) manager_aw[d][i].optional = 1;
      foreach (manager_w[d][i]) manager_w[d][i].optional = 1;
      for (int c = 0; c < URA_NUM_CHAN; c++) begin
        foreach (wire_slots[d][c][i]) wire_slots[d][c][i].optional = 1;
      end
    end
  endfunction

  function void flush_manager();
    for (int d = 0; d < SIDES; d++) begin
      manager_ar[d].delete();
      manager_aw[d].delete();
      manager_w[d].delete();
    end
  endfunction

  function void flush_wire();
    for (int d = 0; d < SIDES; d++) begin
      for (int c = 0; c < URA_NUM_CHAN; c++) wire_slots[d][c].delete();
      wire_open[d] = 0;
      strm_wire[d].delete();
    end
  endfunction

  // Link DOWN on both sides: every transfer in flight may be lost or cut short
  function void traffic_link_lost();
    for (int s = 0; s < SIDES; s++) begin
      host_link_lost(s);
      foreach (host_writes[s][i]) host_writes[s][i].may_fail = 1;
      manager_lost[s] = 1;
      strm_lost[s] = 1;
      msg_lost[s] = 1;
      foreach (strm_wire[s][i]) strm_wire[s][i].optional = 1;
      foreach (strm_sink[s][i]) strm_sink[s][i].optional = 1;
      foreach (msg_expect[s][i]) msg_expect[s][i].optional = 1;
    end
    make_optional();
  endfunction

  function void traffic_link_back();
    for (int s = 0; s < SIDES; s++) begin
      host_link_back(s);
      manager_lost[s] = 0;
      strm_lost[s] = 0;
      msg_lost[s] = 0;
    end
  endfunction

  // Writes -------------------------------------------------------------

  // Far memory answers DECERR for a fixed set of pages, so a response
  // travelling back is told apart from the SLVERR of a link that is DOWN
  function logic [1:0] memory_write_resp(logic [63:0] addr);
    if (resp_varied && addr[47:46] == 2'b01) return RESP_EXOKAY;
    return (addr[47:46] == 2'b11) ? 2'b11 : RESP_OKAY;
  endfunction

  // With resp_varied set, reads of those pages get DECERR on every beat, and
  // reads of pages with bits 47:46 at 01 get EXOKAY on the beats whose
  // address has bit 4 set, as do writes there. Otherwise every read beat is
  // OKAY.
  function logic [1:0] memory_read_resp(logic [63:0] addr);
    if (!resp_varied) return RESP_OKAY;
    if (addr[47:46] == 2'b11) return 2'b11;
    if (addr[47:46] == 2'b01 && addr[4]) return RESP_EXOKAY;
    return RESP_OKAY;
  endfunction

  // Host side: AW accepted at s_axi of side
  function void host_write(int side, ura_tb_write wr, bit link_down);
    ar_expect_t   expect_aw;
    slot_expect_t expect_slot;
    wr.aw_done = 1;
    host_writes[side].push_back(wr);
    wr.may_fail = link_lost[side];
    wr.must_fail = link_down;
    wr.issue_cycle = cycle;
    if (!link_down) begin
      expect_aw.rec = wr.rec;
      expect_aw.optional = link_lost[side];
      manager_aw[side].push_back(expect_aw);
      expect_slot.slot = encode_addr(URA_CHAN_AW, wr.rec);
      expect_slot.optional = link_lost[side];
      wire_slots[side][URA_CHAN_AW].push_back(expect_slot);
    end
  endfunction

  // Host side: W beat accepted at s_axi of side
  function void host_write_beat(int side, ura_tb_write wr, int beat);
    w_expect_t expect_w;
    slot_expect_t expect_slot;
    ura_w_rec_t rec;
    rec.data = wr.data[beat];
    rec.strb_n = ~wr.strb[beat];
    rec.last = (beat == int'(wr.rec.attr.len));
    if (wr.must_fail) return;
    expect_w.data = rec.data;
    expect_w.strb = wr.strb[beat];
    expect_w.last = rec.last;
    expect_w.optional = link_lost[side] || wr.may_fail;
    manager_w[side].push_back(expect_w);
    expect_slot.slot = encode_w(rec);
    expect_slot.optional = expect_w.optional;
    wire_slots[side][URA_CHAN_W].push_back(expect_slot);
  endfunction

  function int host_writes_outstanding(int side);
    return host_writes[side].size();
  endfunction

  // Host side: B seen at s_axi of side. The oldest write of that ID must have
  // sent its last beat.
  function void host_b(int side, logic [7:0] id, logic [1:0] resp);
    int index;
    ura_tb_write wr;
    logic [1:0] expected;
    b_resp_seen[resp]++;
    index = -1;
    foreach (host_writes[side][i]) begin
      if (host_writes[side][i].aw_done && host_writes[side][i].rec.attr.id == id) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      tb_fail($sformatf("host %s: B with id %0d and no write outstanding", side_name(side), id));
      return;
    end
    wr = host_writes[side][index];
    if (wr.beats_sent != int'(wr.rec.attr.len) + 1) begin
      tb_fail($sformatf(
              "host %s: B id %0d addr %h after %0d of %0d W beats",
              side_name(
                  side
              ),
              id,
              wr.rec.addr,
              wr.beats_sent,
              int'(wr.rec.attr.len) + 1
              ));
    end
    expected = memory_write_resp(wr.rec.addr);
    if (resp == RESP_SLVERR && (wr.may_fail || wr.must_fail)) begin
      slverr_writes[side]++;
    end else if (wr.must_fail) begin
      tb_fail($sformatf(
              "host %s: B id %0d addr %h resp %0d, expected SLVERR for a write issued while the link is down",
              side_name(
                  side
              ),
              id,
              wr.rec.addr,
              resp
              ));
    end else if (resp != expected) begin
      tb_fail($sformatf(
              "host %s: B id %0d addr %h resp %0d, expected %0d",
              side_name(
                  side
              ),
              id,
              wr.rec.addr,
              resp,
              expected
              ));
    end else if (wr.may_fail && cycle > okay_deadline[side]) begin
      tb_fail($sformatf(
              "host %s: B id %0d addr %h resp %0d after the link read DOWN",
              side_name(
                  side
              ),
              id,
              wr.rec.addr,
              resp
              ));
    end
    writes_done[side]++;
    host_writes[side].delete(index);
  endfunction

  // Manager side: AW seen at m_axi of side came from the far host
  function void manager_aw_seen(int side, ura_addr_rec_t rec);
    int dir;
    ar_expect_t expected;
    dir = 1 - side;
    forever begin
      if (manager_aw[dir].size() == 0) begin
        tb_fail($sformatf(
                "memory %s: AW id %0d addr %h with no write outstanding at host %s",
                side_name(
                    side
                ),
                rec.attr.id,
                rec.addr,
                side_name(
                    dir
                )
                ));
        return;
      end
      if (manager_aw[dir][0].rec == rec || !manager_aw[dir][0].optional) break;
      void'(manager_aw[dir].pop_front());
    end
    expected = manager_aw[dir].pop_front();
    if (expected.rec != rec) begin
      tb_fail($sformatf(
              "memory %s: AW %0d expected id %0d addr %h len %0d size %0d burst %0d attr %h, seen id %0d addr %h len %0d size %0d burst %0d attr %h",
              side_name(
                  side
              ),
              aw_checked[side],
              expected.rec.attr.id,
              expected.rec.addr,
              expected.rec.attr.len,
              expected.rec.attr.size,
              expected.rec.attr.burst,
              expected.rec.attr,
              rec.attr.id,
              rec.addr,
              rec.attr.len,
              rec.attr.size,
              rec.attr.burst,
              rec.attr
              ));
    end
    aw_checked[side]++;
  endfunction

  function bit w_matches(w_expect_t expected, logic [URA_AXI_DATA_BITS-1:0] data,
                         logic [URA_AXI_STRB_BITS-1:0] strb, logic last);
    if (expected.strb != strb || expected.last != last) return 0;
    for (int b = 0; b < AXI_BUS_BYTES; b++) begin
      if (strb[b] && expected.data[8*b+:8] != data[8*b+:8]) return 0;
    end
    return 1;
  endfunction

  // Manager side: W beat seen at m_axi of side. Returns 1 for a null beat
  // that finishes a burst after the link went DOWN.
  function bit manager_w_seen(int side, logic [URA_AXI_DATA_BITS-1:0] data,
                              logic [URA_AXI_STRB_BITS-1:0] strb, logic last);
    int dir, index;
    w_expect_t expected;
    dir = 1 - side;
    index = -1;
    foreach (manager_w[dir][i]) begin
      if (w_matches(manager_w[dir][i], data, strb, last)) begin
        index = i;
        break;
      end
      if (!manager_w[dir][i].optional) break;
    end
    if (index >= 0) begin
      for (int i = 0; i <= index; i++) void'(manager_w[dir].pop_front());
      w_checked[side]++;
      return 0;
    end
    if (strb == '0 && manager_lost[side]) begin
      w_null_beats[side]++;
      return 1;
    end
    if (manager_w[dir].size() == 0) begin
      tb_fail($sformatf(
              "memory %s: W beat strobes %h last %0d with no write data sent by host %s",
              side_name(
                  side
              ),
              strb,
              last,
              side_name(
                  dir
              )
              ));
      return 0;
    end
    expected = manager_w[dir][0];
    tb_fail($sformatf(
            "memory %s: W beat %0d expected data %h strobes %h last %0d, seen data %h strobes %h last %0d",
            side_name(
                side
            ),
            w_checked[side],
            expected.data,
            expected.strb,
            expected.last,
            data,
            strb,
            last
            ));
    return 0;
  endfunction

  // Manager side: memory of side gave a B into m_axi
  function void manager_b(int side, ura_b_rec_t rec);
    slot_expect_t expect_slot;
    expect_slot.slot = encode_b(rec);
    expect_slot.optional = manager_lost[side];
    wire_slots[side][URA_CHAN_B].push_back(expect_slot);
  endfunction

  // Stream ---------------------------------------------------------------

  // Source side: first beat of a packet accepted at s_axis of side
  function ura_tb_packet stream_start(int side, logic [63:0] timestamp, bit link_down);
    ura_tb_packet packet;
    packet = new();
    packet.number = packet_number++;
    packet.timestamp = timestamp;
    packet.complete = 0;
    packet.optional = strm_lost[side];
    packet.dropped = link_down;
    packet.first_cycle = cycle;
    if (link_down) begin
      packets_dropped[side]++;
    end else begin
      strm_wire[side].push_back(packet);
      strm_sink[side].push_back(packet);
    end
    return packet;
  endfunction

  function int stream_pending(int dir);
    int count;
    count = 0;
    foreach (strm_sink[dir][i]) if (!strm_sink[dir][i].optional) count++;
    return count;
  endfunction

  function logic [7:0] chunk_byte(ura_tb_packet packet, int position);
    if (position < 8) return packet.timestamp[8*position+:8];
    return packet.data[position-8];
  endfunction

  function int chunk_length(ura_tb_packet packet);
    return packet.data.size() + 8;
  endfunction

  // Lanes: a stream slot of direction dir, checked for its layout and for the
  // chunk bytes it carries
  function void wire_stream_slot(int dir, logic [URA_PAYLOAD_BITS-1:0] bits, int length,
                                 int payload, string where);
    logic [3:0] slot_type;
    logic [21:0] control;
    bit sop, eop;
    int count, split, start, bytes;
    logic [7:0] seen;
    slot_type = bits[3:0];
    control = '0;
    case (slot_type)
      URA_SLOT_STRM_MID: begin
        start = 8;
        bytes = payload - 1;
        sop = 0;
        eop = 0;
        split = 0;
      end
      URA_SLOT_STRM_FIRST: begin
        control[8:0] = bits[12:4];
        start = 16;
        bytes = payload - 2;
        sop = 1;
        eop = 0;
        split = 0;
        if (!control[8] || bits[15:13] != '0) begin
          tb_fail($sformatf("%s: first chunk slot header %h without sop alone", where, bits[15:0]));
        end
      end
      URA_SLOT_STRM_LAST: begin
        control[15:0] = bits[19:4];
        start = 24;
        count = int'(control[15:10]);
        bytes = count;
        sop = control[8];
        eop = control[9];
        split = 0;
        if (!eop || sop || count == 0 || count > payload - 3 || bits[23:20] != '0) begin
          tb_fail($sformatf(
                  "%s: last chunk slot header %h: eop %0d sop %0d count %0d", where, bits[23:0],
                  eop, sop, count));
        end
      end
      default: begin
        control = bits[25:4];
        start = 32;
        count = int'(control[15:10]);
        bytes = count;
        sop = control[8];
        eop = control[9];
        split = int'(control[21:16]);
        if (count == 0 || count > payload - 4 || bits[31:26] != '0 || (sop && split >= count)) begin
          tb_fail($sformatf(
                  "%s: full-control chunk slot header %h: sop %0d eop %0d count %0d split %0d",
                  where, bits[31:0], sop, eop, count, split));
        end
      end
    endcase
    if (control[7:0] != 8'h00) begin
      tb_fail($sformatf("%s: chunk byte 56 field %02x in a slot of type %0d", where, control[7:0],
                        slot_type));
    end
    if (length != bytes + start / 8) begin
      tb_fail($sformatf("%s: chunk slot type %0d length %0d with %0d chunk bytes", where,
                        slot_type, length, bytes));
    end
    chunks_checked[dir]++;

    // Bytes before split end the open packet
    for (int i = 0; i < bytes; i++) begin
      if (sop && i == split) begin
        if (wire_open[dir]) begin
          tb_fail($sformatf(
                  "%s: packet %0d still open at chunk byte %0d where the next packet starts, %0d of %0d chunk bytes sent",
                  where, wire_packet[dir].number, i, wire_byte[dir], chunk_length(wire_packet[dir])));
        end
        wire_packet[dir] = find_wire_packet(dir, bits, start, i, bytes, where);
        if (wire_packet[dir] == null) return;
        wire_open[dir] = 1;
        wire_byte[dir] = 0;
      end
      if (!wire_open[dir]) begin
        tb_fail($sformatf("%s: chunk type %0d byte %0d with no packet open", where, slot_type, i));
        return;
      end
      if (wire_byte[dir] >= chunk_length(wire_packet[dir])) begin
        tb_fail($sformatf(
                "%s: packet %0d continues past its %0d data bytes", where,
                wire_packet[dir].number, wire_packet[dir].data.size()));
        return;
      end
      seen = bits[start+8*i+:8];
      if (seen != chunk_byte(wire_packet[dir], wire_byte[dir])) begin
        tb_fail($sformatf(
                "%s: packet %0d chunk byte %0d (slot type %0d byte %0d) expected %02x seen %02x",
                where, wire_packet[dir].number, wire_byte[dir], slot_type, i,
                chunk_byte(wire_packet[dir], wire_byte[dir]), seen));
      end
      wire_byte[dir]++;
      if (wire_byte[dir] == chunk_length(wire_packet[dir]) && wire_packet[dir].complete) begin
        bit ends_here;
        ends_here = (eop && i == bytes - 1) || (sop && i == split - 1);
        if (!ends_here) begin
          tb_fail($sformatf(
                  "%s: packet %0d ends at chunk byte %0d of a type %0d slot with no eop or split there",
                  where, wire_packet[dir].number, i, slot_type));
        end
        wire_open[dir] = 0;
        if (strm_wire[dir].size() != 0 && strm_wire[dir][0] == wire_packet[dir]) begin
          void'(strm_wire[dir].pop_front());
        end
      end
    end
    if (wire_open[dir] && eop) begin
      tb_fail($sformatf(
              "%s: eop after %0d of %0d chunk bytes of packet %0d", where, wire_byte[dir],
              chunk_length(wire_packet[dir]), wire_packet[dir].number));
    end
  endfunction

  // The packet whose timestamp starts at chunk byte at; packets lost to a
  // reset or DOWN ahead of it are passed over
  function ura_tb_packet find_wire_packet(int dir, logic [URA_PAYLOAD_BITS-1:0] bits, int start,
                                          int at, int bytes, string where);
    logic [63:0] stamp;
    if (at + 8 > bytes) begin
      tb_fail($sformatf("%s: timestamp at chunk byte %0d does not fit a chunk of %0d", where, at,
                        bytes));
      return null;
    end
    stamp = bits[start+8*at+:64];
    while (strm_wire[dir].size() != 0) begin
      if (strm_wire[dir][0].timestamp == stamp) return strm_wire[dir][0];
      if (!strm_wire[dir][0].optional) break;
      void'(strm_wire[dir].pop_front());
    end
    tb_fail($sformatf(
            "%s: packet with timestamp %h on the lanes, expected %s", where, stamp,
            strm_wire[dir].size() == 0 ? "none" :
            $sformatf("packet %0d with timestamp %h", strm_wire[dir][0].number,
                      strm_wire[dir][0].timestamp)));
    return null;
  endfunction

  // Sink side: one beat seen at m_axis of side
  function void sink_beat(int side, logic [URA_STRM_DATA_BITS-1:0] data,
                          logic [URA_STRM_KEEP_BITS-1:0] keep, logic last,
                          logic [URA_STRM_USER_BITS-1:0] user);
    int dir, kept;
    ura_tb_packet packet;
    dir = 1 - side;
    if (!sink_open[side]) begin
      while (strm_sink[dir].size() != 0) begin
        if (strm_sink[dir][0].timestamp == user || !strm_sink[dir][0].optional) break;
        void'(strm_sink[dir].pop_front());
      end
      if (strm_sink[dir].size() == 0 || strm_sink[dir][0].timestamp != user) begin
        tb_fail($sformatf(
                "sink %s: packet with timestamp %h, expected %s", side_name(side), user,
                strm_sink[dir].size() == 0 ? "none" :
                $sformatf("packet %0d with timestamp %h", strm_sink[dir][0].number,
                          strm_sink[dir][0].timestamp)));
        return;
      end
      sink_packet[side] = strm_sink[dir][0];
      sink_open[side] = 1;
      sink_byte[side] = 0;
    end
    packet = sink_packet[side];
    if (user != packet.timestamp) begin
      tb_fail($sformatf(
              "sink %s: packet %0d beat at byte %0d tuser %h, expected timestamp %h",
              side_name(side), packet.number, sink_byte[side], user, packet.timestamp));
    end
    kept = $countones(keep);
    if (keep != ((kept == 64) ? '1 : ((64'd1 << kept) - 1))) begin
      tb_fail($sformatf("sink %s: packet %0d tkeep %h not packed from byte 0", side_name(side),
                        packet.number, keep));
    end
    if (!last && kept != 64) begin
      tb_fail($sformatf(
              "sink %s: packet %0d beat at byte %0d holds %0d bytes without tlast",
              side_name(side), packet.number, sink_byte[side], kept));
    end
    // The beat that closes a packet cut by DOWN or reset holds one zero byte
    if (last && kept == 1 && data[7:0] == 8'h00 && packet.optional &&
        (sink_byte[side] >= packet.data.size() || packet.data[sink_byte[side]] != 8'h00)) begin
      packets_truncated[dir]++;
      packets_done[dir]++;
      sink_open[side] = 0;
      if (strm_sink[dir].size() != 0 && strm_sink[dir][0] == packet) void'(strm_sink[dir].pop_front());
      return;
    end
    for (int i = 0; i < kept; i++) begin
      if (sink_byte[side] + i >= packet.data.size()) begin
        tb_fail($sformatf(
                "sink %s: packet %0d byte %0d beyond the %0d bytes sent", side_name(side),
                packet.number, sink_byte[side] + i, packet.data.size()));
        return;
      end
      if (data[8*i+:8] != packet.data[sink_byte[side]+i]) begin
        tb_fail($sformatf(
                "sink %s: packet %0d byte %0d expected %02x seen %02x", side_name(side),
                packet.number, sink_byte[side] + i, packet.data[sink_byte[side]+i],
                data[8*i+:8]));
      end
    end
    sink_byte[side] += kept;
    stream_bytes[dir] += longint'(kept);
    if (last) begin
      if (!packet.complete || sink_byte[side] != packet.data.size()) begin
        if (packet.optional) begin
          packets_truncated[dir]++;
        end else begin
          tb_fail($sformatf(
                  "sink %s: packet %0d tlast after %0d of %0d bytes", side_name(side),
                  packet.number, sink_byte[side], packet.data.size()));
        end
      end
      packets_done[dir]++;
      sink_open[side] = 0;
      if (strm_sink[dir].size() != 0 && strm_sink[dir][0] == packet) void'(strm_sink[dir].pop_front());
    end else if (packet.complete && sink_byte[side] >= packet.data.size()) begin
      tb_fail($sformatf("sink %s: packet %0d has no tlast after its %0d bytes", side_name(side),
                        packet.number, packet.data.size()));
    end
  endfunction

  // Messages -------------------------------------------------------------

  function void message_in(int side, logic [URA_MSG_BITS-1:0] data, bit link_down);
    msg_expect_t  expected;
    slot_expect_t expect_slot;
    ura_msg_rec_t rec;
    if (link_down) begin
      msgs_dropped[side]++;
      return;
    end
    expected.data = data;
    expected.optional = msg_lost[side];
    msg_expect[side].push_back(expected);
    rec.data = data;
    expect_slot.slot = encode_msg(rec);
    expect_slot.optional = msg_lost[side];
    wire_slots[side][URA_CHAN_MSG].push_back(expect_slot);
  endfunction

  function void message_out(int side, logic [URA_MSG_BITS-1:0] data);
    int dir;
    dir = 1 - side;
    while (msg_expect[dir].size() != 0) begin
      if (msg_expect[dir][0].data == data || !msg_expect[dir][0].optional) break;
      void'(msg_expect[dir].pop_front());
    end
    if (msg_expect[dir].size() == 0 || msg_expect[dir][0].data != data) begin
      tb_fail($sformatf(
              "message sink %s: data %h, expected %s", side_name(side), data,
              msg_expect[dir].size() == 0 ? "none" : $sformatf("%h", msg_expect[dir][0].data)));
      return;
    end
    void'(msg_expect[dir].pop_front());
    msgs_done[dir]++;
  endfunction

  function int messages_pending(int dir);
    int count;
    count = 0;
    foreach (msg_expect[dir][i]) if (!msg_expect[dir][i].optional) count++;
    return count;
  endfunction

  // Lanes: a slot of channel chan finished in a DATA flit of direction dir
  function void slot_seen(int dir, int chan, int offset, longint unsigned beat,
                          longint unsigned first_cycle);
    if (slot_probe[dir][chan]) begin
      slot_probe[dir][chan] = 0;
      slot_cycle[dir][chan] = first_cycle;
      slot_beat[dir][chan] = beat;
      slot_offset[dir][chan] = offset;
    end
  endfunction
endclass
