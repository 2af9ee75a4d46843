// Receive queue in a two-port SRAM with an empty-queue bypass
//
// Every macro input comes from a flop: a record bound for the SRAM waits one
// cycle in a write register, and a read is requested one cycle before the
// macro sees it. Records leave through a small ring of holding slots ahead of
// the port. A slot is reserved in order, either for a read in flight or for a
// record written straight into it while the SRAM part is empty, so the order
// is always holding slots (filled or awaiting their read), SRAM, input.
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
  localparam int unsigned SLOT_BITS = (URA_VC_HOLD_DEPTH > 1) ? $clog2(URA_VC_HOLD_DEPTH) : 1;

  // Pointers carry a wrap bit, so the depth must be a power of two
  if ((1 << ADDR_BITS) != DEPTH) begin : g_depth_check
    $error("ura_vc_ram_queue DEPTH must be a power of two");
  end

  typedef logic [ADDR_BITS:0] pointer_t;
  typedef logic [ADDR_BITS-1:0] address_t;
  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [HOLD_BITS-1:0] hold_count_t;
  typedef logic [SLOT_BITS-1:0] slot_t;

  function automatic slot_t next_slot(slot_t slot);
    return (slot == slot_t'(URA_VC_HOLD_DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Occupancy
  pointer_t write_ptr_q;
  pointer_t read_ptr_q;
  count_t count_q;

  // Macro write register
  logic ram_write_q;
  address_t ram_write_addr_q;
  logic [WIDTH-1:0] ram_write_data_q;

  // Macro read request, then read data on the macro output
  logic ram_read_q;
  address_t ram_read_addr_q;
  slot_t ram_read_slot_q;
  logic ram_data_valid_q;
  slot_t ram_data_slot_q;

  // Holding slots
  hold_count_t hold_used_q;
  slot_t hold_head_q;
  slot_t hold_tail_q;
  logic [URA_VC_HOLD_DEPTH-1:0] hold_full_q;
  logic [URA_VC_HOLD_DEPTH-1:0][WIDTH-1:0] hold_data_q;

  logic [WIDTH-1:0] ram_read_data;
  logic ram_empty;
  logic hold_empty;
  logic head_full;
  logic head_from_ram;
  logic accept;
  logic pop;
  logic hold_pop;
  logic bypass_taken;
  logic ram_data_taken;
  logic ram_data_to_hold;
  hold_count_t hold_after_pop;
  logic hold_room;
  logic read_issue;
  logic write_to_hold;
  logic write_to_ram;
  logic reserve;

  assign ram_empty = (write_ptr_q == read_ptr_q);
  assign hold_empty = (hold_used_q == '0);
  assign head_full = hold_full_q[hold_head_q];
  assign head_from_ram = ram_data_valid_q && (ram_data_slot_q == hold_head_q);
  assign in_ready = (count_q != count_t'(DEPTH));
  assign accept = in_valid && in_ready;

  // Output select
  always_comb begin
    if (!hold_empty) begin
      out_valid = head_full || head_from_ram;
      out_data  = head_full ? hold_data_q[hold_head_q] : ram_read_data;
    end else begin
      out_valid = in_valid && (count_q == '0);
      out_data  = in_data;
    end
  end

  assign pop = out_valid && out_ready;
  assign hold_pop = pop && !hold_empty;
  assign bypass_taken = pop && (count_q == '0);
  assign ram_data_taken = hold_pop && !head_full;
  assign ram_data_to_hold = ram_data_valid_q && !ram_data_taken;
  assign hold_after_pop = hold_used_q - hold_count_t'(hold_pop);
  assign hold_room = (hold_after_pop < hold_count_t'(URA_VC_HOLD_DEPTH));

  // Slot reservation. A record may skip the SRAM only while the SRAM part is
  // empty, which also rules out a read in the same cycle.
  assign read_issue = !ram_empty && hold_room;
  assign write_to_hold = accept && !bypass_taken && ram_empty && hold_room;
  assign write_to_ram = accept && !bypass_taken && !write_to_hold;
  assign reserve = read_issue || write_to_hold;

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (clear) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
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
    end
  end

  // Macro write register. The read of this entry can be requested in the
  // next cycle already, because the macro samples that read a cycle after
  // this write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_q <= 1'b0;
      ram_write_addr_q <= '0;
    end else if (clear) begin
      ram_write_q <= 1'b0;
      ram_write_addr_q <= '0;
    end else begin
      ram_write_q <= write_to_ram;
      if (write_to_ram) begin
        ram_write_addr_q <= write_ptr_q[ADDR_BITS-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_to_ram) begin
      ram_write_data_q <= in_data;
    end
  end

  // Macro read request and read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_q <= 1'b0;
      ram_read_addr_q <= '0;
      ram_read_slot_q <= '0;
      ram_data_valid_q <= 1'b0;
      ram_data_slot_q <= '0;
    end else if (clear) begin
      ram_read_q <= 1'b0;
      ram_read_addr_q <= '0;
      ram_read_slot_q <= '0;
      ram_data_valid_q <= 1'b0;
      ram_data_slot_q <= '0;
    end else begin
      ram_read_q <= read_issue;
      if (read_issue) begin
        ram_read_addr_q <= read_ptr_q[ADDR_BITS-1:0];
        ram_read_slot_q <= hold_tail_q;
      end
      ram_data_valid_q <= ram_read_q;
      if (ram_read_q) begin
        ram_data_slot_q <= ram_read_slot_q;
      end
    end
  end

  // Holding slot pointers and fill flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_used_q <= '0;
      hold_head_q <= '0;
      hold_tail_q <= '0;
      hold_full_q <= '0;
    end else if (clear) begin
      hold_used_q <= '0;
      hold_head_q <= '0;
      hold_tail_q <= '0;
      hold_full_q <= '0;
    end else begin
      if (hold_pop || reserve) begin
        hold_used_q <= hold_after_pop + hold_count_t'(reserve);
      end
      if (hold_pop) begin
        hold_head_q <= next_slot(hold_head_q);
      end
      if (reserve) begin
        hold_tail_q <= next_slot(hold_tail_q);
      end
      for (int unsigned slot = 0; slot < URA_VC_HOLD_DEPTH; slot++) begin
        if (write_to_hold && (hold_tail_q == slot_t'(slot))) begin
          hold_full_q[slot] <= 1'b1;
        end else if (ram_data_to_hold && (ram_data_slot_q == slot_t'(slot))) begin
          hold_full_q[slot] <= 1'b1;
        end else if (hold_pop && (hold_head_q == slot_t'(slot))) begin
          hold_full_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Holding slot data
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < URA_VC_HOLD_DEPTH; slot++) begin
      if (write_to_hold && (hold_tail_q == slot_t'(slot))) begin
        hold_data_q[slot] <= in_data;
      end else if (ram_data_to_hold && (ram_data_slot_q == slot_t'(slot))) begin
        hold_data_q[slot] <= ram_read_data;
      end
    end
  end

  ura_ram_2p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(ram_write_q),
      .wr_addr(ram_write_addr_q),
      .wr_data(ram_write_data_q),
      .rd_en(ram_read_q),
      .rd_addr(ram_read_addr_q),
      .rd_data(ram_read_data)
  );

endmodule
