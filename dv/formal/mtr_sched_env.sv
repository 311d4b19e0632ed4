// Formal environment of the scheduler: the contracts of the units around it.

module mtr_sched_env #(
    parameter ANT     = 64,
    parameter LAY     = 16,
    parameter TEN     = 4,
    parameter TEN_W   = 2,
    parameter SYMS    = 14,
    parameter SYM_GAP = 2,   // fewest cycles between symbol strobes
    parameter CFG_W   = 32,
    parameter BATCH_W = 6
) (
    input wire             clk,
    input wire             rst_n,
    input wire             sym_stb,
    input wire             slot_stb,
    input wire [CFG_W-1:0] config_bus,
    input wire             sch_ap_op_valid,
    input wire [     18:0] sch_ap_op_meta,
    input wire             sch_io_rd_valid,
    input wire             sch_io_lrd_valid,
    input wire             sch_io_term_valid,
    input wire [TEN_W-1:0] sch_io_term_tenant,
    input wire [      3:0] sch_io_term_jid,
    input wire             sch_io_dterm_valid,
    input wire [TEN_W-1:0] sch_io_dterm_tenant,
    input wire [      3:0] sch_io_dterm_jid,
    input wire             io_sch_closed_valid,
    input wire [TEN_W-1:0] io_sch_closed_tenant,
    input wire [      3:0] io_sch_closed_jid,
    input wire             io_sch_dclosed_valid,
    input wire [TEN_W-1:0] io_sch_dclosed_tenant,
    input wire [      3:0] io_sch_dclosed_jid,
    input wire             adm_sch_tile_next,
    input wire             csr_sch_push_valid,
    input wire [TEN_W-1:0] csr_sch_push_tenant,
    input wire [  TEN-1:0] csr_ten_rst,
    input wire [  TEN-1:0] csr_ten_in_rst,
    input wire [  TEN-1:0] act_gnt,
    input wire             sch_csr_push_done,
    input wire             sch_cm_claim_valid,
    input wire             cm_sch_claim_ok,
    input wire             sch_cm_bind_valid,
    input wire             cm_sch_bind_ok,
    input wire             sch_ap_pf_valid,
    input wire             ap_sch_pf_done,
    input wire             sch_adm_start_valid,
    input wire [TEN_W-1:0] sch_adm_start_tenant,
    input wire             sch_adm_start_aslot,
    input wire [2*TEN-1:0] adm_sch_slot_busy,
    input wire [TEN*BATCH_W-1:0] adm_sch_drain_cnt,
    input wire [  TEN-1:0] adm_sch_drain_aslot,
    input wire [  TEN-1:0] adm_sch_tile_wait,
    input wire             flt_sch_est_done,
    input wire [TEN_W-1:0] flt_sch_est_tenant,
    input wire [      3:0] flt_sch_est_jid,
    input wire [  TEN-1:0] sch_gr_est_act,
    input wire [TEN*4-1:0] sch_gr_est_jid
);

  localparam REC_WORDS = 3 * ANT / 8 + 1;
  localparam SLOT_WORDS = (3 * LAY + 7) / 8;
  localparam [5:0] P_ADMM = REC_WORDS + 1 + SLOT_WORDS;

  integer t;

  // RESET IN THE FIRST CYCLE
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  // STROBES
  // A slot strobe comes with every SYMS-th symbol strobe, the first one after reset, and symbol
  // strobes are at least SYM_GAP cycles apart.
  localparam [4:0] SYM_LAST = SYMS - 1;
  localparam [7:0] GAP_LAST = SYM_GAP - 1;
  reg [4:0] sym_count;
  reg [7:0] sym_age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_count <= SYM_LAST;
      sym_age   <= GAP_LAST;
    end else if (sym_stb) begin
      sym_count <= (sym_count == SYM_LAST) ? 5'd0 : sym_count + 5'd1;
      sym_age   <= 8'd0;
    end else if (sym_age != GAP_LAST) begin
      sym_age <= sym_age + 8'd1;
    end
  end
  always @* begin
    assume (slot_stb == (sym_stb && (sym_count == SYM_LAST)));
    if (sym_age != GAP_LAST) assume (!sym_stb);
  end

  // CONFIGURATION HELD
  // The host and tenant settings are free but do not change after reset. The ADMM budget is left
  // out and may change in any cycle, as a commit at a strobe can.
  reg [CFG_W-1:0] config_q;
  always @(posedge clk) config_q <= config_bus;
  always @* if (!init) assume (config_bus == config_q);

  // MTR_IO CLOSES ONLY A FINISHED OR TERMINATED PACKET
  // A packet can be closed once its last op has issued or a term was sent for it.
  localparam [1:0] PATH_DL = 2'd2;
  wire op_lastj = sch_ap_op_valid && sch_ap_op_meta[15];
  wire [TEN_W-1:0] op_tenant = sch_ap_op_meta[TEN_W-1:0];
  wire [3:0] op_jid = sch_ap_op_meta[5:2];
  reg [15:0] ul_closable[0:TEN-1];
  reg [15:0] dl_closable[0:TEN-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < TEN; t = t + 1) begin
        ul_closable[t] <= 16'd0;
        dl_closable[t] <= 16'd0;
      end
    end else begin
      for (t = 0; t < TEN; t = t + 1) begin
        if (csr_ten_rst[t]) begin
          ul_closable[t] <= 16'd0;
          dl_closable[t] <= 16'd0;
        end else begin
          ul_closable[t] <= (ul_closable[t] |
              ((op_lastj && sch_io_rd_valid && (op_tenant == t)) ? (16'd1 << op_jid) : 16'd0) |
              ((sch_io_term_valid && (sch_io_term_tenant == t)) ? (16'd1 << sch_io_term_jid) : 16'd0)) &
              ~((io_sch_closed_valid && (io_sch_closed_tenant == t)) ? (16'd1 << io_sch_closed_jid) : 16'd0);
          dl_closable[t] <= (dl_closable[t] |
              ((op_lastj && sch_io_lrd_valid && (op_tenant == t)) ? (16'd1 << op_jid) : 16'd0) |
              ((sch_io_dterm_valid && (sch_io_dterm_tenant == t)) ? (16'd1 << sch_io_dterm_jid) : 16'd0)) &
              ~((io_sch_dclosed_valid && (io_sch_dclosed_tenant == t)) ? (16'd1 << io_sch_dclosed_jid) : 16'd0);
        end
      end
    end
  end
  wire [15:0] ul_close_set = ul_closable[io_sch_closed_tenant];
  wire [15:0] dl_close_set = dl_closable[io_sch_dclosed_tenant];
  always @* begin
    if (io_sch_closed_valid) assume (ul_close_set[io_sch_closed_jid]);
    if (io_sch_dclosed_valid) assume (dl_close_set[io_sch_dclosed_jid]);
  end

  // TILE OPS ONLY WHILE AN ADMM BATCH ITERATES
  always @* if (adm_sch_tile_next) assume (adm_sch_slot_busy != {2 * TEN{1'b0}});

  // ONE PUSH IN FLIGHT
  reg push_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_busy <= 1'b0;
    end else if (csr_sch_push_valid) begin
      push_busy <= 1'b1;
    end else if (sch_csr_push_done) begin
      push_busy <= 1'b0;
    end
  end
  always @* if (push_busy) assume (!csr_sch_push_valid);

  // SOFT RESET AS MTR_CSR DRIVES IT
  // The pulse and the in-reset flag rise together, the flag stays high for RST_CYCLES cycles,
  // and no pulse comes while it is high.
  localparam [4:0] RST_CYCLES = 5'd16;
  reg     [4:0] rst_left[0:TEN-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < TEN; t = t + 1) begin
        rst_left[t] <= 5'd0;
      end
    end else begin
      for (t = 0; t < TEN; t = t + 1) begin
        if (csr_ten_rst[t]) begin
          rst_left[t] <= RST_CYCLES - 5'd1;
        end else if (rst_left[t] != 5'd0) begin
          rst_left[t] <= rst_left[t] - 5'd1;
        end
      end
    end
  end
  genvar gt;
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_rst
      always @* begin
        assume (csr_ten_in_rst[gt] == (csr_ten_rst[gt] || (rst_left[gt] != 5'd0)));
        if (csr_ten_rst[gt]) assume (rst_left[gt] == 5'd0);
      end
    end
  endgenerate

  // BANK ANSWERS ONLY TO REQUESTS
  always @* begin
    if (!sch_cm_claim_valid) assume (!cm_sch_claim_ok);
    if (!sch_cm_bind_valid) assume (!cm_sch_bind_ok);
  end

  // PREFETCH DONE WITHIN P_A OF THE ACCEPT
  reg       pf_busy;
  reg [5:0] pf_age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_busy <= 1'b0;
      pf_age  <= 6'd0;
    end else if (sch_ap_pf_valid) begin
      pf_busy <= 1'b1;
      pf_age  <= 6'd1;
    end else if (ap_sch_pf_done) begin
      pf_busy <= 1'b0;
    end else if (pf_busy) begin
      pf_age <= pf_age + 6'd1;
    end
  end
  always @* begin
    if (!pf_busy || sch_ap_pf_valid) assume (!ap_sch_pf_done);
    if (pf_busy && (pf_age >= P_ADMM)) assume (ap_sch_pf_done);
  end

  // ADMM SLOT BUSY ONLY FROM THE CYCLE AFTER ITS START
  reg [2*TEN-1:0] busy_q;
  reg [2*TEN-1:0] started_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= {2 * TEN{1'b0}};
      started_q <= {2 * TEN{1'b0}};
    end else begin
      busy_q <= adm_sch_slot_busy;
      started_q <= sch_adm_start_valid ?
          ({{(2 * TEN - 1) {1'b0}}, 1'b1} << {sch_adm_start_tenant, sch_adm_start_aslot}) :
          {2 * TEN{1'b0}};
    end
  end
  always @* begin
    if (init) begin
      assume (adm_sch_slot_busy == {2 * TEN{1'b0}});
    end else begin
      assume ((adm_sch_slot_busy & ~busy_q & ~started_q) == {2 * TEN{1'b0}});
    end
  end

  // FIRST TILE OP WAIT
  // A tenant's level is zero after reset, rises exactly in the cycle after a start of the tenant and
  // may fall in any cycle, as the first tile op can come at any time.
  reg [TEN-1:0] wait_q;
  reg [TEN-1:0] start_ten_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q      <= {TEN{1'b0}};
      start_ten_q <= {TEN{1'b0}};
    end else begin
      wait_q      <= adm_sch_tile_wait;
      start_ten_q <= sch_adm_start_valid ? ({{(TEN - 1) {1'b0}}, 1'b1} << sch_adm_start_tenant) : {TEN{1'b0}};
    end
  end
  always @* begin
    if (init) begin
      assume (adm_sch_tile_wait == {TEN{1'b0}});
    end else begin
      assume ((adm_sch_tile_wait & ~wait_q & ~start_ten_q) == {TEN{1'b0}});
      assume ((start_ten_q & ~adm_sch_tile_wait) == {TEN{1'b0}});
    end
  end

  // DRAIN COUNT
  // The count of a tenant may load any value up to BATCH_MAX, and its slot may change, only in the
  // cycle after the slot it shows goes idle. Otherwise the count only counts down or clears, and it
  // is zero after reset and in the cycle after a soft reset cycle. The cycle after a pulse is the
  // exception: mtr_admm clears the count from a registered copy of csr_ten_rst, so the count is
  // left free there, as if csr_ten_in_rst did not clear it.
  localparam [BATCH_W-1:0] BATCH_MAX = 48;
  reg [2*TEN-1:0] busy_qq;
  reg [TEN*BATCH_W-1:0] drain_cnt_q;
  reg [TEN-1:0] drain_aslot_q;
  reg [TEN-1:0] in_rst_q;
  reg [TEN-1:0] pulse_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_qq       <= {2 * TEN{1'b0}};
      drain_cnt_q   <= {TEN * BATCH_W{1'b0}};
      drain_aslot_q <= {TEN{1'b0}};
      in_rst_q      <= {TEN{1'b0}};
      pulse_q       <= {TEN{1'b0}};
    end else begin
      busy_qq       <= busy_q;
      drain_cnt_q   <= adm_sch_drain_cnt;
      drain_aslot_q <= adm_sch_drain_aslot;
      in_rst_q      <= csr_ten_rst | csr_ten_in_rst;
      pulse_q       <= csr_ten_rst;
    end
  end
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_drain
      wire [BATCH_W-1:0] count = adm_sch_drain_cnt[gt*BATCH_W+:BATCH_W];
      wire [BATCH_W-1:0] count_q = drain_cnt_q[gt*BATCH_W+:BATCH_W];
      wire shown_fell = busy_qq[2*gt+drain_aslot_q[gt]] && !busy_q[2*gt+drain_aslot_q[gt]];
      always @* begin
        if (init) begin
          assume (count == {BATCH_W{1'b0}});
        end else if (pulse_q[gt]) begin
          assume (count <= BATCH_MAX);
        end else if (in_rst_q[gt]) begin
          assume (count == {BATCH_W{1'b0}});
        end else if (shown_fell) begin
          assume (count <= BATCH_MAX);
        end else begin
          assume (count <= count_q);
          assume (adm_sch_drain_aslot[gt] == drain_aslot_q[gt]);
        end
        if (init) assume (!adm_sch_drain_aslot[gt]);
      end
    end
  endgenerate

  // EST DONE ONLY FOR THE ACTIVE EST JOB OF ITS TENANT
  wire [3:0] est_jid = sch_gr_est_jid[flt_sch_est_tenant*4+:4];
  always @* begin
    if (flt_sch_est_done) begin
      assume (sch_gr_est_act[flt_sch_est_tenant] && (flt_sch_est_jid == est_jid));
    end
  end

endmodule

bind mtr_sched mtr_sched_env #(
    .ANT  (ANT),
    .LAY  (LAY),
    .TEN  (TEN),
    .TEN_W(TEN_W),
    .SYMS (SYMS),
    .CFG_W(TEN * (3 * CYC_W + GROUP_W + 2 * CM_W + ROOM_W + PRB_W + BUN_W + KIND_SET_W) + CYC_W),
    .BATCH_W(BATCH_W)
) u_mtr_sched_env (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sym_stb             (sym_stb),
    .slot_stb            (slot_stb),
    .config_bus          ({
      csr_host_rsv,
      csr_host_fbud,
      csr_host_sym_cycles,
      csr_host_cmem_base,
      csr_host_cmem_limit,
      csr_host_egr_size,
      csr_cfg_nprb,
      csr_cfg_bundle,
      csr_cfg_kinds,
      csr_cfg_ul_deadline,
      csr_cfg_dl_lead
    }),
    .sch_ap_op_valid     (sch_ap_op_valid),
    .sch_ap_op_meta      (sch_ap_op_meta),
    .sch_io_rd_valid     (sch_io_rd_valid),
    .sch_io_lrd_valid    (sch_io_lrd_valid),
    .sch_io_term_valid   (sch_io_term_valid),
    .sch_io_term_tenant  (sch_io_term_tenant),
    .sch_io_term_jid     (sch_io_term_jid),
    .sch_io_dterm_valid  (sch_io_dterm_valid),
    .sch_io_dterm_tenant (sch_io_dterm_tenant),
    .sch_io_dterm_jid    (sch_io_dterm_jid),
    .io_sch_closed_valid (io_sch_closed_valid),
    .io_sch_closed_tenant(io_sch_closed_tenant),
    .io_sch_closed_jid   (io_sch_closed_jid),
    .io_sch_dclosed_valid (io_sch_dclosed_valid),
    .io_sch_dclosed_tenant(io_sch_dclosed_tenant),
    .io_sch_dclosed_jid   (io_sch_dclosed_jid),
    .adm_sch_tile_next   (adm_sch_tile_next),
    .csr_sch_push_valid  (csr_sch_push_valid),
    .csr_sch_push_tenant (csr_sch_push_tenant),
    .csr_ten_rst         (csr_ten_rst),
    .csr_ten_in_rst      (csr_ten_in_rst),
    .act_gnt             (act_gnt),
    .sch_csr_push_done   (sch_csr_push_done),
    .sch_cm_claim_valid  (sch_cm_claim_valid),
    .cm_sch_claim_ok     (cm_sch_claim_ok),
    .sch_cm_bind_valid   (sch_cm_bind_valid),
    .cm_sch_bind_ok      (cm_sch_bind_ok),
    .sch_ap_pf_valid     (sch_ap_pf_valid),
    .ap_sch_pf_done      (ap_sch_pf_done),
    .sch_adm_start_valid (sch_adm_start_valid),
    .sch_adm_start_tenant(sch_adm_start_tenant),
    .sch_adm_start_aslot (sch_adm_start_aslot),
    .adm_sch_slot_busy   (adm_sch_slot_busy),
    .adm_sch_drain_cnt   (adm_sch_drain_cnt),
    .adm_sch_drain_aslot (adm_sch_drain_aslot),
    .adm_sch_tile_wait   (adm_sch_tile_wait),
    .flt_sch_est_done    (flt_sch_est_done),
    .flt_sch_est_tenant  (flt_sch_est_tenant),
    .flt_sch_est_jid     (flt_sch_est_jid),
    .sch_gr_est_act      (sch_gr_est_act),
    .sch_gr_est_jid      (sch_gr_est_jid)
);
