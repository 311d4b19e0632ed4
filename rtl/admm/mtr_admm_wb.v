// Write-back of ADMM tile results: box, multiplier update and final values.

module mtr_admm_wb #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    fire_valid,
    fire_live,
    fire_slot,
    fire_group,
    fire_first,
    fire_last,
    fire_batch_last,
    fire_box,
    csr_ten_rst,
    ap_adm_x,
    lam_re,
    lam_raddr,
    lam_rdata,
    state_we,
    state_waddr,
    lam_wdata,
    diff_wdata,
    final_we,
    final_wdata,
    finish_valid,
    finish_slot
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSLOT = TEN * ASLOTS;
  localparam BSLOT_W = $clog2(NSLOT);
  localparam GROUPS = BATCH_MAX / TILES;
  localparam GRP_W = $clog2(GROUPS);
  localparam ROWS = NSLOT * GROUPS;
  localparam ROW_W = $clog2(ROWS);
  localparam [ROW_W-1:0] GROUPS_R = GROUPS[ROW_W-1:0];
  localparam VALS = TILES * LAY * 2;  // real values per tile op
  localparam DIFF_W = SMP_W + 1;
  localparam RESULT = ADM_TILE_LAT + 1;  // record at the result
  localparam BOX = RESULT + 1;  // record at the first box stage
  localparam STAGES = RESULT + 2;  // record at the second box stage
  localparam REC_W = 3 + GRP_W + BSLOT_W;

  input wire clk;
  input wire rst_n;

  // ISSUED OP
  input wire fire_valid;
  input wire fire_live;
  input wire [BSLOT_W-1:0] fire_slot;
  input wire [GRP_W-1:0] fire_group;
  input wire fire_first;
  input wire fire_last;
  input wire fire_batch_last;
  input wire [SMP_W-1:0] fire_box;
  input wire [TEN-1:0] csr_ten_rst;

  // RESULT
  input wire [TVEC_W-1:0] ap_adm_x;

  // STATE MEMORIES
  output wire lam_re;
  output wire [ROW_W-1:0] lam_raddr;
  input wire [TVEC_W-1:0] lam_rdata;
  output wire state_we;
  output wire [ROW_W-1:0] state_waddr;
  output wire [TVEC_W-1:0] lam_wdata;
  output wire [VALS*DIFF_W-1:0] diff_wdata;
  output wire final_we;
  output wire [TVEC_W-1:0] final_wdata;
  output reg finish_valid;
  output reg [BSLOT_W-1:0] finish_slot;

  function [ROW_W-1:0] row_of;
    input [BSLOT_W-1:0] slot_id;
    input [GRP_W-1:0] group_id;
    begin
      row_of = {{(ROW_W - BSLOT_W) {1'b0}}, slot_id} * GROUPS_R +
          {{(ROW_W - GRP_W) {1'b0}}, group_id};
    end
  endfunction

  // OP RECORDS
  // The array returns each tile op at a fixed latency, so the record of stage RESULT belongs to
  // the result in that cycle. The result is registered, and the lambda read issued at the result
  // meets it there. The box takes two more stages, and lambda and d are written three cycles
  // after the result, still two cycles before the same group of the next iteration reads them.
  reg     [   STAGES:1] rec_valid;
  reg     [   STAGES:1] rec_live;
  reg     [BSLOT_W-1:0] rec_slot       [1:STAGES];
  reg     [  GRP_W-1:0] rec_group      [1:STAGES];
  reg     [   STAGES:1] rec_first;
  reg     [   STAGES:1] rec_last;
  reg     [   STAGES:1] rec_batch_last;
  reg     [  SMP_W-1:0] rec_box        [1:STAGES];
  integer               stage;

  function kill_of;
    input [TEN_W-1:0] tenant;
    input [TEN-1:0] rst;
    begin
      kill_of = rst[tenant];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= {STAGES{1'b0}};
      rec_live  <= {STAGES{1'b0}};
    end else begin
      rec_valid[1] <= fire_valid;
      rec_live[1]  <= fire_valid && fire_live && !kill_of(fire_slot[BSLOT_W-1-:TEN_W], csr_ten_rst);
      for (stage = 2; stage <= STAGES; stage = stage + 1) begin
        rec_valid[stage] <= rec_valid[stage-1];
        rec_live[stage] <= rec_live[stage-1] && !kill_of(
            rec_slot[stage-1][BSLOT_W-1-:TEN_W], csr_ten_rst
        );
      end
    end
  end

  always @(posedge clk) begin
    rec_slot[1]       <= fire_slot;
    rec_group[1]      <= fire_group;
    rec_first[1]      <= fire_first;
    rec_last[1]       <= fire_last;
    rec_batch_last[1] <= fire_batch_last;
    rec_box[1]        <= fire_box;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      rec_slot[stage]       <= rec_slot[stage-1];
      rec_group[stage]      <= rec_group[stage-1];
      rec_first[stage]      <= rec_first[stage-1];
      rec_last[stage]       <= rec_last[stage-1];
      rec_batch_last[stage] <= rec_batch_last[stage-1];
      rec_box[stage]        <= rec_box[stage-1];
    end
  end

  // LAMBDA READ AND RESULT REGISTER
  reg [TVEC_W-1:0] x_box;

  assign lam_re    = rec_valid[RESULT] && rec_live[RESULT] && !rec_first[RESULT];
  assign lam_raddr = row_of(rec_slot[RESULT], rec_group[RESULT]);

  always @(posedge clk) begin
    x_box <= ap_adm_x;
  end

  // BOX AND MULTIPLIER
  wire live_res = rec_valid[STAGES] && rec_live[STAGES] && !kill_of(
      rec_slot[STAGES][BSLOT_W-1-:TEN_W], csr_ten_rst
  );
  wire [TVEC_W-1:0] lam_used = rec_first[BOX] ? {TVEC_W{1'b0}} : lam_rdata;
  wire [TVEC_W-1:0] lam_next;
  wire [VALS*DIFF_W-1:0] diff_next;
  wire [TVEC_W-1:0] final_next;

  genvar value;
  generate
    for (value = 0; value < VALS; value = value + 1) begin : g_value
      mtr_admm_box #(
          .VAL_W(SMP_W)
      ) u_box (
          .clk(clk),
          .x(x_box[value*SMP_W+:SMP_W]),
          .lambda(lam_used[value*SMP_W+:SMP_W]),
          .box(rec_box[BOX][SMP_W-2:0]),
          .lambda_next(lam_next[value*SMP_W+:SMP_W]),
          .diff(diff_next[value*DIFF_W+:DIFF_W]),
          .final_x(final_next[value*SMP_W+:SMP_W])
      );
    end
  endgenerate

  // WRITES
  // The memory banks register the writes, and the finish is registered here to stay with them.
  assign state_we    = live_res && !rec_last[STAGES];
  assign final_we    = live_res && rec_last[STAGES];
  assign state_waddr = row_of(rec_slot[STAGES], rec_group[STAGES]);
  assign lam_wdata   = lam_next;
  assign diff_wdata  = diff_next;
  assign final_wdata = final_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_valid <= 1'b0;
    end else begin
      finish_valid <= live_res && rec_batch_last[STAGES];
    end
  end

  always @(posedge clk) begin
    finish_slot <= rec_slot[STAGES];
  end

  // RECORD AT THE RESULT, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire rec_valid_res = rec_valid[RESULT];
  wire [REC_W-1:0] rec_tag_res = {
    rec_batch_last[RESULT], rec_last[RESULT], rec_first[RESULT], rec_group[RESULT], rec_slot[RESULT]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
