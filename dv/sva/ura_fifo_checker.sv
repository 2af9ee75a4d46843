// Occupancy and order checks of the common FIFO, bound into every instance
module ura_fifo_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic in_ready,
    input logic out_valid,
    input logic [WIDTH-1:0] out_data,
    input logic out_ready,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Occupancy
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_BITS'(DEPTH));

  a_fifo_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != COUNT_BITS'(DEPTH)));

  a_fifo_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));

  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> count == $past(
      count
  ) + COUNT_BITS'($past(
      push
  )) - COUNT_BITS'($past(
      pop
  )));

  a_fifo_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == '0);

  // Two tagged entries, picked at random pushes. Each must leave at the pop
  // its count of entries ahead gives, with its data, the first before the
  // second. Both tags are free again once the second has left.
  logic pick_first_q;
  logic pick_second_q;
  logic first_in_q;
  logic first_out_q;
  logic second_in_q;
  logic [COUNT_BITS-1:0] first_ahead_q;
  logic [COUNT_BITS-1:0] second_ahead_q;
  logic [WIDTH-1:0] first_data_q;
  logic [WIDTH-1:0] second_data_q;
  logic first_tag;
  logic second_tag;
  logic first_pop;
  logic second_pop;

  assign first_tag = push && !clear && pick_first_q && !first_in_q && !first_out_q;
  assign second_tag = push && !clear && pick_second_q && (first_in_q || first_out_q) && !second_in_q;
  assign first_pop = pop && first_in_q && (first_ahead_q == '0);
  assign second_pop = pop && second_in_q && (second_ahead_q == '0);

  always_ff @(posedge clk) begin
    pick_first_q  <= ($urandom_range(3) == 0);
    pick_second_q <= ($urandom_range(3) == 0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_in_q <= 1'b0;
      first_out_q <= 1'b0;
      second_in_q <= 1'b0;
      first_ahead_q <= '0;
      second_ahead_q <= '0;
    end else if (clear || second_pop) begin
      first_in_q  <= 1'b0;
      first_out_q <= 1'b0;
      second_in_q <= 1'b0;
    end else begin
      if (first_tag) begin
        first_in_q <= 1'b1;
        first_ahead_q <= count - COUNT_BITS'(pop);
      end else if (first_pop) begin
        first_in_q  <= 1'b0;
        first_out_q <= 1'b1;
      end else if (pop && first_in_q) begin
        first_ahead_q <= first_ahead_q - 1'b1;
      end
      if (second_tag) begin
        second_in_q <= 1'b1;
        second_ahead_q <= count - COUNT_BITS'(pop);
      end else if (pop && second_in_q) begin
        second_ahead_q <= second_ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_tag) begin
      first_data_q <= in_data;
    end
    if (second_tag) begin
      second_data_q <= in_data;
    end
  end

  a_fifo_first_data :
  assert property (@(posedge clk) disable iff (!rst_n) first_pop |-> out_data == first_data_q);

  a_fifo_second_data :
  assert property (@(posedge clk) disable iff (!rst_n) second_pop |-> out_data == second_data_q);

  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) second_pop |-> first_out_q);

  a_fifo_first_held :
  assert property (@(posedge clk) disable iff (!rst_n) first_in_q |-> count > first_ahead_q);

  a_fifo_second_held :
  assert property (@(posedge clk) disable iff (!rst_n) second_in_q |-> count > second_ahead_q);

endmodule

bind ura_fifo ura_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (.*);
