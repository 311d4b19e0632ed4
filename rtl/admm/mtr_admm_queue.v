// Ordered queue of slot numbers whose entries can be cancelled in place by tenant.

module mtr_admm_queue #(
    parameter DEPTH  = 8,
    parameter SLOT_W = 3,
    parameter TEN    = 4,
    parameter TEN_W  = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              push,
    input  wire [SLOT_W-1:0] push_slot,
    input  wire              pop,
    input  wire [   TEN-1:0] kill,        // cancel every entry of these tenants
    output wire              head_valid,
    output wire [SLOT_W-1:0] head_slot
);

  // The slot number is {tenant, batch slot}, so the tenant is its top bits.
  localparam CNT_W = $clog2(DEPTH + 1);

  reg  [SLOT_W-1:0] entry_slot                                             [0:DEPTH-1];
  reg  [ DEPTH-1:0] entry_live;
  reg  [ CNT_W-1:0] count;

  // A cancelled entry leaves from the head on its own.
  wire              head_dead = (count != {CNT_W{1'b0}}) && !entry_live[0];
  wire              shift = pop || head_dead;
  wire [ CNT_W-1:0] count_shifted = shift ? count - 1'b1 : count;

  assign head_valid = entry_live[0] && (count != {CNT_W{1'b0}});
  assign head_slot  = entry_slot[0];

  // NEXT ENTRIES
  reg     [SLOT_W-1:0] next_slot [0:DEPTH-1];
  reg     [ DEPTH-1:0] next_live;
  integer              index;

  always @(*) begin
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (shift && (index < DEPTH - 1)) begin
        next_slot[index] = entry_slot[(index+1)%DEPTH];
        next_live[index] = entry_live[(index+1)%DEPTH];
      end else if (shift) begin
        next_slot[index] = entry_slot[index];
        next_live[index] = 1'b0;
      end else begin
        next_slot[index] = entry_slot[index];
        next_live[index] = entry_live[index];
      end
      if (kill[next_slot[index][SLOT_W-1-:TEN_W]]) begin
        next_live[index] = 1'b0;
      end
      if (push && (index[CNT_W-1:0] == count_shifted)) begin
        next_slot[index] = push_slot;
        next_live[index] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count      <= {CNT_W{1'b0}};
      entry_live <= {DEPTH{1'b0}};
    end else begin
      count      <= count_shifted + {{(CNT_W - 1) {1'b0}}, push};
      entry_live <= next_live;
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < DEPTH; index = index + 1) begin
      entry_slot[index] <= next_slot[index];
    end
  end

endmodule
