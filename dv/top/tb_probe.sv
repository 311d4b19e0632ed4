// Scheduler inputs that the top-level harness records: ingress ring occupancy.

/* verilator coverage_off */
module mtr_tb_probe #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    io_sch_avail,
    io_sch_lavail
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [TEN*(AING_AW+1)-1:0] io_sch_avail;
  input wire [TEN*(LING_AW+1)-1:0] io_sch_lavail;

  import "DPI-C" function void tb_ring_level(
    input int tenant,
    input int ring,
    input int level
  );

  reg [TEN*(AING_AW+1)-1:0] avail_last;
  reg [TEN*(LING_AW+1)-1:0] lavail_last;
  integer t;

  // REPORT ON CHANGE
  always @(posedge clk) begin
    if (rst_n) begin
      for (t = 0; t < TEN; t = t + 1) begin
        if (io_sch_avail[t*(AING_AW+1)+:AING_AW+1] != avail_last[t*(AING_AW+1)+:AING_AW+1])
          tb_ring_level(t, 0, int'(io_sch_avail[t*(AING_AW+1)+:AING_AW+1]));
        if (io_sch_lavail[t*(LING_AW+1)+:LING_AW+1] != lavail_last[t*(LING_AW+1)+:LING_AW+1])
          tb_ring_level(t, 1, int'(io_sch_lavail[t*(LING_AW+1)+:LING_AW+1]));
      end
    end
    avail_last  <= io_sch_avail;
    lavail_last <= io_sch_lavail;
  end

endmodule
/* verilator coverage_on */

bind mtr_sched mtr_tb_probe #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_tb_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .io_sch_avail (io_sch_avail),
    .io_sch_lavail(io_sch_lavail)
);
