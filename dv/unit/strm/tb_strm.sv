// Unit testbench of the stream front ends, input feeding output
`timescale 1ns / 1ps

module tb_strm;
  import ura_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned STAMP_BYTES = 8;
  localparam int unsigned CHUNK_BYTES = 57;
  localparam int unsigned MAX_PACKET = 4096;
  localparam int unsigned DRAIN_TIMEOUT = 200000;
  localparam int unsigned QUIET_CYCLES = 64;
  localparam real GOODPUT_TARGET = 0.95;
  localparam real RECORD_RATE_TARGET = 0.95;
  localparam real BEAT_RATE_TARGET = 0.95;
  localparam int unsigned IDLE_CYCLES = 8;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned checks;
  longint unsigned cycle;

  // DUT signals
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [URA_STRM_DATA_BITS-1:0] s_axis_tdata;
  logic [URA_STRM_KEEP_BITS-1:0] s_axis_tkeep;
  logic s_axis_tlast;
  logic [URA_STRM_USER_BITS-1:0] s_axis_tuser;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [URA_STRM_DATA_BITS-1:0] m_axis_tdata;
  logic [URA_STRM_KEEP_BITS-1:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [URA_STRM_USER_BITS-1:0] m_axis_tuser;
  logic in_rec_valid;
  ura_strm_rec_t in_rec;
  logic in_rec_ready;
  logic out_rec_valid;
  ura_strm_rec_t out_rec;
  logic out_rec_ready;
  ura_fec_e fec_mode;
  logic down_in;
  logic down_out;
  logic [1:0] strm_in_drops;
  logic [1:0] strm_out_drops;
  logic strm_out_trunc;

  ura_prt_strm_in u_in (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .prt_vc_strm_valid_t1(in_rec_valid),
      .prt_vc_strm_rec_t1(in_rec),
      .vc_prt_strm_ready_t1(in_rec_ready),
      .lan_all_fec_mode(fec_mode),
      .lan_all_down(down_in),
      .strm_in_drops(strm_in_drops)
  );

  ura_prt_strm_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .vc_prt_strm_valid_r6(out_rec_valid),
      .vc_prt_strm_rec_r6(out_rec),
      .prt_vc_strm_ready_r6(out_rec_ready),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .lan_all_fec_mode(fec_mode),
      .lan_all_down(down_out),
      .strm_out_trunc(strm_out_trunc),
      .strm_out_drops(strm_out_drops)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string reason);
    $display("FAIL strm %s", reason);
    $fatal(1, "FAIL strm %s", reason);
  endtask

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  // Expected packets, indexed by the id in the low half of the stamp
  typedef logic [7:0] bytes_t[$];
  bytes_t exp_data[int];
  logic [63:0] exp_stamp[int];
  bit may_lose[int];
  bit got[int];
  bit rec_ok[int];
  int rec_seen_in[int];
  int rec_seen_out[int];
  bit started[int];
  int next_id;
  logic [31:0] stamp_tag;

  // Traffic knobs
  int unsigned src_rate;
  int unsigned sink_rate;
  int unsigned vc_rate;
  int unsigned hop_rate;
  int unsigned hop_delay;
  int unsigned keep_style;

  // Source beats
  typedef struct packed {
    logic [URA_STRM_DATA_BITS-1:0] data;
    logic [URA_STRM_KEEP_BITS-1:0] keep;
    logic last;
    logic [URA_STRM_USER_BITS-1:0] user;
    logic [31:0] id;
  } beat_t;

  beat_t beat_q[$];

  function automatic logic [URA_STRM_KEEP_BITS-1:0] random_keep(int unsigned style);
    logic [URA_STRM_KEEP_BITS-1:0] keep;
    int unsigned pick;
    pick = (style == 0) ? $urandom_range(5, 0) : style;
    case (pick)
      1: keep = '1;
      2: keep = {$urandom, $urandom};
      3: keep = '0;
      4: keep = {$urandom, $urandom} & {$urandom, $urandom};
      5: keep = URA_STRM_KEEP_BITS'({$urandom, $urandom}) << $urandom_range(63, 0);
      6: keep = 64'h0101_0101_0101_0101;
      default: keep = chance(50) ? '1 : {$urandom, $urandom} | {$urandom, $urandom};
    endcase
    return keep;
  endfunction

  // Queue one packet of len bytes as beats with the current keep style
  task automatic make_packet(int id, int len);
    int left;
    int pos;
    beat_t beat;
    bytes_t body;
    logic [URA_STRM_KEEP_BITS-1:0] keep;
    int kept;
    for (int i = 0; i < len; i++) body.push_back(8'($urandom));
    exp_data[id] = body;
    exp_stamp[id] = {stamp_tag ^ 32'($urandom), 32'(id)};
    may_lose[id] = 1'b0;
    got[id] = 1'b0;
    rec_ok[id] = 1'b0;
    rec_seen_in[id] = 0;
    rec_seen_out[id] = 0;
    started[id] = 1'b0;
    left = len;
    pos = 0;
    do begin
      keep = random_keep(keep_style);
      kept = $countones(keep);
      if (kept >= left) begin
        for (int b = BEAT_BYTES - 1; b >= 0 && kept > left; b--) begin
          if (keep[b]) begin
            keep[b] = 1'b0;
            kept--;
          end
        end
      end
      beat.data = {16{$urandom}};
      beat.keep = keep;
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (keep[b]) begin
          beat.data[8*b+:8] = body[pos];
          pos++;
        end
      end
      left -= kept;
      beat.last = (left == 0) && !(keep_style == 0 && chance(5));
      beat.user = chance(50) ? exp_stamp[id] : 64'($urandom);
      beat.id   = 32'(id);
      beat_q.push_back(beat);
    end while (!beat.last);
  endtask

  // Packets are built in one place, in request order. A single call site
  // stops the simulator from inlining the builder into every test.
  int req_id_q [$];
  int req_len_q[$];

  function automatic int request(int len);
    int id;
    id = next_id++;
    req_id_q.push_back(id);
    req_len_q.push_back(len);
    exp_stamp[id] = '0;
    may_lose[id]  = 1'b0;
    return id;
  endfunction

  always @(posedge clk) begin
    while (req_id_q.size() != 0) begin
      make_packet(req_id_q.pop_front(), req_len_q.pop_front());
    end
  end

  // AXI4-Stream source
  logic src_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
      src_first = 1'b1;
    end else begin
      if (s_axis_tvalid && s_axis_tready) begin
        if (src_first) started[int'(beat_q[0].id)] = 1'b1;
        src_first = beat_q[0].last;
        void'(beat_q.pop_front());
      end
      if (!(s_axis_tvalid && !s_axis_tready)) begin
        if (beat_q.size() != 0 && chance(src_rate)) begin
          s_axis_tvalid <= 1'b1;
          s_axis_tdata  <= beat_q[0].data;
          s_axis_tkeep  <= beat_q[0].keep;
          s_axis_tlast  <= beat_q[0].last;
          s_axis_tuser  <= src_first ? exp_stamp[int'(beat_q[0].id)] : beat_q[0].user;
        end else begin
          s_axis_tvalid <= 1'b0;
          s_axis_tdata  <= {16{$urandom}};
        end
      end
    end
  end

  // Record hop with random delay, emptied while the output side is down
  typedef struct packed {
    ura_strm_rec_t rec;
    longint unsigned due;
    logic [31:0] id_head;
    logic [31:0] id_new;
  } hop_t;

  hop_t hop_q[$];
  int unsigned slot_bytes;
  int unsigned data_bytes;
  int unsigned rec_count;
  int unsigned join_count;
  int unsigned full_count;
  int unsigned out_offer_count;
  int unsigned out_take_count;
  longint unsigned rec_first_cycle;
  longint unsigned rec_last_cycle;
  bit measure;

  // Reference decode of the record stream, written from the slot rules
  bytes_t cur_data;
  logic [63:0] cur_stamp;
  bit cur_open;
  int last_rec_id;

  task automatic close_rec_packet();
    int id;
    id = int'(cur_stamp[31:0]);
    if (!exp_stamp.exists(id) || exp_stamp[id] != cur_stamp)
      fail($sformatf("record stream stamp %h unknown", cur_stamp));
    if (id <= last_rec_id) fail($sformatf("record stream packet %0d out of order", id));
    if (cur_data != exp_data[id])
      fail($sformatf(
           "record stream packet %0d differs (%0d bytes, expected %0d)",
           id,
           cur_data.size(),
           exp_data[id].size()
           ));
    for (int skip = last_rec_id + 1; skip < id; skip++) begin
      if (!may_lose[skip]) fail($sformatf("record stream lost packet %0d", skip));
    end
    last_rec_id = id;
    rec_ok[id] = 1'b1;
    cur_open = 1'b0;
    checks++;
  endtask

  task automatic decode_record(ura_strm_rec_t rec, output int id_head, output int id_new);
    int payload;
    int size;
    int split;
    logic [7:0] bytes[CHUNK_BYTES];
    payload = (fec_mode == URA_FEC_SSC3) ? 52 : 58;
    for (int k = 0; k < CHUNK_BYTES; k++) bytes[k] = rec.data[8*k+:8];
    id_head = cur_open ? int'(cur_stamp[31:0]) : -1;
    id_new  = -1;
    if (rec.count != 0) begin
      size = int'(rec.count);
    end else begin
      if (rec.eop || (rec.sop && rec.split != 0)) fail("full chunk with eop or split");
      size = rec.sop ? payload - 2 : payload - 1;
    end

    // Slot length from the default layouts
    if (rec.sop && rec.split != 0) join_count++;
    if (rec.count == 0 || (rec.eop && !rec.sop && size == payload - 3) || size == payload - 4)
      full_count++;
    if (rec.count == 0) begin
      slot_bytes += payload;
    end else if (rec.eop && !rec.sop) begin
      if (size > payload - 3) fail($sformatf("last chunk of %0d bytes", size));
      slot_bytes += 3 + size;
    end else begin
      if (size > payload - 4) fail($sformatf("full-control chunk of %0d bytes", size));
      slot_bytes += 4 + size;
    end
    if (rec.split != 0 && !rec.sop) fail("split without sop");
    for (int k = size; k < CHUNK_BYTES; k++) begin
      if (bytes[k] != 8'h00) fail("chunk byte beyond count not zero");
    end

    if (!rec.sop) begin
      if (!cur_open) fail("chunk continues no packet");
      for (int k = 0; k < size; k++) cur_data.push_back(bytes[k]);
      data_bytes += size;
      if (rec.eop) close_rec_packet();
    end else begin
      split = int'(rec.split);
      if (split != 0 && !cur_open) fail("split with no open packet");
      if (split == 0 && cur_open) fail("packet left open before a new one");
      if (split + STAMP_BYTES > size) fail("stamp not inside its chunk");
      for (int k = 0; k < split; k++) cur_data.push_back(bytes[k]);
      if (cur_open) close_rec_packet();
      for (int k = 0; k < STAMP_BYTES; k++) cur_stamp[8*k+:8] = bytes[split+k];
      cur_data = {};
      for (int k = split + STAMP_BYTES; k < size; k++) cur_data.push_back(bytes[k]);
      data_bytes += size - STAMP_BYTES;
      cur_open = 1'b1;
      id_new   = int'(cur_stamp[31:0]);
      if (rec.eop) close_rec_packet();
    end
  endtask

  always @(posedge clk) begin
    int id_head;
    int id_new;
    if (!rst_n) begin
      in_rec_ready  <= 1'b0;
      out_rec_valid <= 1'b0;
      hop_q = {};
    end else begin
      if (in_rec_valid && in_rec_ready) begin
        decode_record(in_rec, id_head, id_new);
        if (id_head >= 0) rec_seen_in[id_head]++;
        if (id_new >= 0) rec_seen_in[id_new]++;
        if (measure) begin
          if (rec_count == 0) rec_first_cycle = cycle;
          rec_last_cycle = cycle;
          rec_count++;
        end
        hop_q.push_back('{rec: in_rec, due: cycle + 64'($urandom_range(hop_delay, 0)),
                        id_head: 32'(id_head), id_new: 32'(id_new)});
      end
      if (down_in) begin
        cur_open = 1'b0;
        cur_data = {};
      end
      in_rec_ready <= chance(vc_rate);

      if (measure && out_rec_valid) begin
        out_offer_count++;
        if (out_rec_ready) out_take_count++;
      end
      if (out_rec_valid && out_rec_ready) begin
        if (int'(hop_q[0].id_head) >= 0) rec_seen_out[int'(hop_q[0].id_head)]++;
        if (int'(hop_q[0].id_new) >= 0) rec_seen_out[int'(hop_q[0].id_new)]++;
        void'(hop_q.pop_front());
      end
      if (down_out) begin
        hop_q = {};
        out_rec_valid <= 1'b0;
      end else if (!(out_rec_valid && !out_rec_ready)) begin
        if (hop_q.size() != 0 && hop_q[0].due <= cycle && chance(hop_rate)) begin
          out_rec_valid <= 1'b1;
          out_rec <= hop_q[0].rec;
        end else begin
          out_rec_valid <= 1'b0;
        end
      end
    end
  end

  // AXI4-Stream sink
  bytes_t rx_data;
  logic [63:0] rx_stamp;
  bit rx_open;
  int last_rx_id;
  int truncated;
  int ambiguous;
  int trunc_pulses;
  int drop_pulses;
  int out_drop_pulses;
  longint unsigned last_rx_cycle;

  task automatic close_rx_packet();
    int id;
    bit exact;
    bit trunc_form;
    id = int'(rx_stamp[31:0]);
    if (!exp_stamp.exists(id) || exp_stamp[id] != rx_stamp)
      fail($sformatf("output stamp %h unknown", rx_stamp));
    if (id <= last_rx_id) fail($sformatf("output packet %0d out of order or repeated", id));
    for (int skip = last_rx_id + 1; skip < id; skip++) begin
      if (!may_lose[skip]) fail($sformatf("output lost packet %0d", skip));
    end
    exact = (rx_data == exp_data[id]);
    trunc_form = (rx_data.size() % BEAT_BYTES == 1) && (rx_data.size() > 1)
        && (rx_data[rx_data.size()-1] == 8'h00) && (rx_data.size() <= exp_data[id].size());
    if (trunc_form) begin
      for (int k = 0; k < rx_data.size() - 1; k++) begin
        if (rx_data[k] != exp_data[id][k]) trunc_form = 1'b0;
      end
    end
    if (exact && trunc_form && may_lose[id]) begin
      ambiguous++;
    end else if (!exact && trunc_form && may_lose[id]) begin
      truncated++;
    end else if (!exact) begin
      fail($sformatf(
           "output packet %0d differs (%0d bytes, expected %0d)",
           id,
           rx_data.size(),
           exp_data[id].size()
           ));
    end
    got[id] = 1'b1;
    last_rx_id = id;
    rx_open = 1'b0;
    checks++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axis_tready <= 1'b0;
    end else begin
      if (strm_out_trunc) trunc_pulses++;
      drop_pulses += int'(strm_in_drops);
      out_drop_pulses += int'(strm_out_drops);
      if (m_axis_tvalid && m_axis_tready) begin
        last_rx_cycle = cycle;
        if (!rx_open) begin
          rx_data  = {};
          rx_stamp = m_axis_tuser;
          rx_open  = 1'b1;
        end else if (m_axis_tuser != rx_stamp) begin
          fail("stamp changed inside a packet");
        end
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (m_axis_tkeep[b]) rx_data.push_back(m_axis_tdata[8*b+:8]);
        end
        if (!m_axis_tlast && m_axis_tkeep != '1) fail("short beat before tlast");
        if (m_axis_tlast && m_axis_tkeep == '0 && rx_data.size() != 0)
          fail("empty last beat after data");
        if ((m_axis_tkeep & (m_axis_tkeep + 1'b1)) != '0) fail("tkeep not contiguous");
        checks++;
        if (m_axis_tlast) close_rx_packet();
      end
      m_axis_tready <= chance(sink_rate);
    end
  end

  // Link-down marks every packet in flight as one that may be lost
  always @(posedge clk) begin
    if (rst_n && (down_in || down_out)) begin
      int upto;
      upto = (beat_q.size() != 0) ? int'(beat_q[0].id) : next_id - 1;
      for (int id = last_rx_id + 1; id <= upto; id++) may_lose[id] = 1'b1;
      if (rx_open) may_lose[int'(rx_stamp[31:0])] = 1'b1;
    end
  end

  // Latency probe on an idle pair
  bit probe;
  longint unsigned probe_beat;
  longint unsigned probe_rec;
  longint unsigned probe_hop;
  longint unsigned probe_out;
  int probe_bytes;
  localparam int unsigned OUT_LATENCY_LIMIT = 2;

  // Data bytes a record adds on an idle pair, where no record is a join
  function automatic int probe_rec_bytes(ura_strm_rec_t rec);
    int size;
    size = (rec.count != 0) ? int'(rec.count) :
        ((fec_mode == URA_FEC_SSC3) ? 52 : 58) - (rec.sop ? 2 : 1);
    return rec.sop ? size - STAMP_BYTES : size;
  endfunction

  always @(posedge clk) begin
    if (probe) begin
      if (s_axis_tvalid && s_axis_tready && probe_beat == 0) probe_beat = cycle;
      if (in_rec_valid && probe_rec == 0) probe_rec = cycle;
      // The first beat is complete with its 65th byte or the end of the packet
      if (out_rec_valid && out_rec_ready && probe_hop == 0) begin
        probe_bytes += probe_rec_bytes(out_rec);
        if (probe_bytes > BEAT_BYTES || out_rec.eop) probe_hop = cycle;
      end
      if (m_axis_tvalid && probe_out == 0) probe_out = cycle;
    end
  end

  // A first beat taken on an idle input leaves as a record in the next cycle,
  // unless it holds nothing but the timestamp of an unfinished packet. Idle
  // here means no beat, record or link-down in the last IDLE_CYCLES cycles.
  int unsigned idle_cycles;
  int unsigned idle_checks;
  bit idle_expect;
  bit idle_first;

  always @(posedge clk) begin
    if (idle_expect) begin
      if (!in_rec_valid) fail("no record in the cycle after a first beat on an idle input");
      if (!in_rec.sop || in_rec.split != '0) fail("idle first beat left without sop at byte 0");
      idle_checks++;
    end
    idle_expect = 1'b0;
    if (!rst_n) begin
      idle_first  = 1'b1;
      idle_cycles = 0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) begin
        idle_expect = idle_first && !down_in && (idle_cycles >= IDLE_CYCLES)
            && (s_axis_tlast || s_axis_tkeep != '0);
        idle_first = s_axis_tlast;
      end
      if (down_in || in_rec_valid || (s_axis_tvalid && s_axis_tready)) begin
        idle_cycles = 0;
      end else begin
        idle_cycles++;
      end
    end
  end

  // Helpers
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(string what);
    int guard;
    int quiet;
    guard = 0;
    quiet = 0;
    while (quiet < QUIET_CYCLES) begin
      @(posedge clk);
      guard++;
      if (req_id_q.size() == 0 && beat_q.size() == 0 && hop_q.size() == 0 && !s_axis_tvalid && !in_rec_valid
          && !out_rec_valid && !m_axis_tvalid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (guard > DRAIN_TIMEOUT) begin
        fail($sformatf(
             "%s did not drain (%0d beats, %0d records queued)", what, beat_q.size(), hop_q.size()
             ));
      end
    end
  endtask

  task automatic check_all_delivered(string what);
    for (int id = 0; id < next_id; id++) begin
      if (!may_lose[id] && !got[id]) fail($sformatf("%s: packet %0d never arrived", what, id));
      if (!may_lose[id] && !rec_ok[id])
        fail($sformatf("%s: packet %0d never left as records", what, id));
    end
    if (truncated > trunc_pulses || trunc_pulses > truncated + ambiguous) begin
      fail($sformatf(
           "%s: %0d truncated packets seen, %0d truncation pulses", what, truncated, trunc_pulses));
    end
    checks++;
  endtask

  task automatic link_down(int cycles, int skew_in, int skew_out);
    int first;
    first = (skew_in < skew_out) ? skew_in : skew_out;
    wait_cycles(first);
    for (int c = first; c < cycles; c++) begin
      down_in  <= (c >= skew_in);
      down_out <= (c >= skew_out);
      @(posedge clk);
    end
    down_in  <= 1'b0;
    down_out <= 1'b0;
    @(posedge clk);
  endtask

  task automatic set_fec(ura_fec_e mode);
    drain("mode change");
    down_in  <= 1'b1;
    down_out <= 1'b1;
    wait_cycles(4);
    fec_mode <= mode;
    wait_cycles(4);
    down_in  <= 1'b0;
    down_out <= 1'b0;
    wait_cycles(4);
  endtask

  task automatic knobs(int unsigned src, int unsigned sink, int unsigned vc, int unsigned hop,
                       int unsigned delay, int unsigned style);
    src_rate = src;
    sink_rate = sink;
    vc_rate = vc;
    hop_rate = hop;
    hop_delay = delay;
    keep_style = style;
  endtask

  // Directed: every short length, whole beats and null bytes
  task automatic test_lengths();
    knobs(100, 100, 100, 100, 0, 1);
    for (int len = 0; len <= 2 * BEAT_BYTES + 10; len++) void'(request(len));
    drain("lengths, full beats");
    knobs(80, 70, 80, 80, 3, 0);
    for (int len = 0; len <= 2 * BEAT_BYTES + 10; len++) void'(request(len));
    drain("lengths, null bytes");
    check_all_delivered("lengths");
  endtask

  task automatic test_latency(int len);
    knobs(100, 100, 100, 100, 0, 1);
    probe_beat = 0;
    probe_rec = 0;
    probe_hop = 0;
    probe_out = 0;
    probe_bytes = 0;
    probe = 1'b1;
    void'(request(len));
    drain("latency");
    probe = 1'b0;
    $display("latency %s %0d-byte packet: beat to record %0d cycles, record to beat %0d cycles",
             (fec_mode == URA_FEC_SSC3) ? "FEC on" : "FEC off", len, probe_rec - probe_beat,
             probe_out - probe_hop);
    if (probe_hop == 0 || probe_out < probe_hop || probe_out - probe_hop > OUT_LATENCY_LIMIT)
      fail($sformatf("first beat %0d cycles after the record that completes it", probe_out - probe_hop));
    checks++;
    check_all_delivered("latency");
  endtask

  // Single packets on an idle input, across the chunk size limits
  task automatic test_idle_first_beats();
    int lengths[13] = '{0, 1, 7, 40, 41, 42, 43, 46, 47, 48, 49, 64, 200};
    int unsigned checks_at_start;
    int unsigned styles[5] = '{1, 2, 4, 5, 6};
    checks_at_start = idle_checks;
    foreach (styles[s]) begin
      knobs(100, 100, 100, 100, 0, styles[s]);
      foreach (lengths[n]) begin
        void'(request(lengths[n]));
        drain("idle first beats");
      end
    end
    $display("idle first beats %s: %0d records in the cycle after the beat",
             (fec_mode == URA_FEC_SSC3) ? "FEC on" : "FEC off", idle_checks - checks_at_start);
    if (idle_checks == checks_at_start) fail("no first beat was taken on an idle input");
    check_all_delivered("idle first beats");
  endtask

  // Goodput at the record level, packets back to back
  task automatic test_goodput(int len, bit enforce);
    real goodput;
    real record_rate;
    knobs(100, 100, 100, 100, 0, 1);
    slot_bytes = 0;
    data_bytes = 0;
    rec_count = 0;
    join_count = 0;
    full_count = 0;
    out_offer_count = 0;
    out_take_count = 0;
    measure = 1'b1;
    for (int n = 0; n < 40; n++) void'(request(len));
    drain("goodput");
    measure = 1'b0;
    goodput = real'(data_bytes) / real'(slot_bytes);
    record_rate = real'(rec_count) / real'(rec_last_cycle - rec_first_cycle + 1);
    $display(
        "goodput %s %0d-byte packets: %0d data bytes in %0d slot bytes, %.4f; %0d of %0d slots full, %0d joins; %.3f records per cycle",
        (fec_mode == URA_FEC_SSC3) ? "FEC on" : "FEC off", len, data_bytes, slot_bytes, goodput,
        full_count, rec_count, join_count, record_rate);
    if (enforce && join_count == 0) fail("no packet tail was joined to the next head");
    if (enforce && goodput < GOODPUT_TARGET)
      fail($sformatf("goodput %.4f below %.2f", goodput, GOODPUT_TARGET));
    if (enforce && record_rate < RECORD_RATE_TARGET)
      fail($sformatf("record rate %.3f", record_rate));
    // The output must take a record in every cycle one is offered
    $display("output took %0d of %0d records offered", out_take_count, out_offer_count);
    if (enforce && out_take_count != out_offer_count)
      fail($sformatf("output stalled %0d records", out_offer_count - out_take_count));
    checks++;
    check_all_delivered("goodput");
  endtask

  // Input rate with sparse beats: one beat a cycle
  task automatic test_beat_rate();
    int  taken;
    int  total;
    real rate;
    knobs(100, 100, 100, 100, 0, 6);
    void'(request(4000));
    wait_cycles(20);
    taken = 0;
    total = 0;
    repeat (300) begin
      @(posedge clk);
      total++;
      if (s_axis_tvalid && s_axis_tready) taken++;
    end
    rate = real'(taken) / real'(total);
    $display("input rate with 8-byte beats: %.3f beats per cycle", rate);
    if (rate < BEAT_RATE_TARGET) fail($sformatf("input beat rate %.3f", rate));
    checks++;
    drain("beat rate");
    check_all_delivered("beat rate");
  endtask

  // Random sizes, keep patterns and backpressure
  task automatic test_random(int packets);
    int len;
    for (int n = 0; n < packets; n++) begin
      if (n % 50 == 0) begin
        knobs($urandom_range(100, 30), $urandom_range(100, 20), $urandom_range(100, 30),
              $urandom_range(100, 40), $urandom_range(8, 0), 0);
      end
      case ($urandom_range(
          3, 0
      ))
        0: len = $urandom_range(64, 0);
        1: len = $urandom_range(300, 1);
        2: len = $urandom_range(1500, 1);
        default: len = $urandom_range(MAX_PACKET, 1);
      endcase
      void'(request(len));
      while (beat_q.size() > 200) @(posedge clk);
    end
    drain("random");
    check_all_delivered("random");
  endtask

  // Link-down once the target packet has passed k chunks on one side
  task automatic test_down_positions(bit out_side);
    int target;
    int guard;
    int chunks;
    chunks = (STAMP_BYTES + 700) / 48 + 2;
    for (int k = 0; k <= chunks; k++) begin
      knobs(90, 80, 90, 90, 2, 0);
      void'(request(200));
      void'(request(300));
      target = request(700);
      void'(request(100));
      void'(request(500));
      guard = 0;
      while (guard < 5000) begin
        @(posedge clk);
        guard++;
        if (out_side && rec_seen_out[target] >= k && (k > 0 || rec_seen_in[target] > 0)) break;
        if (!out_side && rec_seen_in[target] >= k && started[target]) break;
      end
      link_down($urandom_range(30, 4), out_side ? $urandom_range(3, 0) : 0,
                out_side ? 0 : $urandom_range(3, 0));
      void'(request(150));
      void'(request(900));
      drain($sformatf("down at chunk %0d, %s side", k, out_side ? "output" : "input"));
      check_all_delivered("down");
    end
  endtask

  // Reset in mid-traffic, then a first beat as soon as the source may send
  task automatic test_reset(bit down_after);
    knobs(90, 80, 90, 90, 2, 0);
    for (int n = 0; n < 6; n++) void'(request($urandom_range(1500, 1)));
    wait_cycles($urandom_range(120, 20));
    rst_n <= 1'b0;
    down_in <= down_after;
    down_out <= down_after;
    @(posedge clk);
    beat_q = {};
    for (int id = last_rx_id + 1; id < next_id; id++) may_lose[id] = 1'b1;
    rx_open  = 1'b0;
    cur_open = 1'b0;
    wait_cycles(3);
    for (int n = 0; n < 4; n++) void'(request($urandom_range(300, 1)));
    rst_n <= 1'b1;
    wait_cycles($urandom_range(20, 2));
    down_in  <= 1'b0;
    down_out <= 1'b0;
    drain("reset");
    check_all_delivered("reset");
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    cycle = 0;
    next_id = 0;
    last_rx_id = -1;
    last_rec_id = -1;
    truncated = 0;
    ambiguous = 0;
    trunc_pulses = 0;
    drop_pulses = 0;
    out_drop_pulses = 0;
    cur_open = 1'b0;
    rx_open = 1'b0;
    measure = 1'b0;
    idle_checks = 0;
    stamp_tag = $urandom;
    knobs(100, 100, 100, 100, 0, 1);
    fec_mode = URA_FEC_SSC3;
    down_in = 1'b1;
    down_out = 1'b1;
    // A falling edge on the reset, so every flop sees it
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(5);
    down_in  <= 1'b0;
    down_out <= 1'b0;
    wait_cycles(2);

    for (int mode = 0; mode < 2; mode++) begin
      set_fec(mode == 0 ? URA_FEC_SSC3 : URA_FEC_NONE);
      test_lengths();
      test_latency(40);
      test_latency(200);
      test_idle_first_beats();
      test_goodput(1024, 1'b1);
      test_goodput(4096, 1'b1);
      test_goodput(256, 1'b0);
      test_goodput(64, 1'b0);
      test_beat_rate();
      test_random(400);
      test_down_positions(1'b0);
      test_down_positions(1'b1);
      test_reset(1'b0);
      test_reset(1'b1);
      test_random(100);
    end

    if (truncated == 0) fail("no packet was truncated by a link-down");
    if (drop_pulses == 0) fail("no drop was counted at the input");
    if (out_drop_pulses == 0) fail("no drop was counted at the output");
    $display("PASS strm %0d checks", checks);
    $finish;
  end

endmodule
