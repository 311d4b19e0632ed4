// Scheduler inputs that the top-level harness records: ingress ring occupancy.

/* verilator coverage_off */
module mtr_tb_probe #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    io_sch_avail,
    io_sch_lavail
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [TEN*(AING_AW+1)-1:0] io_sch_avail;
  input wire [TEN*(LING_AW+1)-1:0] io_sch_lavail;

  import "DPI-C" function void tb_ring_level(
    input int tenant,
    input int ring,
    input int level
  );

  reg [TEN*(AING_AW+1)-1:0] avail_last;
  reg [TEN*(LING_AW+1)-1:0] lavail_last;
  integer t;

  // REPORT ON CHANGE
  always @(posedge clk) begin
    if (rst_n) begin
      for (t = 0; t < TEN; t = t + 1) begin
        if (io_sch_avail[t*(AING_AW+1)+:AING_AW+1] != avail_last[t*(AING_AW+1)+:AING_AW+1])
          tb_ring_level(t, 0, int'(io_sch_avail[t*(AING_AW+1)+:AING_AW+1]));
        if (io_sch_lavail[t*(LING_AW+1)+:LING_AW+1] != lavail_last[t*(LING_AW+1)+:LING_AW+1])
          tb_ring_level(t, 1, int'(io_sch_lavail[t*(LING_AW+1)+:LING_AW+1]));
      end
    end
    avail_last  <= io_sch_avail;
    lavail_last <= io_sch_lavail;
  end

endmodule
/* verilator coverage_on */

bind mtr_sched mtr_tb_probe #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_tb_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .io_sch_avail (io_sch_avail),
    .io_sch_lavail(io_sch_lavail)
);

// Sampling instants of the tenant settings: descriptor push and EST job start
// in the scheduler, first header in the demapper, first DL vector in mtr_dlout.

/* verilator coverage_off */
module mtr_tb_instant_sched #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    csr_sch_push_valid,
    csr_sch_push_tenant,
    sch_gr_est_act,
    sch_gr_est_jid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire csr_sch_push_valid;
  input wire [TEN_W-1:0] csr_sch_push_tenant;
  input wire [TEN-1:0] sch_gr_est_act;
  input wire [TEN*4-1:0] sch_gr_est_jid;

  import "DPI-C" function void tb_instant(
    input int kind,
    input int tenant,
    input int info
  );

  reg [TEN-1:0] act_last;
  reg [TEN*4-1:0] jid_last;
  integer t;

  // PUSH AND EST START
  always @(posedge clk) begin
    if (rst_n) begin
      if (csr_sch_push_valid) tb_instant(0, int'(csr_sch_push_tenant), 0);
      for (t = 0; t < TEN; t = t + 1) begin
        if (sch_gr_est_act[t] && (!act_last[t] || sch_gr_est_jid[t*4+:4] != jid_last[t*4+:4]))
          tb_instant(3, t, int'(sch_gr_est_jid[t*4+:4]));
      end
    end
    act_last <= rst_n ? sch_gr_est_act : {TEN{1'b0}};
    jid_last <= sch_gr_est_jid;
  end

endmodule

module mtr_tb_instant_demap #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    ap_dm_hdr_valid,
    ap_dm_hdr_tenant
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ap_dm_hdr_valid;
  input wire [TEN_W-1:0] ap_dm_hdr_tenant;

  import "DPI-C" function void tb_instant(
    input int kind,
    input int tenant,
    input int info
  );

  // RECORD HEADER
  always @(posedge clk) begin
    if (rst_n && ap_dm_hdr_valid) tb_instant(1, int'(ap_dm_hdr_tenant), 0);
  end

endmodule

module mtr_tb_instant_dlout #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    ap_dl_valid,
    ap_dl_meta
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ap_dl_valid;
  input wire [OPM_W-1:0] ap_dl_meta;

  import "DPI-C" function void tb_instant(
    input int kind,
    input int tenant,
    input int info
  );

  // FIRST VECTOR OF A BATCH
  always @(posedge clk) begin
    if (rst_n && ap_dl_valid && ap_dl_meta[OPM_FIRST_BIT])
      tb_instant(2, int'(ap_dl_meta[OPM_TEN_LSB+:2]), int'(ap_dl_meta[OPM_JID_LSB+:4]));
  end

endmodule
/* verilator coverage_on */

bind mtr_sched mtr_tb_instant_sched #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_tb_instant (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_sch_push_valid (csr_sch_push_valid),
    .csr_sch_push_tenant(csr_sch_push_tenant),
    .sch_gr_est_act     (sch_gr_est_act),
    .sch_gr_est_jid     (sch_gr_est_jid)
);

bind mtr_demap mtr_tb_instant_demap #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_tb_instant (
    .clk             (clk),
    .rst_n           (rst_n),
    .ap_dm_hdr_valid (ap_dm_hdr_valid),
    .ap_dm_hdr_tenant(ap_dm_hdr_tenant)
);

bind mtr_dlout mtr_tb_instant_dlout #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_tb_instant (
    .clk        (clk),
    .rst_n      (rst_n),
    .ap_dl_valid(ap_dl_valid),
    .ap_dl_meta (ap_dl_meta)
);

// Array use, prefetch kinds and drops at the top level, and the carrier width that the
// scheduler sees around every push.

/* verilator coverage_off */
module mtr_tb_array_probe #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    sch_ap_op_valid,
    sch_ap_op_meta,
    adm_ap_tile_valid,
    adm_ap_tile_first,
    sch_ap_pf_valid,
    sch_ap_pf_tenant,
    sch_ap_pf_drop,
    ap_sch_pf_done,
    ap_sch_pf_kind,
    csr_sch_push_valid,
    csr_sch_push_tenant,
    csr_cfg_nprb
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire sch_ap_op_valid;
  input wire [OPM_W-1:0] sch_ap_op_meta;
  input wire adm_ap_tile_valid;
  input wire adm_ap_tile_first;
  input wire sch_ap_pf_valid;
  input wire [TEN_W-1:0] sch_ap_pf_tenant;
  input wire sch_ap_pf_drop;
  input wire ap_sch_pf_done;
  input wire [1:0] ap_sch_pf_kind;
  input wire csr_sch_push_valid;
  input wire [TEN_W-1:0] csr_sch_push_tenant;
  input wire [TEN*9-1:0] csr_cfg_nprb;

  import "DPI-C" function void tb_array_event(
    input int op_tenant,
    input int op_path,
    input int op_first,
    input int tile,
    input int tile_first,
    input int pf_tenant,
    input int pf_kind,
    input int pf_drop
  );
  import "DPI-C" function void tb_push_nprb(
    input int tenant,
    input int phase,
    input int nprb
  );

  reg push_last;
  reg [TEN_W-1:0] push_tenant_last;
  reg [TEN*9-1:0] nprb_last;
  integer t;

  // OPS, TILE OPS AND PREFETCHES
  always @(posedge clk) begin
    if (rst_n && (sch_ap_op_valid || adm_ap_tile_valid || sch_ap_pf_valid || ap_sch_pf_done || sch_ap_pf_drop))
      tb_array_event(sch_ap_op_valid ? int'(sch_ap_op_meta[OPM_TEN_LSB+:2]) : -1,
                     int'(sch_ap_op_meta[OPM_PATH_LSB+:2]),
                     int'(sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT]), int'(adm_ap_tile_valid),
                     int'(adm_ap_tile_valid && adm_ap_tile_first), sch_ap_pf_valid ? int'(sch_ap_pf_tenant) : -1,
                     ap_sch_pf_done ? int'(ap_sch_pf_kind) : -1, int'(sch_ap_pf_drop));
  end

  // CARRIER WIDTH IN THE PUSH CYCLE AND THE CYCLE AFTER
  always @(posedge clk) begin
    if (rst_n && csr_sch_push_valid)
      tb_push_nprb(int'(csr_sch_push_tenant), 0, int'(csr_cfg_nprb[csr_sch_push_tenant*9+:9]));
    if (rst_n && push_last)
      tb_push_nprb(int'(push_tenant_last), 1, int'(csr_cfg_nprb[push_tenant_last*9+:9]));
    push_last <= rst_n && csr_sch_push_valid;
    push_tenant_last <= csr_sch_push_tenant;
  end

  // FIRST CYCLE OF A NEW CARRIER WIDTH
  always @(posedge clk) begin
    if (rst_n) begin
      for (t = 0; t < TEN; t = t + 1) begin
        if (csr_cfg_nprb[t*9+:9] != nprb_last[t*9+:9]) tb_push_nprb(t, 2, int'(csr_cfg_nprb[t*9+:9]));
      end
    end
    nprb_last <= csr_cfg_nprb;
  end

endmodule
/* verilator coverage_on */

bind mtr_top mtr_tb_array_probe #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_tb_array (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_ap_op_valid    (sch_ap_op_valid),
    .sch_ap_op_meta     (sch_ap_op_meta),
    .adm_ap_tile_valid  (adm_ap_tile_valid),
    .adm_ap_tile_first  (adm_ap_tile_first),
    .sch_ap_pf_valid    (sch_ap_pf_valid),
    .sch_ap_pf_tenant   (sch_ap_pf_tenant),
    .sch_ap_pf_drop     (sch_ap_pf_drop),
    .ap_sch_pf_done     (ap_sch_pf_done),
    .ap_sch_pf_kind     (ap_sch_pf_kind),
    .csr_sch_push_valid (csr_sch_push_valid),
    .csr_sch_push_tenant(csr_sch_push_tenant),
    .csr_cfg_nprb       (csr_cfg_nprb)
);

// ADMM batches from start to drain: starts, tile ops, iteration pulses and
// final vectors in mtr_admm, demapped ADMM results in mtr_demap.

/* verilator coverage_off */
module mtr_tb_drain_admm #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    sch_adm_start_valid,
    sch_adm_start_tenant,
    sch_adm_start_aslot,
    sch_adm_start_iter,
    sch_adm_start_nvec,
    sch_adm_start_meta,
    adm_ap_tile_valid,
    adm_ap_tile_first,
    adm_csr_cnt_iter,
    adm_dm_valid,
    adm_dm_meta,
    csr_ten_rst
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire sch_adm_start_valid;
  input wire [TEN_W-1:0] sch_adm_start_tenant;
  input wire sch_adm_start_aslot;
  input wire [ITER_W-1:0] sch_adm_start_iter;
  input wire [BATCH_W-1:0] sch_adm_start_nvec;
  input wire [OPM_W-1:0] sch_adm_start_meta;
  input wire adm_ap_tile_valid;
  input wire adm_ap_tile_first;
  input wire [TEN-1:0] adm_csr_cnt_iter;
  input wire adm_dm_valid;
  input wire [OPM_W-1:0] adm_dm_meta;
  input wire [TEN-1:0] csr_ten_rst;

  import "DPI-C" function void tb_drain_event(
    input int kind,
    input int tenant,
    input int info,
    input int extra
  );

  integer t;

  // EVENTS IN A FIXED ORDER PER CYCLE
  always @(posedge clk) begin
    if (rst_n) begin
      if (sch_adm_start_valid)
        tb_drain_event(0, int'(sch_adm_start_tenant),
                       int'(sch_adm_start_nvec),
                       int'(sch_adm_start_meta[OPM_JID_LSB+:4]) * 32 + int'(sch_adm_start_iter) * 2 +
                           int'(sch_adm_start_aslot));
      if (adm_ap_tile_valid) tb_drain_event(1, -1, int'(adm_ap_tile_first), 0);
      for (t = 0; t < TEN; t = t + 1) begin
        if (adm_csr_cnt_iter[t]) tb_drain_event(2, t, 0, 0);
      end
      if (adm_dm_valid)
        tb_drain_event(3, int'(adm_dm_meta[OPM_TEN_LSB+:2]), int'(adm_dm_meta[OPM_ASLOT_BIT]),
                       int'(adm_dm_meta[OPM_FIRST_BIT]) + 2 * int'(adm_dm_meta[OPM_LASTB_BIT]) +
                       4 * int'(adm_dm_meta[OPM_LASTJ_BIT]));
      for (t = 0; t < TEN; t = t + 1) begin
        if (csr_ten_rst[t]) tb_drain_event(5, t, 0, 0);
      end
    end
  end

endmodule

module mtr_tb_drain_demap #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    dm_io_valid,
    dm_io_meta
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire dm_io_valid;
  input wire [OPM_W-1:0] dm_io_meta;

  import "DPI-C" function void tb_drain_event(
    input int kind,
    input int tenant,
    input int info,
    input int extra
  );

  // DEMAPPED VECTORS
  always @(posedge clk) begin
    if (rst_n && dm_io_valid)
      tb_drain_event(4, int'(dm_io_meta[OPM_TEN_LSB+:2]), int'(dm_io_meta[OPM_PATH_LSB+:2]),
                     int'(dm_io_meta[OPM_FIRST_BIT]) + 2 * int'(dm_io_meta[OPM_LASTB_BIT]) +
                     4 * int'(dm_io_meta[OPM_LASTJ_BIT]));
  end

endmodule
/* verilator coverage_on */

bind mtr_admm mtr_tb_drain_admm #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_tb_drain (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sch_adm_start_valid (sch_adm_start_valid),
    .sch_adm_start_tenant(sch_adm_start_tenant),
    .sch_adm_start_aslot (sch_adm_start_aslot),
    .sch_adm_start_iter  (sch_adm_start_iter),
    .sch_adm_start_nvec  (sch_adm_start_nvec),
    .sch_adm_start_meta  (sch_adm_start_meta),
    .adm_ap_tile_valid   (adm_ap_tile_valid),
    .adm_ap_tile_first   (adm_ap_tile_first),
    .adm_csr_cnt_iter    (adm_csr_cnt_iter),
    .adm_dm_valid        (adm_dm_valid),
    .adm_dm_meta         (adm_dm_meta),
    .csr_ten_rst         (csr_ten_rst)
);

bind mtr_demap mtr_tb_drain_demap #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_tb_drain (
    .clk        (clk),
    .rst_n      (rst_n),
    .dm_io_valid(dm_io_valid),
    .dm_io_meta (dm_io_meta)
);
