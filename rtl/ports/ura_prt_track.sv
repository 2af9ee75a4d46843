// Outstanding AXI transactions, kept in same-ID order
//
// We hold every outstanding burst in a flop table with its ID and the beats
// it still owes (none for a write response). Bursts of one ID are chained
// from head to tail, so a beat always lands on the head of its ID while other
// IDs may interleave. On link-down every burst is marked stale, and the stale
// heads are offered for draining, started bursts first. With WAIT_W a write
// is only offered once its W burst is complete. It counts down the W bursts
// still open ahead of it, its own included, as they complete in AW order.
module ura_prt_track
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
    output logic beat_hit,
    output logic beat_last,
    output logic beat_stale,
    output logic drain_valid,
    output logic [URA_AXI_ID_BITS-1:0] drain_id,
    output logic drain_last,
    output logic stale_any,
    output logic [COUNT_BITS-1:0] count
);

  localparam int unsigned INDEX_BITS = $clog2(DEPTH);

  typedef struct packed {
    logic                       valid;
    logic                       stale;
    logic                       started;
    logic                       head;
    logic                       tail;
    logic [URA_AXI_ID_BITS-1:0] id;
    logic [7:0]                 left;
    logic [COUNT_BITS-1:0]      w_open;
    logic [INDEX_BITS-1:0]      next;
  } entry_t;

  entry_t [DEPTH-1:0] entry_q;
  entry_t [DEPTH-1:0] entry_d;
  logic [COUNT_BITS-1:0] count_q;

  logic [DEPTH-1:0] free_vec;
  logic [DEPTH-1:0] hit_vec;
  logic [DEPTH-1:0] retire_vec;
  logic [DEPTH-1:0] tail_match_vec;
  logic [DEPTH-1:0] stale_vec;
  logic [DEPTH-1:0] ready_vec;
  logic [DEPTH-1:0] drain_vec;
  logic [DEPTH-1:0] drain_started_vec;
  logic [INDEX_BITS-1:0] alloc_index;
  logic [INDEX_BITS-1:0] drain_index;
  logic alloc_do;
  logic retire_do;

  function automatic logic [INDEX_BITS-1:0] first_set(logic [DEPTH-1:0] vec);
    logic [INDEX_BITS-1:0] index;
    index = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (vec[i]) begin
        index = INDEX_BITS'(i);
      end
    end
    return index;
  endfunction

  // Match vectors
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      free_vec[i] = !entry_q[i].valid;
      hit_vec[i] = beat_valid && entry_q[i].valid && entry_q[i].head && (entry_q[i].id == beat_id);
      retire_vec[i] = hit_vec[i] && (entry_q[i].left == '0);
      tail_match_vec[i] = entry_q[i].valid && entry_q[i].tail && (entry_q[i].id == alloc_id)
          && !retire_vec[i];
    end
  end

  // Drain candidates depend on the table alone
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      stale_vec[i] = entry_q[i].valid && entry_q[i].stale;
      ready_vec[i] = !WAIT_W || (entry_q[i].w_open == '0);
      drain_vec[i] = stale_vec[i] && entry_q[i].head && ready_vec[i];
      drain_started_vec[i] = drain_vec[i] && entry_q[i].started;
    end
  end

  assign alloc_do = alloc_valid && (|free_vec);
  assign retire_do = |retire_vec;
  assign alloc_index = first_set(free_vec);
  assign drain_index = (|drain_started_vec) ? first_set(drain_started_vec) : first_set(drain_vec);

  assign beat_hit = |hit_vec;
  assign beat_last = retire_do;
  assign beat_stale = |(hit_vec & stale_vec);
  assign drain_valid = |drain_vec;
  assign stale_any = |stale_vec;
  assign drain_id = entry_q[drain_index].id;
  assign drain_last = (entry_q[drain_index].left == '0);
  assign count = count_q;

  // Next table state
  always_comb begin
    entry_d = entry_q;

    for (int i = 0; i < DEPTH; i++) begin
      if (age_all && entry_q[i].valid) begin
        entry_d[i].stale = 1'b1;
      end
      if (w_done && (entry_q[i].w_open != '0)) begin
        entry_d[i].w_open = entry_q[i].w_open - 1'b1;
      end
      if (hit_vec[i]) begin
        entry_d[i].started = 1'b1;
        entry_d[i].left = entry_q[i].left - 1'b1;
      end
      if (retire_vec[i]) begin
        entry_d[i].valid = 1'b0;
      end
    end

    // Pass the head to the next burst of the same ID
    for (int i = 0; i < DEPTH; i++) begin
      if (retire_vec[i] && !entry_q[i].tail) begin
        entry_d[entry_q[i].next].head = 1'b1;
      end
    end

    // Link a new burst behind the tail of its ID
    if (alloc_do) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (tail_match_vec[i]) begin
          entry_d[i].tail = 1'b0;
          entry_d[i].next = alloc_index;
        end
      end
      entry_d[alloc_index].valid = 1'b1;
      entry_d[alloc_index].stale = alloc_stale || age_all;
      entry_d[alloc_index].started = 1'b0;
      entry_d[alloc_index].head = !(|tail_match_vec);
      entry_d[alloc_index].tail = 1'b1;
      entry_d[alloc_index].id = alloc_id;
      entry_d[alloc_index].left = alloc_len;
      entry_d[alloc_index].w_open = alloc_w_open;
      entry_d[alloc_index].next = '0;
    end
  end

  // Table and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      count_q <= '0;
    end else begin
      entry_q <= entry_d;
      if (alloc_do != retire_do) begin
        count_q <= alloc_do ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

endmodule
