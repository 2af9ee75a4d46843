// Null-byte removal for the stream input.
// We count the null bytes below every byte with a parallel prefix sum over two
// cycles, then move each kept byte down by its count through six shift
// stages, lowest bit first, which never lets two kept bytes meet. The
// timestamp is put in front of a packet's first beat on the way out.
module ura_prt_strm_compact
  import ura_pkg::*;
  import ura_prt_strm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic [URA_STRM_DATA_BITS-1:0] in_data,
    input logic [URA_STRM_KEEP_BITS-1:0] in_keep,
    input logic in_last,
    input logic in_first,
    input logic [URA_STRM_USER_BITS-1:0] in_stamp,
    output logic out_valid,
    output strm_seg_t out_seg
);

  localparam int unsigned BYTES = STRM_BEAT_BYTES;
  localparam int unsigned LEVELS = $clog2(BYTES);
  localparam int unsigned SUM_BITS = LEVELS + 1;
  localparam int unsigned SPLIT_LEVEL = 3;

  typedef struct packed {
    logic                          first;
    logic                          last;
    logic [URA_STRM_USER_BITS-1:0] stamp;
    logic [BYTES-1:0]              keep;
    logic [URA_STRM_DATA_BITS-1:0] data;
  } beat_t;

  typedef logic [SUM_BITS-1:0] sums_t[BYTES];

  logic [2:0] valid_q;
  beat_t beat_q[3];
  sums_t part_sum;
  sums_t null_sum;
  sums_t part_sum_q;
  sums_t null_sum_q;

  // Prefix sum of null bytes, Kogge-Stone, levels 0 to 2 then 3 to 5
  always_comb begin
    sums_t sum;
    sums_t next;
    for (int i = 0; i < BYTES; i++) begin
      sum[i] = SUM_BITS'(!beat_q[0].keep[i]);
    end
    for (int l = 0; l < SPLIT_LEVEL; l++) begin
      for (int i = 0; i < BYTES; i++) begin
        next[i] = (i >= (1 << l)) ? sum[i] + sum[i-(1<<l)] : sum[i];
      end
      sum = next;
    end
    part_sum = sum;
  end

  always_comb begin
    sums_t sum;
    sums_t next;
    sum = part_sum_q;
    for (int l = SPLIT_LEVEL; l < LEVELS; l++) begin
      for (int i = 0; i < BYTES; i++) begin
        next[i] = (i >= (1 << l)) ? sum[i] + sum[i-(1<<l)] : sum[i];
      end
      sum = next;
    end
    null_sum = sum;
  end

  // Pipeline registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      beat_q[0] <= '{
          first: in_first,
          last: in_last,
          stamp: in_stamp,
          keep: in_keep,
          data: in_data
      };
    end
    if (valid_q[0]) begin
      beat_q[1]  <= beat_q[0];
      part_sum_q <= part_sum;
    end
    if (valid_q[1]) begin
      beat_q[2]  <= beat_q[1];
      null_sum_q <= null_sum;
    end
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
      byte_now[i]   = beat_q[2].data[8*i+:8];
      valid_now[i]  = beat_q[2].keep[i];
      amount_now[i] = (i == 0) ? '0 : null_sum_q[(i+BYTES-1)%BYTES][LEVELS-1:0];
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

  assign kept_count = SUM_BITS'(BYTES) - null_sum_q[BYTES-1];

  // Stamp insert and output register
  strm_seg_t seg_d;
  strm_seg_t seg_q;
  logic seg_valid_q;

  always_comb begin
    seg_d.first = beat_q[2].first;
    seg_d.last  = beat_q[2].last;
    if (beat_q[2].first) begin
      seg_d.data  = {packed_bytes, beat_q[2].stamp};
      seg_d.count = STRM_SEG_COUNT_BITS'(kept_count) + STRM_SEG_COUNT_BITS'(STRM_STAMP_BYTES);
    end else begin
      seg_d.data  = {URA_STRM_USER_BITS'(0), packed_bytes};
      seg_d.count = STRM_SEG_COUNT_BITS'(kept_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q <= 1'b0;
    end else if (flush) begin
      seg_valid_q <= 1'b0;
    end else begin
      seg_valid_q <= valid_q[2];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      seg_q <= seg_d;
    end
  end

  assign out_valid = seg_valid_q;
  assign out_seg   = seg_q;

endmodule
