// Power of one output sample, zI^2 + zQ^2.

module mtr_dlout_power #(
    parameter SMP_W = 16
) (
    input  wire [2*SMP_W-1:0] z,     // {zQ, zI}
    output wire [2*SMP_W-1:0] power  // at most 2^31, unsigned
);

  wire signed [SMP_W-1:0] z_i = z[SMP_W-1:0];
  wire signed [SMP_W-1:0] z_q = z[2*SMP_W-1:SMP_W];

  assign power = z_i * z_i + z_q * z_q;

endmodule
