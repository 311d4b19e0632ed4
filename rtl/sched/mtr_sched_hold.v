// Queue of chosen drain turns waiting behind the current item of the issue stage.

module mtr_sched_hold #(
    parameter TEN   = 4,
    parameter TEN_W = 2,
    parameter LEN_W = 6,  // hold length, up to one batch of vectors
    parameter SUM_W = 9   // lengths of all queued holds
) (
    clk,
    rst_n,
    push,
    push_ten,
    push_len,
    pop,
    drop,
    head_valid,
    head_ten,
    head_len,
    count,
    sum,
    sum_next
);

  localparam CNT_W = $clog2(TEN + 1);

  input wire clk;
  input wire rst_n;

  // CHOICE AND PROMOTE
  input wire push;
  input wire [TEN_W-1:0] push_ten;
  input wire [LEN_W-1:0] push_len;
  input wire pop;  // the head becomes the current item
  input wire [TEN-1:0] drop;  // tenants whose holds leave the queue

  // STATE
  output wire head_valid;
  output wire [TEN_W-1:0] head_ten;
  output wire [LEN_W-1:0] head_len;
  output reg [CNT_W-1:0] count;
  output reg [SUM_W-1:0] sum;
  output reg [SUM_W-1:0] sum_next;

  reg [TEN_W-1:0] q_ten[0:TEN-1];
  reg [LEN_W-1:0] q_len[0:TEN-1];

  assign head_valid = (count != {CNT_W{1'b0}}) && !drop[q_ten[0]];
  assign head_ten   = q_ten[0];
  assign head_len   = q_len[0];

  // COMPACTION
  // Every tenant has at most one hold in flight, so the survivors and the new entry always fit.
  reg [TEN_W-1:0] n_ten[0:TEN-1];
  reg [LEN_W-1:0] n_len[0:TEN-1];
  reg [CNT_W-1:0] n_count;
  reg keep;
  integer i;
  always @* begin
    n_count  = {CNT_W{1'b0}};
    sum_next = {SUM_W{1'b0}};
    for (i = 0; i < TEN; i = i + 1) begin
      n_ten[i] = q_ten[i];
      n_len[i] = q_len[i];
    end
    for (i = 0; i < TEN; i = i + 1) begin
      keep = (i < count) && !drop[q_ten[i]] && !((i == 0) && pop);
      if (keep) begin
        n_ten[n_count[TEN_W-1:0]] = q_ten[i];
        n_len[n_count[TEN_W-1:0]] = q_len[i];
        sum_next = sum_next + {{(SUM_W - LEN_W) {1'b0}}, q_len[i]};
        n_count = n_count + 1'b1;
      end
    end
    if (push && (n_count < TEN)) begin
      n_ten[n_count[TEN_W-1:0]] = push_ten;
      n_len[n_count[TEN_W-1:0]] = push_len;
      sum_next = sum_next + {{(SUM_W - LEN_W) {1'b0}}, push_len};
      n_count = n_count + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {CNT_W{1'b0}};
      sum   <= {SUM_W{1'b0}};
      for (i = 0; i < TEN; i = i + 1) begin
        q_ten[i] <= {TEN_W{1'b0}};
        q_len[i] <= {LEN_W{1'b0}};
      end
    end else begin
      count <= n_count;
      sum   <= sum_next;
      for (i = 0; i < TEN; i = i + 1) begin
        q_ten[i] <= n_ten[i];
        q_len[i] <= n_len[i];
      end
    end
  end

endmodule
