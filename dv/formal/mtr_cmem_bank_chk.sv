// Ping-pong bank table of the coefficient memory against a model of the claim and bind rules.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_cmem_bank_chk #(
    parameter TEN     = 4,
    parameter TEN_W   = 2,
    parameter CMEM_AW = 13
) (
    input wire             clk,
    input wire             rst_n,
    input wire             sch_cm_claim_valid,
    input wire [TEN_W-1:0] sch_cm_claim_tenant,
    input wire [      7:0] sch_cm_claim_slot,
    input wire             cm_sch_claim_ok,
    input wire             cm_sch_claim_bank,
    input wire [CMEM_AW-1:0] cm_sch_claim_base,
    input wire             sch_cm_ready_valid,
    input wire [TEN_W-1:0] sch_cm_ready_tenant,
    input wire             sch_cm_ready_bank,
    input wire             sch_cm_cancel_valid,
    input wire [TEN_W-1:0] sch_cm_cancel_tenant,
    input wire             sch_cm_cancel_bank,
    input wire             sch_cm_bind_valid,
    input wire [TEN_W-1:0] sch_cm_bind_tenant,
    input wire [      7:0] sch_cm_bind_slot,
    input wire             cm_sch_bind_ok,
    input wire             cm_sch_bind_bank,
    input wire [CMEM_AW-1:0] cm_sch_bind_base,
    input wire             sch_cm_rel_valid,
    input wire [TEN_W-1:0] sch_cm_rel_tenant,
    input wire             sch_cm_rel_bank,
    input wire [  TEN-1:0] csr_ten_rst,
    input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_base,
    input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_limit
);

  localparam BANKS = 2 * TEN;
  localparam [1:0] EMPTY = 2'd0;
  localparam [1:0] BUILDING = 2'd1;
  localparam [1:0] READY = 2'd2;

  // Bank 1 is the newer of two ready banks.
  function automatic newer_is_one(input [7:0] tag0, input [7:0] tag1, input last);
    reg [7:0] diff;
    begin
      diff = tag0 - tag1;
      if (diff == 8'd0 || diff == 8'd128) begin
        newer_is_one = last;
      end else begin
        newer_is_one = (diff > 8'd128);
      end
    end
  endfunction

  // Bank start inside the current partition, half the span in for bank 1.
  localparam BOUND_W = CMEM_AW + 1;
  function automatic [CMEM_AW-1:0] bank_start(input [TEN*BOUND_W-1:0] base_all,
                                               input [TEN*BOUND_W-1:0] limit_all,
                                               input [TEN_W-1:0] tenant, input bank);
    reg [BOUND_W-1:0] base;
    reg [BOUND_W-1:0] limit;
    reg [BOUND_W-1:0] span;
    reg [BOUND_W-1:0] start;
    begin
      base = base_all[tenant*BOUND_W+:BOUND_W];
      limit = limit_all[tenant*BOUND_W+:BOUND_W];
      span = (limit > base) ? limit - base : {BOUND_W{1'b0}};
      start = base + (bank ? {1'b0, span[BOUND_W-1:1]} : {BOUND_W{1'b0}});
      bank_start = start[CMEM_AW-1:0];
    end
  endfunction

  // MODEL STATE, entry 2 t + bank
  reg [1:0] state[0:BANKS-1];
  reg [7:0] tag[0:BANKS-1];
  reg [4:0] refs[0:BANKS-1];
  reg [TEN-1:0] last;

  // CLAIM AND BIND FROM THE MODEL
  wire [TEN_W:0] bind_lo = {sch_cm_bind_tenant, 1'b0};
  wire [TEN_W:0] bind_hi = {sch_cm_bind_tenant, 1'b1};
  wire [7:0] bind_age0 = sch_cm_bind_slot - tag[bind_lo];
  wire [7:0] bind_age1 = sch_cm_bind_slot - tag[bind_hi];
  wire bind_cand0 = (state[bind_lo] == READY) && (bind_age0 < 8'd128);
  wire bind_cand1 = (state[bind_hi] == READY) && (bind_age1 < 8'd128);
  wire bind_newer = newer_is_one(tag[bind_lo], tag[bind_hi], last[sch_cm_bind_tenant]);
  wire expect_bind_ok = sch_cm_bind_valid && !csr_ten_rst[sch_cm_bind_tenant] &&
      (bind_cand0 || bind_cand1);
  wire expect_bind_bank = (bind_cand0 && bind_cand1) ? bind_newer : bind_cand1;

  wire [TEN_W:0] claim_lo = {sch_cm_claim_tenant, 1'b0};
  wire [TEN_W:0] claim_hi = {sch_cm_claim_tenant, 1'b1};
  wire same_tenant = expect_bind_ok && (sch_cm_bind_tenant == sch_cm_claim_tenant);
  wire claim_free0 = (refs[claim_lo] == 5'd0) && (state[claim_lo] != BUILDING) &&
      !(same_tenant && !expect_bind_bank);
  wire claim_free1 = (refs[claim_hi] == 5'd0) && (state[claim_hi] != BUILDING) &&
      !(same_tenant && expect_bind_bank);
  wire claim_ready0 = (state[claim_lo] == READY);
  wire claim_ready1 = (state[claim_hi] == READY);
  wire claim_newer = newer_is_one(tag[claim_lo], tag[claim_hi], last[sch_cm_claim_tenant]);
  reg expect_claim_bank;
  always @* begin
    if (claim_free0 && claim_free1) begin
      if (claim_ready0 && claim_ready1) begin
        expect_claim_bank = !claim_newer;
      end else if (claim_ready0 != claim_ready1) begin
        expect_claim_bank = claim_ready0;
      end else begin
        expect_claim_bank = 1'b0;
      end
    end else begin
      expect_claim_bank = claim_free1;
    end
  end
  wire expect_claim_ok = sch_cm_claim_valid && !csr_ten_rst[sch_cm_claim_tenant] &&
      (claim_free0 || claim_free1);

  // STATE OF THE GRANTED BANKS
  wire [TEN_W:0] claim_entry = {sch_cm_claim_tenant, cm_sch_claim_bank};
  wire [TEN_W:0] bind_entry = {sch_cm_bind_tenant, cm_sch_bind_bank};
  wire [1:0] claim_state = state[claim_entry];
  wire [4:0] claim_refs = refs[claim_entry];
  wire [1:0] bind_state = state[bind_entry];

  // MODEL UPDATE
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < BANKS; i = i + 1) begin
        state[i] <= EMPTY;
        tag[i]   <= 8'd0;
        refs[i]  <= 5'd0;
      end
      last <= {TEN{1'b0}};
    end else begin
      for (i = 0; i < BANKS; i = i + 1) begin
        if (csr_ten_rst[i/2]) begin
          state[i] <= EMPTY;
          refs[i]  <= 5'd0;
        end else begin
          if (expect_claim_ok && ({sch_cm_claim_tenant, expect_claim_bank} == i[TEN_W:0])) begin
            state[i] <= BUILDING;
            tag[i]   <= sch_cm_claim_slot;
          end else if (state[i] == BUILDING) begin
            if (sch_cm_cancel_valid && ({sch_cm_cancel_tenant, sch_cm_cancel_bank} == i[TEN_W:0])) begin
              state[i] <= EMPTY;
            end else if (sch_cm_ready_valid && ({sch_cm_ready_tenant, sch_cm_ready_bank} == i[TEN_W:0])) begin
              state[i]  <= READY;
              last[i/2] <= i[0];
            end
          end
          if (expect_bind_ok && ({sch_cm_bind_tenant, expect_bind_bank} == i[TEN_W:0])) begin
            if (!(sch_cm_rel_valid && ({sch_cm_rel_tenant, sch_cm_rel_bank} == i[TEN_W:0]))) begin
              refs[i] <= refs[i] + 5'd1;
            end
          end else if (sch_cm_rel_valid && ({sch_cm_rel_tenant, sch_cm_rel_bank} == i[TEN_W:0]) &&
                       (refs[i] != 5'd0)) begin
            refs[i] <= refs[i] - 5'd1;
          end
        end
      end
    end
  end

  // CLAIM AND BIND AS SPECIFIED
  a_claim_ok :
  assert property (@(posedge clk) disable iff (!rst_n) cm_sch_claim_ok == expect_claim_ok);
  a_claim_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cm_sch_claim_ok || (cm_sch_claim_bank == expect_claim_bank));
  a_bind_ok :
  assert property (@(posedge clk) disable iff (!rst_n) cm_sch_bind_ok == expect_bind_ok);
  a_bind_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cm_sch_bind_ok || (cm_sch_bind_bank == expect_bind_bank));

  // BANK START OF THE CURRENT PARTITION
  a_claim_base :
  assert property (@(posedge clk) disable iff (!rst_n) !cm_sch_claim_ok ||
      (cm_sch_claim_base == bank_start(
      csr_host_cmem_base, csr_host_cmem_limit, sch_cm_claim_tenant, cm_sch_claim_bank
  )));
  a_bind_base :
  assert property (@(posedge clk) disable iff (!rst_n) !cm_sch_bind_ok ||
      (cm_sch_bind_base == bank_start(
      csr_host_cmem_base, csr_host_cmem_limit, sch_cm_bind_tenant, cm_sch_bind_bank
  )));

  // EXCLUSIVE OWNERSHIP
  // A bank is written by one EST job at a time and never while a data job holds it.
  a_claim_unowned :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cm_sch_claim_ok || ((claim_state != BUILDING) && (claim_refs == 5'd0)));
  a_bind_ready_only :
  assert property (@(posedge clk) disable iff (!rst_n) !cm_sch_bind_ok || (bind_state == READY));
  a_claim_bind_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cm_sch_claim_ok && cm_sch_bind_ok && (sch_cm_claim_tenant == sch_cm_bind_tenant) &&
        (cm_sch_claim_bank == cm_sch_bind_bank)));

`ifndef FORMAL
  a_claim_unowned_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_sch_claim_ok |-> claim_state != BUILDING && claim_refs == 5'd0);
  a_bind_ready_seq :
  assert property (@(posedge clk) disable iff (!rst_n) cm_sch_bind_ok |-> bind_state == READY);
`endif

endmodule

bind mtr_cmem mtr_cmem_bank_chk #(
    .TEN    (TEN),
    .TEN_W  (TEN_W),
    .CMEM_AW(CMEM_AW)
) u_mtr_cmem_bank_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sch_cm_claim_valid  (sch_cm_claim_valid),
    .sch_cm_claim_tenant (sch_cm_claim_tenant),
    .sch_cm_claim_slot   (sch_cm_claim_slot),
    .cm_sch_claim_ok     (cm_sch_claim_ok),
    .cm_sch_claim_bank   (cm_sch_claim_bank),
    .cm_sch_claim_base   (cm_sch_claim_base),
    .sch_cm_ready_valid  (sch_cm_ready_valid),
    .sch_cm_ready_tenant (sch_cm_ready_tenant),
    .sch_cm_ready_bank   (sch_cm_ready_bank),
    .sch_cm_cancel_valid (sch_cm_cancel_valid),
    .sch_cm_cancel_tenant(sch_cm_cancel_tenant),
    .sch_cm_cancel_bank  (sch_cm_cancel_bank),
    .sch_cm_bind_valid   (sch_cm_bind_valid),
    .sch_cm_bind_tenant  (sch_cm_bind_tenant),
    .sch_cm_bind_slot    (sch_cm_bind_slot),
    .cm_sch_bind_ok      (cm_sch_bind_ok),
    .cm_sch_bind_bank    (cm_sch_bind_bank),
    .cm_sch_bind_base    (cm_sch_bind_base),
    .sch_cm_rel_valid    (sch_cm_rel_valid),
    .sch_cm_rel_tenant   (sch_cm_rel_tenant),
    .sch_cm_rel_bank     (sch_cm_rel_bank),
    .csr_ten_rst         (csr_ten_rst),
    .csr_host_cmem_base  (csr_host_cmem_base),
    .csr_host_cmem_limit (csr_host_cmem_limit)
);
