// Two-entry register slice with registered ready on both sides
//
// A flush normally drops the records held. With FLUSH_MARK it drops nothing
// and instead rewrites the MARK_MASK bits of the record waiting behind the
// output to MARK_DATA, which the subordinates use to turn responses of the old
// link into SLVERR while the one already on the output stays as it is.
module ura_prt_skid #(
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
    output logic in_ready,
    input logic [WIDTH-1:0] in_data,
    output logic out_valid,
    input logic out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [1:0] count
);

  logic live_q;
  logic main_valid_q;
  logic spare_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic [WIDTH-1:0] spare_data_q;
  logic [WIDTH-1:0] spare_view;
  logic drop;
  logic mark;
  logic push;
  logic main_load;
  logic spare_load;

  // The ready stays low until the first clock after reset, so nothing is
  // taken while the slice itself is in reset.
  assign in_ready = live_q && !spare_valid_q;
  assign out_valid = main_valid_q;
  assign out_data = main_data_q;
  assign count = {1'b0, main_valid_q} + {1'b0, spare_valid_q};

  assign push = in_valid && in_ready;
  assign main_load = out_ready || !main_valid_q;
  assign spare_load = push && !main_load;

  assign drop = flush && !FLUSH_MARK;
  assign mark = flush && FLUSH_MARK;
  assign spare_view = mark ? ((spare_data_q & ~MARK_MASK) | MARK_DATA) : spare_data_q;

  // Occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      main_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (drop) begin
        spare_valid_q <= 1'b0;
        if (FLUSH_MAIN || main_load) begin
          main_valid_q <= 1'b0;
        end
      end else begin
        if (main_load) begin
          main_valid_q  <= spare_valid_q || push;
          spare_valid_q <= 1'b0;
        end else if (push) begin
          spare_valid_q <= 1'b1;
        end
      end
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (main_load && (spare_valid_q || push)) begin
      main_data_q <= spare_valid_q ? spare_view : in_data;
    end
    if (spare_load || mark) begin
      spare_data_q <= spare_load ? in_data : spare_view;
    end
  end

endmodule
