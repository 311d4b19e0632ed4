// Formal harness of the coefficient memory with free requests and partitions.

module mtr_cmem_fv #(
    parameter ANT = 8,
    parameter LAY = 4,
    parameter TEN = 2
) (
    clk,
    rst_n,
    ap_cm_rd_valid,
    ap_cm_rd_tenant,
    ap_cm_rd_addr,
    flt_cm_wr_valid,
    flt_cm_wr_tenant,
    flt_cm_wr_addr,
    flt_cm_wr_data,
    sch_cm_claim_valid,
    sch_cm_claim_tenant,
    sch_cm_claim_slot,
    sch_cm_claim_kind,
    sch_cm_claim_layers,
    sch_cm_claim_mask,
    sch_cm_claim_bundle,
    sch_cm_claim_prb0,
    sch_cm_claim_nprb,
    sch_cm_ready_valid,
    sch_cm_ready_tenant,
    sch_cm_ready_bank,
    sch_cm_cancel_valid,
    sch_cm_cancel_tenant,
    sch_cm_cancel_bank,
    sch_cm_bind_valid,
    sch_cm_bind_tenant,
    sch_cm_bind_slot,
    sch_cm_rel_valid,
    sch_cm_rel_tenant,
    sch_cm_rel_bank,
    csr_host_cmem_base,
    csr_host_cmem_limit,
    csr_ten_rst,
    ten_enabled
);

  `include "mtr_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire ap_cm_rd_valid;
  input wire [TEN_W-1:0] ap_cm_rd_tenant;
  input wire [CMEM_AW-1:0] ap_cm_rd_addr;
  input wire flt_cm_wr_valid;
  input wire [TEN_W-1:0] flt_cm_wr_tenant;
  input wire [CMEM_AW-1:0] flt_cm_wr_addr;
  input wire [CMEM_W-1:0] flt_cm_wr_data;
  input wire sch_cm_claim_valid;
  input wire [TEN_W-1:0] sch_cm_claim_tenant;
  input wire [SLOT_W-1:0] sch_cm_claim_slot;
  input wire [1:0] sch_cm_claim_kind;
  input wire [LAY_W-1:0] sch_cm_claim_layers;
  input wire [3:0] sch_cm_claim_mask;
  input wire [1:0] sch_cm_claim_bundle;
  input wire [PRB_W-1:0] sch_cm_claim_prb0;
  input wire [PRB_W-1:0] sch_cm_claim_nprb;
  input wire sch_cm_ready_valid;
  input wire [TEN_W-1:0] sch_cm_ready_tenant;
  input wire sch_cm_ready_bank;
  input wire sch_cm_cancel_valid;
  input wire [TEN_W-1:0] sch_cm_cancel_tenant;
  input wire sch_cm_cancel_bank;
  input wire sch_cm_bind_valid;
  input wire [TEN_W-1:0] sch_cm_bind_tenant;
  input wire [SLOT_W-1:0] sch_cm_bind_slot;
  input wire sch_cm_rel_valid;
  input wire [TEN_W-1:0] sch_cm_rel_tenant;
  input wire sch_cm_rel_bank;
  input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_base;
  input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_limit;
  input wire [TEN-1:0] csr_ten_rst;
  input wire [TEN-1:0] ten_enabled;  // TEN_EN of the host page

  localparam BANKS = 2 * TEN;
  localparam HOLD_MAX = 4;

  wire cm_sch_claim_ok;
  wire cm_sch_claim_bank;
  wire cm_sch_bind_ok;
  wire cm_sch_bind_bank;

  // RESET IN THE FIRST CYCLE
  reg  init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  // REFERENCE CONTRACT
  // The scheduler holds at most four references per tenant (two UL and two DL jobs). A release
  // after a soft reset is allowed, because the memory ignores it.
  reg     [2:0] held[0:BANKS-1];
  integer       i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < BANKS; i = i + 1) begin
        held[i] <= 3'd0;
      end
    end else begin
      for (i = 0; i < BANKS; i = i + 1) begin
        if (csr_ten_rst[i/2]) begin
          held[i] <= 3'd0;
        end else if (cm_sch_bind_ok && ({sch_cm_bind_tenant, cm_sch_bind_bank} == i)) begin
          if (!(sch_cm_rel_valid && ({sch_cm_rel_tenant, sch_cm_rel_bank} == i))) begin
            held[i] <= held[i] + 3'd1;
          end
        end else if (sch_cm_rel_valid && ({sch_cm_rel_tenant, sch_cm_rel_bank} == i) &&
                     (held[i] != 3'd0)) begin
          held[i] <= held[i] - 3'd1;
        end
      end
    end
  end
  wire [3:0] held_bind = held[{sch_cm_bind_tenant, 1'b0}] + held[{sch_cm_bind_tenant, 1'b1}];
  always @* begin
    if (sch_cm_bind_valid) assume (held_bind < HOLD_MAX);
  end

  // HOST PARTITION CHANGES
  // The host writes a tenant's base and limit only while the tenant is disabled, so a new value
  // appears only when the enable bit is clear in that cycle and the one before. The bank starts
  // follow one cycle later, so no claim or bind of the tenant is made in the cycle of the change.
  localparam BOUND_W = CMEM_AW + 1;
  reg [TEN*BOUND_W-1:0] base_q;
  reg [TEN*BOUND_W-1:0] limit_q;
  reg [TEN-1:0] enabled_q;
  reg [TEN-1:0] moved_seen;
  wire [TEN-1:0] moved;
  reg reset_q;  // the bank starts load in the first cycle after reset as well
  always @(posedge clk) begin
    reset_q   <= !rst_n;
    base_q    <= csr_host_cmem_base;
    limit_q   <= csr_host_cmem_limit;
    enabled_q <= ten_enabled;
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_seen <= {TEN{1'b0}};
    end else begin
      moved_seen <= moved_seen | moved;
    end
  end
  genvar gt;
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_host
      assign moved[gt] = !init &&
          ((csr_host_cmem_base[gt*BOUND_W+:BOUND_W] != base_q[gt*BOUND_W+:BOUND_W]) ||
           (csr_host_cmem_limit[gt*BOUND_W+:BOUND_W] != limit_q[gt*BOUND_W+:BOUND_W]));
      always @* begin
        if (moved[gt]) begin
          assume (!ten_enabled[gt] && !enabled_q[gt]);
        end
        if (moved[gt] || reset_q) begin
          assume (!(sch_cm_claim_valid && (sch_cm_claim_tenant == gt)));
          assume (!(sch_cm_bind_valid && (sch_cm_bind_tenant == gt)));
        end
      end
    end
  endgenerate

  mtr_cmem #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_cmem (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ap_cm_rd_valid      (ap_cm_rd_valid),
      .ap_cm_rd_tenant     (ap_cm_rd_tenant),
      .ap_cm_rd_addr       (ap_cm_rd_addr),
      .cm_ap_rd_valid      (),
      .cm_ap_rd_data       (),
      .cm_ap_rd_fault      (),
      .flt_cm_wr_valid     (flt_cm_wr_valid),
      .flt_cm_wr_tenant    (flt_cm_wr_tenant),
      .flt_cm_wr_addr      (flt_cm_wr_addr),
      .flt_cm_wr_data      (flt_cm_wr_data),
      .cm_flt_fault        (),
      .cm_flt_fault_tenant (),
      .sch_cm_claim_valid  (sch_cm_claim_valid),
      .sch_cm_claim_tenant (sch_cm_claim_tenant),
      .sch_cm_claim_slot   (sch_cm_claim_slot),
      .sch_cm_claim_kind   (sch_cm_claim_kind),
      .sch_cm_claim_layers (sch_cm_claim_layers),
      .sch_cm_claim_mask   (sch_cm_claim_mask),
      .sch_cm_claim_bundle (sch_cm_claim_bundle),
      .sch_cm_claim_prb0   (sch_cm_claim_prb0),
      .sch_cm_claim_nprb   (sch_cm_claim_nprb),
      .cm_sch_claim_ok     (cm_sch_claim_ok),
      .cm_sch_claim_bank   (cm_sch_claim_bank),
      .cm_sch_claim_base   (),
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
      .cm_sch_bind_base    (),
      .cm_sch_bind_kind    (),
      .cm_sch_bind_layers  (),
      .cm_sch_bind_mask    (),
      .cm_sch_bind_bundle  (),
      .cm_sch_bind_prb0    (),
      .cm_sch_bind_nprb    (),
      .sch_cm_rel_valid    (sch_cm_rel_valid),
      .sch_cm_rel_tenant   (sch_cm_rel_tenant),
      .sch_cm_rel_bank     (sch_cm_rel_bank),
      .csr_host_cmem_base  (csr_host_cmem_base),
      .csr_host_cmem_limit (csr_host_cmem_limit),
      .csr_ten_rst         (csr_ten_rst),
      .cm_csr_ev_valid     (),
      .cm_csr_ev_tenant    (),
      .cm_csr_ev_src       (),
      .cm_csr_ev_code      (),
      .cm_csr_ev_tag       (),
      .cm_csr_ev_info      (),
      .cm_csr_cnt_rdfault  (),
      .cm_csr_cnt_wrfault  ()
  );

  // REACHABILITY
  // A claim and a bind granted after the host moved the partition of tenant 0.
  c_moved_claim :
  cover property (@(posedge clk) disable iff (!rst_n)
      moved_seen[0] && cm_sch_claim_ok && (sch_cm_claim_tenant == 1'b0));
  c_moved_bind :
  cover property (@(posedge clk) disable iff (!rst_n)
      moved_seen[0] && cm_sch_bind_ok && (sch_cm_bind_tenant == 1'b0));
  c_read_fault :
  cover property (@(posedge clk) disable iff (!rst_n) u_cmem.cm_ap_rd_fault);
  c_both_ready :
  cover property (@(posedge clk) disable iff (!rst_n) cm_sch_bind_ok && cm_sch_claim_ok);

endmodule
