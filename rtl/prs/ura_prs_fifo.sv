// Payload FIFO that shows its two oldest flits and pops up to two a cycle
module ura_prs_fifo
  import ura_pkg::*;
  import ura_prs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic write_valid,
    input ura_prs_flit_t write_flit,
    output logic write_room,
    input logic [URA_PRS_POP_BITS-1:0] pop_count,
    output ura_prs_flit_t head_flit,
    output ura_prs_flit_t next_flit,
    output logic [URA_PRS_COUNT_BITS-1:0] count
);

  ura_prs_flit_t mem_q[URA_PRS_FIFO_DEPTH];
  logic [URA_PRS_PTR_BITS-1:0] write_ptr_q;
  logic [URA_PRS_PTR_BITS-1:0] read_ptr_q;
  logic [URA_PRS_PTR_BITS-1:0] read_next_ptr_q;
  logic [URA_PRS_PTR_BITS-1:0] read_ptr_next;
  logic [URA_PRS_PTR_BITS-1:0] read_next_ptr_next;
  logic [URA_PRS_COUNT_BITS-1:0] count_q;
  logic [URA_PRS_COUNT_BITS-1:0] count_pushed;
  logic [URA_PRS_COUNT_BITS-1:0] count_next;
  logic push;

  // Room and reads from registered state only
  assign write_room = (count_q != URA_PRS_COUNT_BITS'(URA_PRS_FIFO_DEPTH));
  assign push = write_valid && write_room;
  assign head_flit = mem_q[read_ptr_q];
  assign next_flit = mem_q[read_next_ptr_q];
  assign count = count_q;

  // The pop count arrives late in the cycle, so every outcome is formed
  // beforehand and the pop count only selects one
  assign count_pushed = count_q + URA_PRS_COUNT_BITS'(push);

  always_comb begin
    case (pop_count)
      2'd1: begin
        read_ptr_next = read_next_ptr_q;
        read_next_ptr_next = read_next_ptr_q + 1'b1;
        count_next = count_pushed - 1'b1;
      end
      2'd2: begin
        read_ptr_next = read_next_ptr_q + 1'b1;
        read_next_ptr_next = read_ptr_q + URA_PRS_PTR_BITS'(3);
        count_next = count_pushed - URA_PRS_COUNT_BITS'(2);
      end
      default: begin
        read_ptr_next = read_ptr_q;
        read_next_ptr_next = read_next_ptr_q;
        count_next = count_pushed;
      end
    endcase
  end

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      read_next_ptr_q <= URA_PRS_PTR_BITS'(1);
      count_q <= '0;
    end else if (clear) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      read_next_ptr_q <= URA_PRS_PTR_BITS'(1);
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      read_ptr_q <= read_ptr_next;
      read_next_ptr_q <= read_next_ptr_next;
      count_q <= count_next;
    end
  end

  // Storage holds data only, so it needs no reset
  always_ff @(posedge clk) begin
    if (push && !clear) begin
      mem_q[write_ptr_q] <= write_flit;
    end
  end

endmodule
