// Coefficient SRAM with per-tenant partitions and the bank table.

module mtr_cmem #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    ap_cm_rd_valid,
    ap_cm_rd_tenant,
    ap_cm_rd_addr,
    cm_ap_rd_valid,
    cm_ap_rd_data,
    cm_ap_rd_fault,
    flt_cm_wr_valid,
    flt_cm_wr_tenant,
    flt_cm_wr_addr,
    flt_cm_wr_data,
    cm_flt_fault,
    cm_flt_fault_tenant,
    sch_cm_claim_valid,
    sch_cm_claim_tenant,
    sch_cm_claim_slot,
    sch_cm_claim_kind,
    sch_cm_claim_layers,
    sch_cm_claim_mask,
    sch_cm_claim_bundle,
    sch_cm_claim_prb0,
    sch_cm_claim_nprb,
    cm_sch_claim_ok,
    cm_sch_claim_bank,
    cm_sch_claim_base,
    sch_cm_ready_valid,
    sch_cm_ready_tenant,
    sch_cm_ready_bank,
    sch_cm_cancel_valid,
    sch_cm_cancel_tenant,
    sch_cm_cancel_bank,
    sch_cm_bind_valid,
    sch_cm_bind_tenant,
    sch_cm_bind_slot,
    cm_sch_bind_ok,
    cm_sch_bind_bank,
    cm_sch_bind_base,
    cm_sch_bind_kind,
    cm_sch_bind_layers,
    cm_sch_bind_mask,
    cm_sch_bind_bundle,
    cm_sch_bind_prb0,
    cm_sch_bind_nprb,
    sch_cm_rel_valid,
    sch_cm_rel_tenant,
    sch_cm_rel_bank,
    csr_host_cmem_base,
    csr_host_cmem_limit,
    csr_ten_rst,
    cm_csr_ev_valid,
    cm_csr_ev_tenant,
    cm_csr_ev_src,
    cm_csr_ev_code,
    cm_csr_ev_tag,
    cm_csr_ev_info,
    cm_csr_cnt_rdfault,
    cm_csr_cnt_wrfault
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BOUND_W = CMEM_AW + 1;  // partition bound, CMEM_DEPTH included
  localparam MASK_W = LANES;
  localparam ROW_W = CMEM_AW - CMEM_SUB_W;

  localparam [3:0] FAULT_READ = 4'd0;
  localparam [3:0] FAULT_WRITE = 4'd1;

  // CLOCK AND RESET
  input wire clk;
  input wire rst_n;

  // PREFETCH READ
  input wire ap_cm_rd_valid;
  input wire [TEN_W-1:0] ap_cm_rd_tenant;
  input wire [CMEM_AW-1:0] ap_cm_rd_addr;
  output wire cm_ap_rd_valid;
  output wire [CMEM_W-1:0] cm_ap_rd_data;
  output wire cm_ap_rd_fault;

  // RECORD WRITE
  input wire flt_cm_wr_valid;
  input wire [TEN_W-1:0] flt_cm_wr_tenant;
  input wire [CMEM_AW-1:0] flt_cm_wr_addr;
  input wire [CMEM_W-1:0] flt_cm_wr_data;
  output wire cm_flt_fault;
  output wire [TEN_W-1:0] cm_flt_fault_tenant;

  // CLAIM
  input wire sch_cm_claim_valid;
  input wire [TEN_W-1:0] sch_cm_claim_tenant;
  input wire [SLOT_W-1:0] sch_cm_claim_slot;
  input wire [1:0] sch_cm_claim_kind;
  input wire [LAY_W-1:0] sch_cm_claim_layers;
  input wire [MASK_W-1:0] sch_cm_claim_mask;
  input wire [1:0] sch_cm_claim_bundle;
  input wire [PRB_W-1:0] sch_cm_claim_prb0;
  input wire [PRB_W-1:0] sch_cm_claim_nprb;
  output wire cm_sch_claim_ok;
  output wire cm_sch_claim_bank;
  output wire [CMEM_AW-1:0] cm_sch_claim_base;

  // READY AND CANCEL
  input wire sch_cm_ready_valid;
  input wire [TEN_W-1:0] sch_cm_ready_tenant;
  input wire sch_cm_ready_bank;
  input wire sch_cm_cancel_valid;
  input wire [TEN_W-1:0] sch_cm_cancel_tenant;
  input wire sch_cm_cancel_bank;

  // BIND AND RELEASE
  input wire sch_cm_bind_valid;
  input wire [TEN_W-1:0] sch_cm_bind_tenant;
  input wire [SLOT_W-1:0] sch_cm_bind_slot;
  output wire cm_sch_bind_ok;
  output wire cm_sch_bind_bank;
  output wire [CMEM_AW-1:0] cm_sch_bind_base;
  output wire [1:0] cm_sch_bind_kind;
  output wire [LAY_W-1:0] cm_sch_bind_layers;
  output wire [MASK_W-1:0] cm_sch_bind_mask;
  output wire [1:0] cm_sch_bind_bundle;
  output wire [PRB_W-1:0] cm_sch_bind_prb0;
  output wire [PRB_W-1:0] cm_sch_bind_nprb;
  input wire sch_cm_rel_valid;
  input wire [TEN_W-1:0] sch_cm_rel_tenant;
  input wire sch_cm_rel_bank;

  // HOST CONFIGURATION
  input wire [TEN*BOUND_W-1:0] csr_host_cmem_base;
  input wire [TEN*BOUND_W-1:0] csr_host_cmem_limit;
  input wire [TEN-1:0] csr_ten_rst;

  // EVENTS
  output reg cm_csr_ev_valid;
  output reg [TEN_W-1:0] cm_csr_ev_tenant;
  output wire [3:0] cm_csr_ev_src;
  output reg [3:0] cm_csr_ev_code;
  output wire [7:0] cm_csr_ev_tag;
  output reg [15:0] cm_csr_ev_info;
  output wire [TEN-1:0] cm_csr_cnt_rdfault;
  output wire [TEN-1:0] cm_csr_cnt_wrfault;

  integer t;
  genvar gs;

  // REQUEST STAGE
  reg rd_valid_s1;
  reg [TEN_W-1:0] rd_tenant_s1;
  reg [CMEM_AW-1:0] rd_addr_s1;
  reg wr_valid_s1;
  reg [TEN_W-1:0] wr_tenant_s1;
  reg [CMEM_AW-1:0] wr_addr_s1;
  reg [CMEM_W-1:0] wr_data_s1;

  // SRAM STAGE
  wire [BOUND_W-1:0] rd_base_s1;
  wire [BOUND_W-1:0] rd_limit_s1;
  wire [BOUND_W-1:0] wr_base_s1;
  wire [BOUND_W-1:0] wr_limit_s1;
  wire rd_inside_s1;
  wire wr_inside_s1;
  wire rd_go_s1;
  wire wr_go_s1;
  wire rd_fault_s1;
  wire wr_fault_s1;
  wire [CMEM_SUB_W-1:0] rd_sub_s1;
  wire [CMEM_SUB_W-1:0] wr_sub_s1;
  wire [CMEM_SUBS-1:0] sram_ce;
  wire [CMEM_SUBS-1:0] sram_we;
  wire [CMEM_SUBS*CMEM_W-1:0] sram_rdata;

  // ANSWER STAGE
  reg rd_valid_s2;
  reg rd_fault_s2;
  reg [TEN_W-1:0] rd_tenant_s2;
  reg [CMEM_SUB_W-1:0] rd_sub_s2;
  reg wr_fault_s2;
  reg [TEN_W-1:0] wr_tenant_s2;

  // PENDING WRITE FAULTS
  reg [TEN-1:0] pend_valid;
  reg [CMEM_AW-1:0] pend_addr[0:TEN-1];
  wire [TEN-1:0] pend_live;
  reg pend_pick_valid;
  reg [TEN_W-1:0] pend_pick;

  // WRITE COLLISION
  // A write waits only for a read on its sub-bank, whatever either tenant's partition. mtr_filt
  // applies the same rule to the same two requests, so no ready signal runs from the read port to
  // the filter.
  wire wr_take = flt_cm_wr_valid &&
      !(ap_cm_rd_valid && (ap_cm_rd_addr[CMEM_SUB_W-1:0] == flt_cm_wr_addr[CMEM_SUB_W-1:0]));

  // REQUEST REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      wr_valid_s1 <= 1'b0;
    end else begin
      rd_valid_s1 <= ap_cm_rd_valid;
      wr_valid_s1 <= wr_take;
    end
  end

  always @(posedge clk) begin
    if (ap_cm_rd_valid) begin
      rd_tenant_s1 <= ap_cm_rd_tenant;
      rd_addr_s1   <= ap_cm_rd_addr;
    end
    if (wr_take) begin
      wr_tenant_s1 <= flt_cm_wr_tenant;
      wr_addr_s1   <= flt_cm_wr_addr;
      wr_data_s1   <= flt_cm_wr_data;
    end
  end

  // PARTITION CHECK
  assign rd_base_s1 = csr_host_cmem_base[rd_tenant_s1*BOUND_W+:BOUND_W];
  assign rd_limit_s1 = csr_host_cmem_limit[rd_tenant_s1*BOUND_W+:BOUND_W];
  assign wr_base_s1 = csr_host_cmem_base[wr_tenant_s1*BOUND_W+:BOUND_W];
  assign wr_limit_s1 = csr_host_cmem_limit[wr_tenant_s1*BOUND_W+:BOUND_W];
  assign rd_inside_s1 = ({1'b0, rd_addr_s1} >= rd_base_s1) && ({1'b0, rd_addr_s1} < rd_limit_s1);
  assign wr_inside_s1 = ({1'b0, wr_addr_s1} >= wr_base_s1) && ({1'b0, wr_addr_s1} < wr_limit_s1);
  assign rd_go_s1 = rd_valid_s1 && rd_inside_s1;
  assign wr_go_s1 = wr_valid_s1 && wr_inside_s1;
  assign rd_fault_s1 = rd_valid_s1 && !rd_inside_s1;
  assign wr_fault_s1 = wr_valid_s1 && !wr_inside_s1;
  assign rd_sub_s1 = rd_addr_s1[CMEM_SUB_W-1:0];
  assign wr_sub_s1 = wr_addr_s1[CMEM_SUB_W-1:0];

  // SUB-BANKS
  generate
    for (gs = 0; gs < CMEM_SUBS; gs = gs + 1) begin : g_sub
      wire rd_hit = rd_go_s1 && (rd_sub_s1 == gs);
      wire wr_hit = wr_go_s1 && (wr_sub_s1 == gs);
      wire [ROW_W-1:0] row = rd_hit ? rd_addr_s1[CMEM_AW-1:CMEM_SUB_W] :
          wr_addr_s1[CMEM_AW-1:CMEM_SUB_W];

      assign sram_ce[gs] = rd_hit || wr_hit;
      assign sram_we[gs] = wr_hit && !rd_hit;

      mtr_sram_1rw #(
          .DEPTH(CMEM_SUB_DEPTH),
          .WIDTH(CMEM_W)
      ) u_sram (
          .clk(clk),
          .ce(sram_ce[gs]),
          .we(sram_we[gs]),
          .addr(row),
          .wdata(wr_data_s1),
          .rdata(sram_rdata[gs*CMEM_W+:CMEM_W])
      );
    end
  endgenerate

  // ANSWER REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s2 <= 1'b0;
      rd_fault_s2 <= 1'b0;
      wr_fault_s2 <= 1'b0;
    end else begin
      rd_valid_s2 <= rd_valid_s1;
      rd_fault_s2 <= rd_fault_s1;
      wr_fault_s2 <= wr_fault_s1;
    end
  end

  always @(posedge clk) begin
    if (rd_valid_s1) begin
      rd_tenant_s2 <= rd_tenant_s1;
      rd_sub_s2    <= rd_sub_s1;
    end
    if (wr_valid_s1) begin
      wr_tenant_s2 <= wr_tenant_s1;
    end
  end

  assign cm_ap_rd_valid = rd_valid_s2;
  assign cm_ap_rd_fault = rd_fault_s2;
  assign cm_ap_rd_data = rd_fault_s2 ? {CMEM_W{1'b0}} : sram_rdata[rd_sub_s2*CMEM_W+:CMEM_W];
  assign cm_flt_fault = wr_fault_s2;
  assign cm_flt_fault_tenant = wr_tenant_s2;

  generate
    for (gs = 0; gs < TEN; gs = gs + 1) begin : g_count
      assign cm_csr_cnt_rdfault[gs] = rd_fault_s2 && (rd_tenant_s2 == gs);
      assign cm_csr_cnt_wrfault[gs] = wr_fault_s2 && (wr_tenant_s2 == gs);
    end
  endgenerate

  // FAULT EVENTS
  // The event registers load from the SRAM stage so that a fault is logged in the
  // cycle its answer or its cm_flt_fault pulse is on the outputs.
  assign pend_live = pend_valid & ~csr_ten_rst;

  always @(*) begin
    pend_pick_valid = 1'b0;
    pend_pick = {TEN_W{1'b0}};
    for (t = TEN - 1; t >= 0; t = t - 1) begin
      if (pend_live[t]) begin
        pend_pick_valid = 1'b1;
        pend_pick = t[TEN_W-1:0];
      end
    end
  end

  assign cm_csr_ev_src = EL_CMEM;
  assign cm_csr_ev_tag = 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_csr_ev_valid <= 1'b0;
      cm_csr_ev_tenant <= {TEN_W{1'b0}};
      cm_csr_ev_code <= 4'd0;
      cm_csr_ev_info <= 16'd0;
      pend_valid <= {TEN{1'b0}};
    end else begin
      cm_csr_ev_valid <= rd_fault_s1 || wr_fault_s1 || pend_pick_valid;
      if (rd_fault_s1) begin
        cm_csr_ev_tenant <= rd_tenant_s1;
        cm_csr_ev_code   <= FAULT_READ;
        cm_csr_ev_info   <= {{(16 - CMEM_AW) {1'b0}}, rd_addr_s1};
      end else if (wr_fault_s1) begin
        cm_csr_ev_tenant <= wr_tenant_s1;
        cm_csr_ev_code   <= FAULT_WRITE;
        cm_csr_ev_info   <= {{(16 - CMEM_AW) {1'b0}}, wr_addr_s1};
      end else if (pend_pick_valid) begin
        cm_csr_ev_tenant <= pend_pick;
        cm_csr_ev_code   <= FAULT_WRITE;
        cm_csr_ev_info   <= {{(16 - CMEM_AW) {1'b0}}, pend_addr[pend_pick]};
      end

      for (t = 0; t < TEN; t = t + 1) begin
        if (csr_ten_rst[t]) begin
          pend_valid[t] <= 1'b0;
        end else if (rd_fault_s1 && wr_fault_s1 && (wr_tenant_s1 == t[TEN_W-1:0])) begin
          pend_valid[t] <= 1'b1;
        end else if (!rd_fault_s1 && !wr_fault_s1 && pend_pick_valid &&
                     (pend_pick == t[TEN_W-1:0])) begin
          pend_valid[t] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < TEN; t = t + 1) begin
      if (rd_fault_s1 && wr_fault_s1 && (wr_tenant_s1 == t[TEN_W-1:0]) && !pend_valid[t]) begin
        pend_addr[t] <= wr_addr_s1;
      end
    end
  end

  // BANK REQUESTS
  mtr_cmem_banks #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_banks (
      .clk(clk),
      .rst_n(rst_n),
      .sch_cm_claim_valid(sch_cm_claim_valid),
      .sch_cm_claim_tenant(sch_cm_claim_tenant),
      .sch_cm_claim_slot(sch_cm_claim_slot),
      .sch_cm_claim_kind(sch_cm_claim_kind),
      .sch_cm_claim_layers(sch_cm_claim_layers),
      .sch_cm_claim_mask(sch_cm_claim_mask),
      .sch_cm_claim_bundle(sch_cm_claim_bundle),
      .sch_cm_claim_prb0(sch_cm_claim_prb0),
      .sch_cm_claim_nprb(sch_cm_claim_nprb),
      .cm_sch_claim_ok(cm_sch_claim_ok),
      .cm_sch_claim_bank(cm_sch_claim_bank),
      .cm_sch_claim_base(cm_sch_claim_base),
      .sch_cm_ready_valid(sch_cm_ready_valid),
      .sch_cm_ready_tenant(sch_cm_ready_tenant),
      .sch_cm_ready_bank(sch_cm_ready_bank),
      .sch_cm_cancel_valid(sch_cm_cancel_valid),
      .sch_cm_cancel_tenant(sch_cm_cancel_tenant),
      .sch_cm_cancel_bank(sch_cm_cancel_bank),
      .sch_cm_bind_valid(sch_cm_bind_valid),
      .sch_cm_bind_tenant(sch_cm_bind_tenant),
      .sch_cm_bind_slot(sch_cm_bind_slot),
      .cm_sch_bind_ok(cm_sch_bind_ok),
      .cm_sch_bind_bank(cm_sch_bind_bank),
      .cm_sch_bind_base(cm_sch_bind_base),
      .cm_sch_bind_kind(cm_sch_bind_kind),
      .cm_sch_bind_layers(cm_sch_bind_layers),
      .cm_sch_bind_mask(cm_sch_bind_mask),
      .cm_sch_bind_bundle(cm_sch_bind_bundle),
      .cm_sch_bind_prb0(cm_sch_bind_prb0),
      .cm_sch_bind_nprb(cm_sch_bind_nprb),
      .sch_cm_rel_valid(sch_cm_rel_valid),
      .sch_cm_rel_tenant(sch_cm_rel_tenant),
      .sch_cm_rel_bank(sch_cm_rel_bank),
      .csr_host_cmem_base(csr_host_cmem_base),
      .csr_host_cmem_limit(csr_host_cmem_limit),
      .csr_ten_rst(csr_ten_rst)
  );

endmodule
