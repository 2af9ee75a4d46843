// Receive queue in a two-port SRAM with an empty-queue bypass
//
// We keep records in the SRAM and move them into a two-entry holding buffer
// ahead of the port, reading one cycle early so the one-cycle read latency
// costs no throughput. A record can also leave straight from the read data
// or, when the whole queue is empty, straight from the input. Order is always
// holding buffer, read in flight, SRAM, input.
module ura_vc_ram_queue
  import ura_vc_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic [WIDTH-1:0] in_data,
    output logic in_ready,
    output logic out_valid,
    output logic [WIDTH-1:0] out_data,
    input logic out_ready
);

  localparam int unsigned ADDR_BITS = $clog2(DEPTH);
  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned HOLD_BITS = $clog2(URA_VC_HOLD_DEPTH + 1);

  // Pointers carry a wrap bit, so the depth must be a power of two
  if ((1 << ADDR_BITS) != DEPTH) begin : g_depth_check
    $error("ura_vc_ram_queue DEPTH must be a power of two");
  end

  typedef logic [ADDR_BITS:0] pointer_t;
  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [HOLD_BITS-1:0] hold_count_t;

  pointer_t write_ptr_q;
  pointer_t read_ptr_q;
  count_t count_q;
  logic read_pending_q;
  hold_count_t hold_count_q;
  logic [URA_VC_HOLD_DEPTH-1:0][WIDTH-1:0] hold_data_q;

  logic [WIDTH-1:0] ram_read_data;
  logic ram_empty;
  logic hold_empty;
  logic accept;
  logic pop;
  logic bypass_taken;
  logic pending_to_hold;
  logic write_to_hold;
  logic write_to_ram;
  logic read_issue;
  logic hold_push;
  logic hold_pop;
  logic [WIDTH-1:0] hold_push_data;
  hold_count_t hold_after_pop;

  assign ram_empty = (write_ptr_q == read_ptr_q);
  assign hold_empty = (hold_count_q == '0);
  assign in_ready = (count_q != count_t'(DEPTH));
  assign accept = in_valid && in_ready;

  // Output select
  always_comb begin
    if (!hold_empty) begin
      out_valid = 1'b1;
      out_data  = hold_data_q[0];
    end else if (read_pending_q) begin
      out_valid = 1'b1;
      out_data  = ram_read_data;
    end else begin
      out_valid = in_valid && (count_q == '0);
      out_data  = in_data;
    end
  end

  assign pop = out_valid && out_ready;
  assign hold_pop = pop && !hold_empty;
  assign bypass_taken = pop && (count_q == '0);
  assign hold_after_pop = hold_count_q - hold_count_t'(hold_pop);

  // Write steering
  assign pending_to_hold = read_pending_q && !(hold_empty && pop);
  assign write_to_hold = accept && !bypass_taken && ram_empty && !pending_to_hold &&
      (hold_after_pop < hold_count_t'(URA_VC_HOLD_DEPTH));
  assign write_to_ram = accept && !bypass_taken && !write_to_hold;

  // Read one ahead while the holding buffer has room for the result
  assign read_issue = !ram_empty &&
      ((hold_after_pop + hold_count_t'(pending_to_hold)) < hold_count_t'(URA_VC_HOLD_DEPTH));

  assign hold_push = pending_to_hold || write_to_hold;
  assign hold_push_data = pending_to_hold ? ram_read_data : in_data;

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      read_pending_q <= 1'b0;
      hold_count_q <= '0;
    end else if (clear) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      read_pending_q <= 1'b0;
      hold_count_q <= '0;
    end else begin
      if (write_to_ram) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (accept != pop) begin
        count_q <= accept ? count_q + 1'b1 : count_q - 1'b1;
      end
      read_pending_q <= read_issue;
      if (hold_push || hold_pop) begin
        hold_count_q <= hold_after_pop + hold_count_t'(hold_push);
      end
    end
  end

  // Holding buffer, shifted toward entry 0 on a pop
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < URA_VC_HOLD_DEPTH; entry++) begin
      if (hold_push && (hold_count_t'(entry) == hold_after_pop)) begin
        hold_data_q[entry] <= hold_push_data;
      end else if (hold_pop && (entry + 1 < URA_VC_HOLD_DEPTH)) begin
        hold_data_q[entry] <= hold_data_q[entry+1];
      end
    end
  end

  ura_ram_2p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .wr_en(write_to_ram),
      .wr_addr(write_ptr_q[ADDR_BITS-1:0]),
      .wr_data(in_data),
      .rd_en(read_issue),
      .rd_addr(read_ptr_q[ADDR_BITS-1:0]),
      .rd_data(ram_read_data)
  );

endmodule
