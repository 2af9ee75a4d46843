// Null-byte removal for the stream input
//
// We count the null bytes below every byte with a Kogge-Stone prefix sum, then
// move each kept byte down by its count through six shift stages, lowest bit
// first, which never lets two kept bytes meet. The network is combinational and
// fits in the cycle of the handshake. A packet's first beat gets its timestamp
// put in front.
module ura_prt_strm_compact
  import ura_pkg::*;
  import ura_prt_strm_pkg::*;
(
    input logic [URA_STRM_DATA_BITS-1:0] in_data,
    input logic [URA_STRM_KEEP_BITS-1:0] in_keep,
    input logic in_last,
    input logic in_first,
    input logic [URA_STRM_USER_BITS-1:0] in_stamp,
    output strm_seg_t out_seg
);

  localparam int unsigned BYTES = STRM_BEAT_BYTES;
  localparam int unsigned LEVELS = $clog2(BYTES);
  localparam int unsigned SUM_BITS = LEVELS + 1;

  typedef logic [SUM_BITS-1:0] sums_t[BYTES];

  // Prefix sum of null bytes
  sums_t null_sum;

  always_comb begin
    sums_t sum;
    sums_t next;
    for (int i = 0; i < BYTES; i++) begin
      sum[i] = SUM_BITS'(!in_keep[i]);
    end
    for (int l = 0; l < LEVELS; l++) begin
      for (int i = 0; i < BYTES; i++) begin
        next[i] = (i >= (1 << l)) ? sum[i] + sum[i-(1<<l)] : sum[i];
      end
      sum = next;
    end
    null_sum = sum;
  end

  // Shift network
  logic [BYTES-1:0][7:0] packed_bytes;
  logic [SUM_BITS-1:0] kept_count;

  always_comb begin
    logic [7:0] byte_now[BYTES];
    logic [7:0] byte_next[BYTES];
    logic valid_now[BYTES];
    logic valid_next[BYTES];
    logic [LEVELS-1:0] amount_now[BYTES];
    logic [LEVELS-1:0] amount_next[BYTES];
    logic from_above;
    logic stay;
    for (int i = 0; i < BYTES; i++) begin
      byte_now[i]   = in_data[8*i+:8];
      valid_now[i]  = in_keep[i];
      amount_now[i] = (i == 0) ? '0 : null_sum[(i+BYTES-1)%BYTES][LEVELS-1:0];
    end
    for (int s = 0; s < LEVELS; s++) begin
      for (int i = 0; i < BYTES; i++) begin
        from_above = (i + (1 << s) < BYTES) && valid_now[(i+(1<<s))%BYTES]
            && amount_now[(i+(1<<s))%BYTES][s];
        stay = valid_now[i] && !amount_now[i][s];
        valid_next[i] = from_above || stay;
        byte_next[i] = from_above ? byte_now[(i+(1<<s))%BYTES] : (stay ? byte_now[i] : 8'h00);
        amount_next[i] = from_above ? amount_now[(i+(1<<s))%BYTES] : amount_now[i];
      end
      byte_now   = byte_next;
      valid_now  = valid_next;
      amount_now = amount_next;
    end
    for (int i = 0; i < BYTES; i++) begin
      packed_bytes[i] = byte_now[i];
    end
  end

  assign kept_count = SUM_BITS'(BYTES) - null_sum[BYTES-1];

  // Stamp insert
  always_comb begin
    out_seg.first = in_first;
    out_seg.last  = in_last;
    if (in_first) begin
      out_seg.data  = {packed_bytes, in_stamp};
      out_seg.count = STRM_SEG_COUNT_BITS'(kept_count) + STRM_SEG_COUNT_BITS'(STRM_STAMP_BYTES);
    end else begin
      out_seg.data  = {URA_STRM_USER_BITS'(0), packed_bytes};
      out_seg.count = STRM_SEG_COUNT_BITS'(kept_count);
    end
  end

endmodule
