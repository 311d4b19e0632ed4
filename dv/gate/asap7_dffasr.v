// Flip-flop with asynchronous set and reset of the asap7 library, for Verilator.

// The platform model of this cell is built from UDP tables, which Verilator does not read. Set
// wins over reset as in the table (both low give QN low). The other cells come from the
// platform's own Verilog.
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
