// Reset synchronizer, asserted asynchronously and released after two clock edges.

module mtr_rst_sync (
    input  wire clk,
    input  wire arst_n,
    output wire rst_n_sync
);

  localparam STAGES = 2;

  reg [STAGES-1:0] sync_q;

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_sync = sync_q[STAGES-1];

endmodule
