// Register slice checks, bound into every instance
module ura_prt_skid_checker #(
    parameter int unsigned WIDTH = 8,
    parameter bit FLUSH_MAIN = 1'b1,
    parameter bit FLUSH_MARK = 1'b0,
    parameter logic [WIDTH-1:0] MARK_MASK = '0,
    parameter logic [WIDTH-1:0] MARK_DATA = '0
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [1:0] count
);

  logic push;
  logic pop;
  logic live_q;
  logic keep_head;
  logic drop;
  logic [1:0][WIDTH-1:0] model_view;
  logic [1:0] model_count_q;
  logic [1:0] model_count_d;
  logic [1:0][WIDTH-1:0] model_q;
  logic [1:0][WIDTH-1:0] model_d;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // A flush empties the slice and drops a record taken in the same cycle.
  // Without FLUSH_MAIN the record on the output stays unless it leaves now.
  assign keep_head = !FLUSH_MAIN && (model_count_q != '0) && !pop;
  assign drop = flush && !FLUSH_MARK;

  // With FLUSH_MARK a flush keeps the queue and rewrites the second record
  always_comb begin
    model_view = model_q;
    if (flush && FLUSH_MARK && (model_count_q == 2'd2)) begin
      model_view[1] = (model_q[1] & ~MARK_MASK) | MARK_DATA;
    end
  end

  // Reference queue, head first
  always_comb begin
    model_d = model_view;
    if (drop) begin
      model_count_d = keep_head ? 2'd1 : 2'd0;
    end else begin
      model_count_d = model_count_q + 2'(push) - 2'(pop);
      if (pop) begin
        model_d[0] = model_view[1];
      end
      if (push && ((model_count_q - 2'(pop)) < 2'd2)) begin
        model_d[1'(model_count_q-2'(pop))] = in_data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      model_count_q <= '0;
    end else begin
      live_q <= 1'b1;
      model_count_q <= model_count_d;
    end
  end

  always_ff @(posedge clk) begin
    model_q <= model_d;
  end

  // Occupancy and ready
  a_skid_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count_q);

  a_skid_bound :
  assert property (@(posedge clk) disable iff (!rst_n) model_count_q <= 2'd2);

  a_skid_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (live_q && (model_count_q != 2'd2)));

  a_skid_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (model_count_q != '0));

  // Records leave in order, each exactly once
  a_skid_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == model_q[0]);

  a_skid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !(drop && FLUSH_MAIN) |=> out_valid && $stable(out_data));

  // Flush
  a_skid_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n) drop && !keep_head |=> count == '0);

  a_skid_flush_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop && keep_head |=> (count == 2'd1) && $stable(out_data));

endmodule

bind ura_prt_skid ura_prt_skid_checker #(
    .WIDTH(WIDTH),
    .FLUSH_MAIN(FLUSH_MAIN),
    .FLUSH_MARK(FLUSH_MARK),
    .MARK_MASK (MARK_MASK),
    .MARK_DATA (MARK_DATA)
) u_skid_checker (.*);
