// Flop models for Verilator

`timescale 1ns / 10ps

// Flop without reset
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

// Flop with asynchronous set and reset, output inverted
// A low SETN wins over a low RESETN, as in the library's table, and gives QN low.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire RESETN,
    input  wire SETN,
    input  wire CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule
