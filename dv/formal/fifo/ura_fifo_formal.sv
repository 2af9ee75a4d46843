// Two tagged entries through the common FIFO
//
// The solver picks two pushes, the first and then a later one, and we track
// how many entries are ahead of each. A tagged entry must leave at the pop
// where its count of entries ahead reaches zero, with its data, and the
// second must not leave before the first. Clear drops both tags.
module ura_fifo_formal #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic out_ready,
    input logic pick_first,
    input logic pick_second
);

  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_BITS-1:0] count;

  ura_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(in_valid),
      .in_data(in_data),
      .in_ready(in_ready),
      .out_valid(out_valid),
      .out_data(out_data),
      .out_ready(out_ready),
      .count(count)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // Tags
  logic push;
  logic pop;
  logic first_in_q;
  logic first_out_q;
  logic second_in_q;
  logic second_out_q;
  logic [COUNT_BITS-1:0] first_ahead_q;
  logic [COUNT_BITS-1:0] second_ahead_q;
  logic [WIDTH-1:0] first_data_q;
  logic [WIDTH-1:0] second_data_q;
  logic first_tag;
  logic second_tag;
  logic first_pop;
  logic second_pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign first_tag = push && !clear && pick_first && !first_in_q && !first_out_q;
  assign second_tag = push && !clear && pick_second && (first_in_q || first_out_q)
      && !second_in_q && !second_out_q;
  assign first_pop = pop && first_in_q && (first_ahead_q == '0);
  assign second_pop = pop && second_in_q && (second_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_in_q <= 1'b0;
      first_out_q <= 1'b0;
      second_in_q <= 1'b0;
      second_out_q <= 1'b0;
      first_ahead_q <= '0;
      second_ahead_q <= '0;
    end else if (clear) begin
      first_in_q   <= 1'b0;
      first_out_q  <= 1'b0;
      second_in_q  <= 1'b0;
      second_out_q <= 1'b0;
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
      end else if (second_pop) begin
        second_in_q  <= 1'b0;
        second_out_q <= 1'b1;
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

  // In order, once each, data intact
  always_comb assert (!first_pop || (out_data == first_data_q));
  always_comb assert (!second_pop || (out_data == second_data_q));
  always_comb assert (!second_pop || first_out_q);
  always_comb assert (!first_in_q || (count > first_ahead_q));
  always_comb assert (!second_in_q || (count > second_ahead_q));
  always_comb assert (!(first_in_q && second_in_q) || (first_ahead_q < second_ahead_q));
  always_comb assert (!(second_in_q || second_out_q) || first_in_q || first_out_q);
  always_comb assert (!second_out_q || first_out_q);

  // Handshake and occupancy
  logic [COUNT_BITS-1:0] count_prev_q;
  logic push_prev_q;
  logic pop_prev_q;
  logic clear_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_prev_q <= '0;
      push_prev_q  <= 1'b0;
      pop_prev_q   <= 1'b0;
      clear_prev_q <= 1'b1;
    end else begin
      count_prev_q <= count;
      push_prev_q  <= push;
      pop_prev_q   <= pop;
      clear_prev_q <= clear;
    end
  end

  always_comb assert (count <= COUNT_BITS'(DEPTH));
  always_comb assert (in_ready == (count != COUNT_BITS'(DEPTH)));
  always_comb assert (out_valid == (count != '0));
  always_comb
    assert (clear_prev_q ? (count == '0)
      : (count == count_prev_q + COUNT_BITS'(push_prev_q) - COUNT_BITS'(pop_prev_q)));

  // Storage behind the tags, for the induction
  function automatic logic [PTR_BITS-1:0] slot(logic [COUNT_BITS-1:0] ahead);
    return PTR_BITS'((32'(dut.rd_ptr_q) + 32'(ahead)) % DEPTH);
  endfunction

  always_comb
    assert ((32'(dut.rd_ptr_q) < DEPTH) && (32'(dut.wr_ptr_q) < DEPTH)
      && (32'(dut.wr_ptr_q) == (32'(dut.rd_ptr_q) + 32'(count)) % DEPTH));
  always_comb assert (!first_in_q || (dut.mem_q[slot(first_ahead_q)] == first_data_q));
  always_comb assert (!second_in_q || (dut.mem_q[slot(second_ahead_q)] == second_data_q));

endmodule
