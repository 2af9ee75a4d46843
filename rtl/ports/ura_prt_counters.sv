// Event counter bank, 32-bit wrapping, cleared by a register write
module ura_prt_counters
  import ura_ports_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [URA_COUNTERS-1:0][URA_COUNTER_ADD_BITS-1:0] count_add,
    input logic [URA_COUNTERS-1:0] count_clear,
    output logic [URA_COUNTERS-1:0][31:0] count_value
);

  logic [URA_COUNTERS-1:0][31:0] count_q;
  logic [URA_COUNTERS-1:0] skip_q;

  assign count_value = count_q;

  // Events arrive one cycle late, registered. At a clear we keep the event
  // from the cycle before the write and skip the one from the write cycle
  // itself, which is the event the write is defined to lose.
  for (genvar c = 0; c < URA_COUNTERS; c++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[c] <= '0;
        skip_q[c]  <= 1'b0;
      end else begin
        skip_q[c] <= count_clear[c];
        if (count_clear[c]) begin
          count_q[c] <= 32'(count_add[c]);
        end else if (!skip_q[c] && (count_add[c] != '0)) begin
          count_q[c] <= count_q[c] + 32'(count_add[c]);
        end
      end
    end
  end

endmodule
