// Reset flops of the SG13G2 library for the Verilator gate-level models
//
// The PDK models build these cells on the ihp_dff_r primitive. Verilator
// evaluates that table after the flops that feed it have already taken the
// clock edge, so data can pass two flops in one cycle. We model the cells the
// netlists use with edge-triggered processes instead, which Verilator orders
// like any other flop. Icarus keeps the PDK models for the reset check.

module sg13g2_dfrbpq_1 (
    output reg  Q,
    input  wire CLK,
    input  wire D,
    input  wire RESET_B
);
  always @(posedge CLK or negedge RESET_B) begin
    if (!RESET_B) Q <= 1'b0;
    else Q <= D;
  end
endmodule

module sg13g2_dfrbpq_2 (
    output reg  Q,
    input  wire CLK,
    input  wire D,
    input  wire RESET_B
);
  always @(posedge CLK or negedge RESET_B) begin
    if (!RESET_B) Q <= 1'b0;
    else Q <= D;
  end
endmodule

module sg13g2_dfrbp_1 (
    output reg  Q,
    output wire Q_N,
    input  wire CLK,
    input  wire D,
    input  wire RESET_B
);
  always @(posedge CLK or negedge RESET_B) begin
    if (!RESET_B) Q <= 1'b0;
    else Q <= D;
  end
  assign Q_N = !Q;
endmodule

module sg13g2_dfrbp_2 (
    output reg  Q,
    output wire Q_N,
    input  wire CLK,
    input  wire D,
    input  wire RESET_B
);
  always @(posedge CLK or negedge RESET_B) begin
    if (!RESET_B) Q <= 1'b0;
    else Q <= D;
  end
  assign Q_N = !Q;
endmodule
