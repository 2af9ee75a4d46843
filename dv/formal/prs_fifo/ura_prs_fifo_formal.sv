// Two tagged entries through the parser payload FIFO
//
// The solver picks two writes, the first and then a later one, and we track
// how many entries are ahead of each. A tagged entry shows as the head when
// none is ahead and as the next flit when one is, and it must leave with the
// pop that reaches it. The pop count follows the framer's rule of at most two
// and never more than the FIFO holds. Clear drops both tags.
module ura_prs_fifo_formal
  import ura_pkg::*;
  import ura_prs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic write_valid,
    input ura_prs_flit_t write_flit,
    input logic [URA_PRS_POP_BITS-1:0] pop_count,
    input logic pick_first,
    input logic pick_second
);

  localparam int unsigned COUNT_BITS = URA_PRS_COUNT_BITS;
  localparam logic [COUNT_BITS-1:0] DEPTH = COUNT_BITS'(URA_PRS_FIFO_DEPTH);

  logic write_room;
  ura_prs_flit_t head_flit;
  ura_prs_flit_t next_flit;
  logic head_credit_next;
  logic head_present;
  logic next_present;
  logic [URA_PRS_STRIP_COPIES-1:0] next_strip;
  logic [COUNT_BITS-1:0] count;

  ura_prs_fifo dut (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .write_valid(write_valid),
      .write_flit(write_flit),
      .write_room(write_room),
      .pop_count(pop_count),
      .head_flit(head_flit),
      .next_flit(next_flit),
      .head_credit_next(head_credit_next),
      .head_present(head_present),
      .next_present(next_present),
      .next_strip(next_strip),
      .count(count)
  );

  // Reset in the first cycle only, and the framer's pop rule
  logic init_q = 1'b1;
  logic [COUNT_BITS-1:0] pops;

  assign pops = COUNT_BITS'(pop_count);

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
    assume ((pop_count <= 2'd2) && (pops <= count));
  end

  // Tags
  logic push;
  logic first_in_q;
  logic first_out_q;
  logic second_in_q;
  logic second_out_q;
  logic [COUNT_BITS-1:0] first_ahead_q;
  logic [COUNT_BITS-1:0] second_ahead_q;
  ura_prs_flit_t first_flit_q;
  ura_prs_flit_t second_flit_q;
  logic first_tag;
  logic second_tag;
  logic first_pop;
  logic second_pop;

  assign push = write_valid && write_room;
  assign first_tag = push && !clear && pick_first && !first_in_q && !first_out_q;
  assign second_tag = push && !clear && pick_second && (first_in_q || first_out_q)
      && !second_in_q && !second_out_q;
  assign first_pop = first_in_q && (first_ahead_q < pops);
  assign second_pop = second_in_q && (second_ahead_q < pops);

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
        first_ahead_q <= count - pops;
      end else if (first_pop) begin
        first_in_q  <= 1'b0;
        first_out_q <= 1'b1;
      end else if (first_in_q) begin
        first_ahead_q <= first_ahead_q - pops;
      end
      if (second_tag) begin
        second_in_q <= 1'b1;
        second_ahead_q <= count - pops;
      end else if (second_pop) begin
        second_in_q  <= 1'b0;
        second_out_q <= 1'b1;
      end else if (second_in_q) begin
        second_ahead_q <= second_ahead_q - pops;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_tag) begin
      first_flit_q <= write_flit;
    end
    if (second_tag) begin
      second_flit_q <= write_flit;
    end
  end

  // In order, once each, data intact
  always_comb begin
    assert (!(first_in_q && (first_ahead_q == '0)) || (head_flit == first_flit_q));
    assert (!(first_in_q && (first_ahead_q == 4'd1)) || (next_flit == first_flit_q));
    assert (!(second_in_q && (second_ahead_q == '0)) || (head_flit == second_flit_q));
    assert (!(second_in_q && (second_ahead_q == 4'd1)) || (next_flit == second_flit_q));
    assert (!second_pop || first_out_q || first_pop);
    assert (!first_in_q || (count > first_ahead_q));
    assert (!second_in_q || (count > second_ahead_q));
    assert (!(first_in_q && second_in_q) || (first_ahead_q < second_ahead_q));
    assert (!(second_in_q || second_out_q) || first_in_q || first_out_q);
    assert (!second_out_q || first_out_q);
  end

  // Room, occupancy and the head credit flag taken ahead
  logic [COUNT_BITS-1:0] count_prev_q;
  logic push_prev_q;
  logic [COUNT_BITS-1:0] pops_prev_q;
  logic clear_prev_q;
  logic head_credit_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_prev_q <= '0;
      push_prev_q <= 1'b0;
      pops_prev_q <= '0;
      clear_prev_q <= 1'b1;
      head_credit_prev_q <= 1'b0;
    end else begin
      count_prev_q <= count;
      push_prev_q <= push;
      pops_prev_q <= pops;
      clear_prev_q <= clear;
      head_credit_prev_q <= head_credit_next;
    end
  end

  always_comb begin
    assert (count <= DEPTH);
    assert (write_room == (count != DEPTH));
    assert (clear_prev_q ? (count == '0)
        : (count == count_prev_q + COUNT_BITS'(push_prev_q) - pops_prev_q));
    assert (clear_prev_q || (count == '0) || (head_flit.credit == head_credit_prev_q));
  end

  // Registered presence flags and credit strip selects follow the count
  always_comb begin
    assert (head_present == (count != '0));
    assert (next_present == (count > COUNT_BITS'(1)));
    assert (next_strip == {URA_PRS_STRIP_COPIES{next_present && next_flit.credit}});
  end

  // Storage behind the tags, for the induction
  always_comb begin
    assert (!first_in_q || (dut.entry_q[first_ahead_q[2:0]] == first_flit_q));
    assert (!second_in_q || (dut.entry_q[second_ahead_q[2:0]] == second_flit_q));
  end

endmodule
