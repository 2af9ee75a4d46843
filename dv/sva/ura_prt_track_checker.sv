// Outstanding transaction tracker checks, bound into every instance
//
// We keep our own list of the outstanding bursts in allocation order. A beat
// belongs to the oldest burst of its ID, and a burst is a drain candidate when
// it is stale, the oldest of its ID and, with WAIT_W, its W burst is done.
// W bursts complete in allocation order, so each completion closes the oldest
// open one.
module ura_prt_track_checker
  import ura_pkg::*;
#(
    parameter int unsigned DEPTH = URA_AXI_OUTSTANDING,
    parameter bit WAIT_W = 1'b0,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic age_all,
    input logic alloc_valid,
    input logic [URA_AXI_ID_BITS-1:0] alloc_id,
    input logic [7:0] alloc_len,
    input logic alloc_stale,
    input logic [COUNT_BITS-1:0] alloc_w_open,
    input logic w_done,
    input logic beat_valid,
    input logic [URA_AXI_ID_BITS-1:0] beat_id,
    input logic beat_hit,
    input logic beat_last,
    input logic beat_stale,
    input logic drain_valid,
    input logic [URA_AXI_ID_BITS-1:0] drain_id,
    input logic drain_last,
    input logic stale_any,
    input logic [COUNT_BITS-1:0] count
);
  localparam int unsigned INDEX_BITS = $clog2(DEPTH);

  typedef struct packed {
    logic [URA_AXI_ID_BITS-1:0] id;
    logic [7:0]                 left;
    logic                       stale;
    logic                       started;
    logic                       oldest;
    logic                       w_open;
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
  logic w_open_found;
  logic [INDEX_BITS-1:0] w_open_index;
  logic [COUNT_BITS-1:0] w_open_count;

  // Lookups in the current list
  always_comb begin
    hit_found = 1'b0;
    hit_index = '0;
    drain_found = 1'b0;
    drain_index = '0;
    drain_started_any = 1'b0;
    w_open_found = 1'b0;
    w_open_index = '0;
    w_open_count = '0;
    for (int k = DEPTH - 1; k >= 0; k--) begin
      stale_vec[k] = (k < 32'(model_count_q)) && model_q[k].stale;
      drain_ok[k] = stale_vec[k] && model_q[k].oldest && !model_q[k].w_open;
      if ((k < 32'(model_count_q)) && model_q[k].w_open) begin
        w_open_found = 1'b1;
        w_open_index = INDEX_BITS'(k);
        w_open_count = w_open_count + 1'b1;
      end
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

    if (w_done && w_open_found) begin
      model_d[w_open_index].w_open = 1'b0;
    end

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
          w_open: WAIT_W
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

  // W bursts close in allocation order, and a new write waits for every one
  // still open after this cycle and its own
  if (WAIT_W) begin : g_wait_w
    a_track_w_done :
    assert property (@(posedge clk) disable iff (!rst_n) w_done |-> w_open_found);

    a_track_w_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid |-> alloc_w_open == w_open_count - COUNT_BITS'(w_done) + 1'b1);
  end else begin : g_no_wait_w
    a_track_no_w_done :
    assert property (@(posedge clk) disable iff (!rst_n) !w_done);
  end

  a_track_retire_w_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && hit_found && (model_q[hit_index].left == '0) |-> !model_q[hit_index].w_open);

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
    .DEPTH (DEPTH),
    .WAIT_W(WAIT_W)
) u_track_checker (.*);
