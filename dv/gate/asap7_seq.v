// Flip-flops of the asap7 library that the flow's dff.v leaves out, for Verilator.

// The platform models of these cells are built from UDP tables, which Verilator does not read.
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);

  output reg QN;
  input wire D;
  input wire RESETN;
  input wire SETN;
  input wire CLK;

  // Set wins over reset as in the UDP table, where both low give QN low.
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

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);

  output reg Q;
  input wire D;
  input wire CLK;

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
