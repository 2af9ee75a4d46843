// SRAM receive queue: macro hazards, holding slots and occupancy
module ura_vc_ram_queue_checker
  import ura_vc_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic out_valid,
    input logic [$clog2(DEPTH):0] write_ptr_q,
    input logic [$clog2(DEPTH):0] read_ptr_q,
    input logic [$clog2(DEPTH+1)-1:0] count_q,
    input logic ram_write_q,
    input logic [$clog2(DEPTH)-1:0] ram_write_addr_q,
    input logic ram_read_q,
    input logic [$clog2(DEPTH)-1:0] ram_read_addr_q,
    input logic ram_data_valid_q,
    input logic [((URA_VC_HOLD_DEPTH > 1) ? $clog2(URA_VC_HOLD_DEPTH) : 1)-1:0] ram_read_slot_q,
    input logic [((URA_VC_HOLD_DEPTH > 1) ? $clog2(URA_VC_HOLD_DEPTH) : 1)-1:0] ram_data_slot_q,
    input logic [$clog2(URA_VC_HOLD_DEPTH+1)-1:0] hold_used_q,
    input logic [((URA_VC_HOLD_DEPTH > 1) ? $clog2(URA_VC_HOLD_DEPTH) : 1)-1:0] hold_head_q,
    input logic [((URA_VC_HOLD_DEPTH > 1) ? $clog2(URA_VC_HOLD_DEPTH) : 1)-1:0] hold_tail_q,
    input logic [URA_VC_HOLD_DEPTH-1:0] hold_full_q
);

  localparam int unsigned ADDR_BITS = $clog2(DEPTH);

  logic [DEPTH-1:0] live_q;
  int unsigned ram_entries;
  int unsigned waiting_slots;
  int unsigned expected_tail;

  // Entries written and not yet read, as the macro sees them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (clear) begin
      live_q <= '0;
    end else begin
      if (ram_write_q) begin
        live_q[ram_write_addr_q] <= 1'b1;
      end
      if (ram_read_q) begin
        live_q[ram_read_addr_q] <= 1'b0;
      end
    end
  end

  always_comb begin
    ram_entries = int'((ADDR_BITS + 1)'(write_ptr_q - read_ptr_q));
    expected_tail = (int'(hold_head_q) + int'(hold_used_q)) % URA_VC_HOLD_DEPTH;
    waiting_slots = 0;
    for (int unsigned offset = 0; offset < URA_VC_HOLD_DEPTH; offset++) begin
      if (offset < int'(hold_used_q) && !hold_full_q[(int'(hold_head_q) + offset) % URA_VC_HOLD_DEPTH]) begin
        waiting_slots++;
      end
    end
  end

  // The macro never sees a read and a write of one address in one cycle,
  // since the two ports have no conflict handling
  a_ram_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_write_q && ram_read_q |-> ram_write_addr_q != ram_read_addr_q);

  // Reads only of written entries, writes never over an unread one
  a_ram_read_live :
  assert property (@(posedge clk) disable iff (!rst_n || clear) ram_read_q |-> live_q[ram_read_addr_q]);

  a_ram_write_free :
  assert property (@(posedge clk) disable iff (!rst_n || clear) ram_write_q |-> !live_q[ram_write_addr_q]);

  // Occupancy
  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count_q) == ram_entries + int'(hold_used_q) && int'(count_q) <= DEPTH);

  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(hold_used_q) <= URA_VC_HOLD_DEPTH);

  a_hold_tail :
  assert property (@(posedge clk) disable iff (!rst_n) int'(hold_tail_q) == expected_tail);

  // Reads in flight are exactly the reserved slots still empty
  a_hold_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_slots == int'(ram_read_q) + int'(ram_data_valid_q));

  a_read_data_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_data_valid_q |-> !hold_full_q[ram_data_slot_q]);

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read_q && ram_data_valid_q |->
      int'(ram_read_slot_q) == (int'(ram_data_slot_q) + 1) % URA_VC_HOLD_DEPTH);

  // The SRAM part is used only behind full holding slots
  a_hold_full_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_ptr_q != read_ptr_q |-> int'(hold_used_q) == URA_VC_HOLD_DEPTH);

  // The port sees the head whenever the queue holds a record
  a_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n) count_q != '0 |-> out_valid);

endmodule

bind ura_vc_ram_queue ura_vc_ram_queue_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ram_queue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .out_valid(out_valid),
    .write_ptr_q(write_ptr_q),
    .read_ptr_q(read_ptr_q),
    .count_q(count_q),
    .ram_write_q(ram_write_q),
    .ram_write_addr_q(ram_write_addr_q),
    .ram_read_q(ram_read_q),
    .ram_read_addr_q(ram_read_addr_q),
    .ram_data_valid_q(ram_data_valid_q),
    .ram_read_slot_q(ram_read_slot_q),
    .ram_data_slot_q(ram_data_slot_q),
    .hold_used_q(hold_used_q),
    .hold_head_q(hold_head_q),
    .hold_tail_q(hold_tail_q),
    .hold_full_q(hold_full_q)
);
