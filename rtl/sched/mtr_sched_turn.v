// Round-robin batch arbiter in which a requester keeps the grant for up to its quantum of grants.

module mtr_sched_turn #(
    parameter N  = 4,
    parameter QW = 3
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [ N-1:0] req,
    input  wire          advance,  // the grant was taken
    input  wire [N*QW-1:0] quantum,  // grants per turn, at least one
    output reg  [ N-1:0] gnt
);

  reg     [ N-1:0] last;  // one-hot, most recent grant
  reg     [QW-1:0] used;  // grants of the turn of the last requester
  reg              more;  // the last requester's turn allows another grant

  integer          i;
  integer          k;
  reg              found;
  reg     [QW-1:0] next_quantum;

  // PRIORITY AFTER THE LAST GRANT
  // The last requester keeps the grant while its turn lasts and it still requests.
  always @* begin
    gnt   = {N{1'b0}};
    found = 1'b0;
    if (more && ((req & last) != {N{1'b0}})) begin
      gnt   = last;
      found = 1'b1;
    end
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

  always @* begin
    next_quantum = {QW{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (gnt[i]) begin
        next_quantum = quantum[i*QW+:QW];
      end
    end
  end

  // TURN STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last <= {{(N - 1) {1'b0}}, 1'b1} << (N - 1);
      used <= {QW{1'b0}};
      more <= 1'b0;
    end else if (advance && (gnt != {N{1'b0}})) begin
      last <= gnt;
      if (gnt == last) begin
        if (used != {QW{1'b1}}) begin
          used <= used + 1'b1;
        end
        more <= ((used + 1'b1) < next_quantum) && (used != {QW{1'b1}});
      end else begin
        used <= {{(QW - 1) {1'b0}}, 1'b1};
        more <= ({{(QW - 1) {1'b0}}, 1'b1} < next_quantum);
      end
    end
  end

endmodule
