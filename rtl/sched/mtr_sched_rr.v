// Round-robin arbiter with a one-hot grant in the request cycle.

module mtr_sched_rr #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,  // the grant was taken
    output reg  [N-1:0] gnt
);

  reg     [N-1:0] last;  // one-hot, most recent grant

  integer         i;
  integer         k;
  reg             found;

  // PRIORITY AFTER THE LAST GRANT
  always @* begin
    gnt   = {N{1'b0}};
    found = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      if (last[i]) begin
        for (k = 1; k <= N; k = k + 1) begin
          if (!found && req[(i+k)%N]) begin
            gnt[(i+k)%N] = 1'b1;
            found        = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last <= {{(N - 1) {1'b0}}, 1'b1} << (N - 1);
    end else if (advance && (gnt != {N{1'b0}})) begin
      last <= gnt;
    end
  end

endmodule
