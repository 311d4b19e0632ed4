// Hold queue and issue-stage bookkeeping of the drain turns.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_hold_chk #(
    parameter TEN   = 4,
    parameter TEN_W = 2,
    parameter LEN_W = 6,
    parameter SUM_W = 9
) (
    clk,
    rst_n,
    count,
    sum,
    q_ten,
    q_len
);

  localparam CNT_W = $clog2(TEN + 1);
  localparam [LEN_W-1:0] LEN_MAX = 48;  // BATCH_MAX
  localparam [CNT_W-1:0] COUNT_MAX = TEN[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] count;
  input wire [SUM_W-1:0] sum;
  input wire [TEN_W-1:0] q_ten[0:TEN-1];
  input wire [LEN_W-1:0] q_len[0:TEN-1];

  // QUEUE CONTENTS
  // Every queued hold is one to BATCH_MAX slots long, the sum counts exactly the queued entries,
  // and no tenant has two entries.
  reg [SUM_W-1:0] total;
  reg lengths_ok;
  reg tenants_ok;
  integer i;
  integer j;
  always @* begin
    total = {SUM_W{1'b0}};
    lengths_ok = 1'b1;
    tenants_ok = 1'b1;
    for (i = 0; i < TEN; i = i + 1) begin
      if (i < count) begin
        total = total + {{(SUM_W - LEN_W) {1'b0}}, q_len[i]};
        lengths_ok = lengths_ok && (q_len[i] != {LEN_W{1'b0}}) && (q_len[i] <= LEN_MAX);
        for (j = 0; j < i; j = j + 1) begin
          tenants_ok = tenants_ok && (q_ten[j] != q_ten[i]);
        end
      end
    end
  end

  a_hold_count :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_MAX);
  a_hold_sum :
  assert property (@(posedge clk) disable iff (!rst_n) sum == total);
  a_hold_lengths :
  assert property (@(posedge clk) disable iff (!rst_n) lengths_ok);
  a_hold_tenants :
  assert property (@(posedge clk) disable iff (!rst_n) tenants_ok);

endmodule

bind mtr_sched_hold mtr_sched_hold_chk #(
    .TEN  (TEN),
    .TEN_W(TEN_W),
    .LEN_W(LEN_W),
    .SUM_W(SUM_W)
) u_mtr_sched_hold_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .count(count),
    .sum  (sum),
    .q_ten(q_ten),
    .q_len(q_len)
);
