// ADMM budgets of one tenant's AUTO jobs: the floor of a new UL job and the budget of an EST job.

module mtr_sched_budget #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4,
    parameter QUEUE_DEPTH = 16  // descriptor queue entries
) (
    clk,
    rst_n,
    ten_rst,
    push,
    push_type,
    push_kind,
    push_budget,
    pop,
    auto_hold,
    act_gnt,
    act_est,
    head_kind,
    head_budget,
    claim_ok,
    claim_bank,
    note_gnt,
    note_cancel,
    note_bank,
    floor,
    est_hold,
    est_budget
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PTR_W = $clog2(QUEUE_DEPTH);
  localparam BANKS = 2;

  input wire clk;
  input wire rst_n;
  input wire ten_rst;

  // DESCRIPTOR QUEUE
  input wire push;  // an admitted entry is written
  input wire [1:0] push_type;
  input wire [1:0] push_kind;
  input wire [GROUP_W-1:0] push_budget;  // b* of an AUTO UL job, the own budget otherwise
  input wire pop;  // the head entry leaves

  // ADMISSION
  input wire auto_hold;  // an AUTO UL push of the tenant was in admission last cycle
  output wire [GROUP_W-1:0] floor;  // least ADMM budget of a new AUTO UL job

  // ACTIVATION AND BANKS
  input wire act_gnt;
  input wire act_est;
  input wire [1:0] head_kind;
  input wire [GROUP_W-1:0] head_budget;
  input wire claim_ok;
  input wire claim_bank;
  input wire note_gnt;
  input wire note_cancel;
  input wire note_bank;
  output wire est_hold;  // an AUTO EST job must not request activation
  output reg [GROUP_W-1:0] est_budget;  // effective budget of the EST job started last

  // Tree reduction over the queue mirror, every entry masked beforehand.
  function [GROUP_W-1:0] tree_max;
    input [QUEUE_DEPTH*GROUP_W-1:0] values;
    reg [QUEUE_DEPTH*GROUP_W-1:0] work;
    reg [GROUP_W-1:0] a;
    reg [GROUP_W-1:0] b;
    integer step;
    integer k;
    begin
      work = values;
      for (step = 1; step < QUEUE_DEPTH; step = step * 2) begin
        for (k = 0; k + step < QUEUE_DEPTH; k = k + 2 * step) begin
          a = work[k*GROUP_W+:GROUP_W];
          b = work[(k+step)*GROUP_W+:GROUP_W];
          work[k*GROUP_W+:GROUP_W] = (b > a) ? b : a;
        end
      end
      tree_max = work[GROUP_W-1:0];
    end
  endfunction

  // QUEUE MIRROR
  // The mirror follows the descriptor queue entry for entry. An AUTO EST entry keeps its effective
  // budget, which starts at its own budget and is lowered by the b* of every AUTO UL job pushed
  // behind it. A job ahead of the entry never lowers it, so the value only falls while it waits.
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [QUEUE_DEPTH-1:0] est_auto;  // the entry is an AUTO EST job
  reg [GROUP_W-1:0] effective[0:QUEUE_DEPTH-1];

  wire push_ul_auto = (push_type == JOB_UL) && (push_kind == KIND_AUTO);
  wire push_est_auto = (push_type == JOB_EST) && (push_kind == KIND_AUTO);

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr   <= {PTR_W{1'b0}};
      rd_ptr   <= {PTR_W{1'b0}};
      est_auto <= {QUEUE_DEPTH{1'b0}};
    end else if (ten_rst) begin
      wr_ptr   <= {PTR_W{1'b0}};
      rd_ptr   <= {PTR_W{1'b0}};
      est_auto <= {QUEUE_DEPTH{1'b0}};
    end else begin
      if (pop) begin
        rd_ptr           <= rd_ptr + 1'b1;
        est_auto[rd_ptr] <= 1'b0;
      end
      if (push) begin
        wr_ptr           <= wr_ptr + 1'b1;
        est_auto[wr_ptr] <= push_est_auto;
      end
    end
  end

  // Every queued entry is lowered, only the AUTO EST ones are read. The free entry at the write
  // pointer takes the pushed value.
  always @(posedge clk) begin
    for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
      if (push && push_ul_auto && (push_budget < effective[i])) begin
        effective[i] <= push_budget;
      end
    end
    if (push) begin
      effective[wr_ptr] <= push_budget;
    end
  end

  // QUEUE BOUND
  // The largest effective budget of the queued AUTO EST jobs, from the mirror of the previous
  // cycle.
  reg [QUEUE_DEPTH*GROUP_W-1:0] est_values;

  always @* begin
    for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
      est_values[i*GROUP_W+:GROUP_W] = est_auto[i] ? effective[i] : {GROUP_W{1'b0}};
    end
  end

  reg [GROUP_W-1:0] est_queued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_queued <= {GROUP_W{1'b0}};
    end else begin
      est_queued <= tree_max(est_values);
    end
  end

  // EFFECTIVE BUDGET OF THE HEAD
  // The claim in cycle g reads the head entry as it was in cycle g - 2, the same age as the
  // queue bound that a push in cycle g - 1 reads.
  reg [GROUP_W-1:0] head_queued;
  reg [GROUP_W-1:0] head_effective;

  always @(posedge clk) begin
    head_queued    <= effective[rd_ptr];
    head_effective <= (head_kind == KIND_AUTO) ? head_queued : head_budget;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_budget <= {GROUP_W{1'b0}};
    end else if (act_gnt && act_est) begin
      est_budget <= head_effective;
    end
  end

  // An AUTO EST job starts only when no AUTO UL push of its tenant was in admission in the cycle
  // its budget was read. A push that read the queue before the EST job entered it is then behind
  // it in the queue, and its b* is counted.
  assign est_hold = auto_hold;

  // BANK RECORDS
  // The budget of each AUTO bank counts from its claim until the bank is claimed again,
  // cancelled or reset. A bank that is ready with no reference can still be bound, so it keeps
  // its record.
  reg [GROUP_W-1:0] bank_budget[0:BANKS-1];
  wire claim_auto = (head_kind == KIND_AUTO);
  integer n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < BANKS; n = n + 1) begin
        bank_budget[n] <= {GROUP_W{1'b0}};
      end
    end else if (ten_rst) begin
      for (n = 0; n < BANKS; n = n + 1) begin
        bank_budget[n] <= {GROUP_W{1'b0}};
      end
    end else begin
      for (n = 0; n < BANKS; n = n + 1) begin
        if (act_gnt && act_est && claim_ok && (claim_bank == n[0])) begin
          bank_budget[n] <= claim_auto ? head_effective : {GROUP_W{1'b0}};
        end else if (note_gnt && note_cancel && (note_bank == n[0])) begin
          bank_budget[n] <= {GROUP_W{1'b0}};
        end
      end
    end
  end

  // FLOOR
  wire [GROUP_W-1:0] bank_most = (bank_budget[1] > bank_budget[0]) ? bank_budget[1] : bank_budget[0];

  assign floor = (est_queued > bank_most) ? est_queued : bank_most;

endmodule
