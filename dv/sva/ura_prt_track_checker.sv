// Outstanding transaction tracker checks, bound into every instance
//
// We keep our own list of the outstanding bursts in allocation order. A beat
// belongs to the oldest burst of its ID, and a burst is a drain candidate when
// it is stale, the oldest of its ID and, with USE_TAG, its W burst is done.
module ura_prt_track_checker
  import ura_pkg::*;
#(
    parameter int unsigned DEPTH = URA_AXI_OUTSTANDING,
    parameter bit USE_TAG = 1'b0,
    localparam int unsigned TAG_BITS = $clog2(DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic age_all,
    input logic alloc_valid,
    input logic [URA_AXI_ID_BITS-1:0] alloc_id,
    input logic [7:0] alloc_len,
    input logic alloc_stale,
    input logic [TAG_BITS-1:0] alloc_tag,
    input logic [TAG_BITS-1:0] tag_done,
    input logic beat_valid,
    input logic [URA_AXI_ID_BITS-1:0] beat_id,
    input logic beat_hit,
    input logic beat_last,
    input logic beat_stale,
    input logic drain_valid,
    input logic [URA_AXI_ID_BITS-1:0] drain_id,
    input logic drain_last,
    input logic stale_any,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned INDEX_BITS = $clog2(DEPTH);

  typedef struct packed {
    logic [URA_AXI_ID_BITS-1:0] id;
    logic [7:0]                 left;
    logic                       stale;
    logic                       started;
    logic                       oldest;
    logic [TAG_BITS-1:0]        tag;
  } burst_t;

  burst_t [DEPTH-1:0] model_q;
  burst_t [DEPTH-1:0] model_d;
  logic [COUNT_BITS-1:0] model_count_q;
  logic [COUNT_BITS-1:0] model_count_d;

  logic hit_found;
  logic [INDEX_BITS-1:0] hit_index;
  logic [DEPTH-1:0] drain_ok;
  logic [DEPTH-1:0] stale_vec;
  logic drain_started_any;
  logic drain_found;
  logic [INDEX_BITS-1:0] drain_index;
  logic alloc_take;
  logic found_oldest;
  logic [TAG_BITS-1:0] tag_distance;

  // Lookups in the current list
  always_comb begin
    hit_found = 1'b0;
    hit_index = '0;
    drain_found = 1'b0;
    drain_index = '0;
    drain_started_any = 1'b0;
    tag_distance = '0;
    for (int k = DEPTH - 1; k >= 0; k--) begin
      stale_vec[k] = (k < 32'(model_count_q)) && model_q[k].stale;
      tag_distance = tag_done - model_q[k].tag;
      drain_ok[k] = stale_vec[k] && model_q[k].oldest
          && (!USE_TAG || ((tag_distance != '0) && (32'(tag_distance) <= DEPTH)));
      if ((k < 32'(model_count_q)) && (model_q[k].id == beat_id)) begin
        hit_found = 1'b1;
        hit_index = INDEX_BITS'(k);
      end
      if (drain_ok[k] && (model_q[k].id == drain_id)) begin
        drain_found = 1'b1;
        drain_index = INDEX_BITS'(k);
      end
      if (drain_ok[k] && model_q[k].started) begin
        drain_started_any = 1'b1;
      end
    end
  end

  assign alloc_take = alloc_valid && (32'(model_count_q) < DEPTH);

  // Next list: age, the beat, then the new burst at the end
  always_comb begin
    model_d = model_q;
    model_count_d = model_count_q;
    found_oldest = 1'b0;

    if (age_all) begin
      for (int k = 0; k < DEPTH; k++) begin
        model_d[k].stale = 1'b1;
      end
    end

    if (beat_valid && hit_found) begin
      if (model_q[hit_index].left == '0) begin
        for (int k = 0; k < DEPTH - 1; k++) begin
          if (k >= 32'(hit_index)) begin
            model_d[k] = model_d[k+1];
          end
        end
        model_count_d = model_count_d - 1'b1;
        found_oldest = 1'b0;
        for (int k = 0; k < DEPTH; k++) begin
          if ((k >= 32'(hit_index)) && (k < 32'(model_count_d)) && !found_oldest
              && (model_d[k].id == beat_id)) begin
            model_d[k].oldest = 1'b1;
            found_oldest = 1'b1;
          end
        end
      end else begin
        model_d[hit_index].left = model_q[hit_index].left - 1'b1;
        model_d[hit_index].started = 1'b1;
      end
    end

    if (alloc_take) begin
      found_oldest = 1'b0;
      for (int k = 0; k < DEPTH; k++) begin
        if ((k < 32'(model_count_d)) && (model_d[k].id == alloc_id)) begin
          found_oldest = 1'b1;
        end
      end
      model_d[INDEX_BITS'(model_count_d)] = '{
          id: alloc_id,
          left: alloc_len,
          stale: alloc_stale || age_all,
          started: 1'b0,
          oldest: !found_oldest,
          tag: alloc_tag
      };
      model_count_d = model_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q <= '0;
      model_count_q <= '0;
    end else begin
      model_q <= model_d;
      model_count_q <= model_count_d;
    end
  end

  // Occupancy. The tracker has no ready, so the owner must not allocate
  // into a full table.
  a_track_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count_q);

  a_track_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> 32'(model_count_q) < DEPTH);

  // Beats land on the oldest burst of their ID
  a_track_hit :
  assert property (@(posedge clk) disable iff (!rst_n) beat_hit == (beat_valid && hit_found));

  a_track_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_last == (beat_valid && hit_found && (model_q[hit_index].left == '0)));

  a_track_beat_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_stale == (beat_valid && hit_found && model_q[hit_index].stale));

  // Stale bursts and draining, started bursts first
  a_track_stale_any :
  assert property (@(posedge clk) disable iff (!rst_n) stale_any == (|stale_vec));

  a_track_drain_valid :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid == (|drain_ok));

  a_track_drain_id :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> drain_found);

  a_track_drain_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && drain_started_any |-> model_q[drain_index].started);

  a_track_drain_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid |-> drain_last == (model_q[drain_index].left == '0));

endmodule

bind ura_prt_track ura_prt_track_checker #(
    .DEPTH  (DEPTH),
    .USE_TAG(USE_TAG)
) u_track_checker (.*);
