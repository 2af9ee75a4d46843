// Flop queue with an empty-queue bypass
module ura_vc_flop_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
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

  logic fifo_in_valid;
  logic fifo_out_valid;
  logic [WIDTH-1:0] fifo_out_data;
  logic bypass_taken;

  // Bypass when empty
  assign bypass_taken = !fifo_out_valid && in_valid && out_ready;
  assign fifo_in_valid = in_valid && !bypass_taken;
  assign out_valid = fifo_out_valid || in_valid;
  assign out_data = fifo_out_valid ? fifo_out_data : in_data;

  ura_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(fifo_in_valid),
      .in_data(in_data),
      .in_ready(in_ready),
      .out_valid(fifo_out_valid),
      .out_data(fifo_out_data),
      .out_ready(out_ready),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed beside in_ready
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
