// ADMM box-constrained detection: batch slots, iterations on the array tiles and the drain.

module mtr_admm #(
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
    sch_adm_own_valid,
    sch_adm_own_tenant,
    adm_sch_slot_busy,
    adm_sch_tile_next,
    adm_sch_drain_cnt,
    adm_sch_drain_aslot,
    adm_sch_tile_wait,
    adm_ap_tile_valid,
    adm_ap_tile_first,
    adm_ap_tile_tag,
    adm_ap_u,
    ap_adm_valid,
    ap_adm_tag,
    ap_adm_x,
    ap_dm_valid,
    ap_dm_meta,
    ap_dm_x,
    ap_dm_busy_next,
    ap_dm_hdr_valid,
    ap_dm_hdr,
    ap_dm_hdr_tenant,
    ap_dm_hdr_aslot,
    ap_dm_hdr_ul,
    adm_dm_valid,
    adm_dm_meta,
    adm_dm_x,
    adm_csr_cnt_iter,
    csr_ten_rst,
    csr_ten_in_rst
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
  localparam TIDX_W = (TILES > 1) ? $clog2(TILES) : 1;
  localparam VALS = TILES * LAY * 2;
  localparam DIFF_W = SMP_W + 1;
  localparam BANK_DIFF_W = LAY * 2 * DIFF_W;  // d of one tile

  function [ROW_W-1:0] row_of;
    input [BSLOT_W-1:0] slot_id;
    input [GRP_W-1:0] group_id;
    begin
      row_of = {{(ROW_W - BSLOT_W) {1'b0}}, slot_id} * GROUPS_R +
          {{(ROW_W - GRP_W) {1'b0}}, group_id};
    end
  endfunction

  // SLOT STATES
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_FILL = 2'd1;
  localparam [1:0] ST_ITER = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  input wire clk;
  input wire rst_n;

  // FROM THE SCHEDULER
  input wire sch_adm_start_valid;
  input wire [TEN_W-1:0] sch_adm_start_tenant;
  input wire sch_adm_start_aslot;
  input wire [ITER_W-1:0] sch_adm_start_iter;
  input wire [BATCH_W-1:0] sch_adm_start_nvec;
  input wire [OPM_W-1:0] sch_adm_start_meta;
  input wire sch_adm_own_valid;  // owner of the array slot of this cycle
  input wire [TEN_W-1:0] sch_adm_own_tenant;
  output wire [NSLOT-1:0] adm_sch_slot_busy;
  output wire adm_sch_tile_next;
  output wire [TEN*BATCH_W-1:0] adm_sch_drain_cnt;
  output wire [TEN-1:0] adm_sch_drain_aslot;
  output reg [TEN-1:0] adm_sch_tile_wait;  // a started batch of the tenant has no first tile op yet

  // TILE OPS
  output wire adm_ap_tile_valid;
  output wire adm_ap_tile_first;
  output wire [ADM_TAG_W-1:0] adm_ap_tile_tag;
  output wire [TVEC_W-1:0] adm_ap_u;
  // The results come back at a fixed latency, so valid and tag are only checked by the bound
  // checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ap_adm_valid;
  input wire [ADM_TAG_W-1:0] ap_adm_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TVEC_W-1:0] ap_adm_x;

  // MATCHED FILTER RESULTS AND HEADERS
  input wire ap_dm_valid;
  input wire [OPM_W-1:0] ap_dm_meta;
  input wire [LVEC_W-1:0] ap_dm_x;
  input wire ap_dm_busy_next;
  input wire ap_dm_hdr_valid;
  // Only the kind and beta fields of the header are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CMEM_W-1:0] ap_dm_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TEN_W-1:0] ap_dm_hdr_tenant;
  input wire ap_dm_hdr_aslot;
  input wire ap_dm_hdr_ul;  // the header belongs to a batch of an UL job

  // TO THE DEMAPPER AND CSR
  output reg adm_dm_valid;
  output reg [OPM_W-1:0] adm_dm_meta;
  output wire [LVEC_W-1:0] adm_dm_x;
  output wire [TEN-1:0] adm_csr_cnt_iter;
  input wire [TEN-1:0] csr_ten_rst;
  input wire [TEN-1:0] csr_ten_in_rst;

  // SLOT TABLE
  reg [1:0] slot_state[0:NSLOT-1];
  reg [ITER_W-1:0] slot_iter[0:NSLOT-1];
  reg [BATCH_W-1:0] slot_nvec[0:NSLOT-1];
  reg [OPM_W-1:0] slot_meta[0:NSLOT-1];
  reg [BATCH_W-1:0] slot_fill[0:NSLOT-1];
  reg [HD_BETA_W-1:0] slot_beta[0:NSLOT-1];
  reg [NSLOT-1:0] slot_queued;  // waits for or runs its tile ops
  reg [NSLOT-1:0] slot_opened;  // its first tile op was issued
  reg [NSLOT-1:0] slot_dummy;  // cancelled before its first tile op
  wire [NSLOT-1:0] slot_wait_next;  // started and waiting for its first tile op, next cycle

  wire [BSLOT_W-1:0] start_slot = {sch_adm_start_tenant, sch_adm_start_aslot};
  wire start_hold = csr_ten_rst[sch_adm_start_tenant] || csr_ten_in_rst[sch_adm_start_tenant];
  wire start_take = sch_adm_start_valid && !start_hold && (slot_state[start_slot] == ST_IDLE);

  wire [BSLOT_W-1:0] mf_slot = {ap_dm_meta[OPM_TEN_LSB+:TEN_W], ap_dm_meta[OPM_ASLOT_BIT]};
  wire                 mf_hold = csr_ten_rst[ap_dm_meta[OPM_TEN_LSB+:TEN_W]] ||
      csr_ten_in_rst[ap_dm_meta[OPM_TEN_LSB+:TEN_W]];
  wire                 mf_take = ap_dm_valid && (ap_dm_meta[OPM_PATH_LSB+:2] == PATH_ADMM) &&
      !mf_hold && (slot_state[mf_slot] == ST_FILL);
  wire mf_done = mf_take && (slot_fill[mf_slot] == slot_nvec[mf_slot] - 1'b1);

  wire [BSLOT_W-1:0] hdr_slot = {ap_dm_hdr_tenant, ap_dm_hdr_aslot};
  wire hdr_admm = ap_dm_hdr_valid && ap_dm_hdr_ul && (ap_dm_hdr[HD_KIND_LSB+:2] == KIND_ADMM);

  wire iter_pop;
  wire [BSLOT_W-1:0] iter_head;
  wire iter_head_valid;
  wire fire_open;
  wire finish_valid;
  wire [BSLOT_W-1:0] finish_slot;
  wire finish_take;
  wire drain_read;
  wire [BSLOT_W-1:0] drain_slot;
  wire [BATCH_W-1:0] drain_index;
  wire drain_end;
  reg [BSLOT_W-1:0] drain_slot_r1;

  genvar slot;
  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_slot
      localparam [BSLOT_W-1:0] SLOT_ID = slot;
      localparam TENANT = slot / ASLOTS;

      wire reset_now = csr_ten_rst[TENANT];
      wire is_head = iter_head_valid && (iter_head == SLOT_ID);
      wire opening = is_head && fire_open;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_state[slot]  <= ST_IDLE;
          slot_fill[slot]   <= {BATCH_W{1'b0}};
          slot_queued[slot] <= 1'b0;
          slot_opened[slot] <= 1'b0;
          slot_dummy[slot]  <= 1'b0;
        end else begin
          if (reset_now) begin
            slot_state[slot] <= ST_IDLE;
          end else if (start_take && (start_slot == SLOT_ID)) begin
            slot_state[slot] <= ST_FILL;
          end else if (mf_done && (mf_slot == SLOT_ID)) begin
            slot_state[slot] <= ST_ITER;
          end else if (finish_take && (finish_slot == SLOT_ID)) begin
            slot_state[slot] <= ST_DRAIN;
          end else if (adm_dm_valid && adm_dm_meta[OPM_LASTB_BIT] && (drain_slot_r1 == SLOT_ID)) begin
            slot_state[slot] <= ST_IDLE;
          end

          if (start_take && (start_slot == SLOT_ID)) begin
            slot_fill[slot] <= {BATCH_W{1'b0}};
          end else if (mf_take && (mf_slot == SLOT_ID)) begin
            slot_fill[slot] <= slot_fill[slot] + 1'b1;
          end

          // Queue flags follow the iteration queue, a soft reset only marks the entry.
          if (start_take && (start_slot == SLOT_ID)) begin
            slot_queued[slot] <= 1'b1;
          end else if (is_head && iter_pop) begin
            slot_queued[slot] <= 1'b0;
          end

          if (start_take && (start_slot == SLOT_ID)) begin
            slot_opened[slot] <= 1'b0;
          end else if (opening) begin
            slot_opened[slot] <= 1'b1;
          end

          if (is_head && iter_pop) begin
            slot_dummy[slot] <= 1'b0;
          end else if (reset_now && slot_queued[slot] && !slot_opened[slot] && !opening) begin
            slot_dummy[slot] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (start_take && (start_slot == SLOT_ID)) begin
          slot_iter[slot] <= sch_adm_start_iter;
          slot_nvec[slot] <= sch_adm_start_nvec;
          slot_meta[slot] <= sch_adm_start_meta;
        end
        if (hdr_admm && (hdr_slot == SLOT_ID)) begin
          slot_beta[slot] <= ap_dm_hdr[HD_BETA_LSB+:HD_BETA_W];
        end
      end

      assign adm_sch_slot_busy[slot] = (slot_state[slot] != ST_IDLE);

      // A dummy first tile op pops the entry, so it ends the wait like a live one.
      assign slot_wait_next[slot] = (start_take && (start_slot == SLOT_ID)) ||
          (slot_queued[slot] && !slot_opened[slot] && !opening && !(is_head && iter_pop));
    end
  endgenerate

  // FIRST TILE OP WAIT
  // Registered from the next state, so the level rises in the cycle after the batch start.
  genvar tenant;
  generate
    for (tenant = 0; tenant < TEN; tenant = tenant + 1) begin : g_tile_wait
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adm_sch_tile_wait[tenant] <= 1'b0;
        end else begin
          adm_sch_tile_wait[tenant] <= |slot_wait_next[tenant*ASLOTS+:ASLOTS];
        end
      end
    end
  endgenerate

  // ITERATION QUEUE
  mtr_admm_queue #(
      .DEPTH (NSLOT),
      .SLOT_W(BSLOT_W),
      .TEN   (TEN),
      .TEN_W (TEN_W)
  ) u_iter_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(start_take),
      .push_slot(start_slot),
      .pop(iter_pop),
      .kill({TEN{1'b0}}),
      .head_valid(iter_head_valid),
      .head_slot(iter_head)
  );

  // BOX OF THE HEAD BATCH
  wire [1:0] head_mod = slot_meta[iter_head][OPM_MOD_LSB+:2];
  wire [  SMP_W-1:0] head_box = (head_mod == MOD_QPSK) ? BOX_QPSK :
      (head_mod == MOD_QAM16) ? BOX_QAM16 : (head_mod == MOD_QAM64) ? BOX_QAM64 : BOX_QAM256;
  // A tile op may still issue in the cycle of the tenant's soft reset pulse, because the write-back
  // discards its result. Keeping the pulse off the issue decision keeps it off the state memory
  // addresses and adm_sch_tile_next.
  wire head_ready = (slot_state[iter_head] == ST_ITER);
  wire head_dead = (slot_state[iter_head] == ST_IDLE);

  // ISSUE
  wire fire_valid;
  wire fire_live;
  wire fire_first;
  wire fire_last;
  wire fire_batch_last;
  wire [GRP_W-1:0] fire_group;
  wire [SMP_W-1:0] fire_box;
  wire [TILES-1:0] m_re;
  wire [TILES-1:0] d_re;
  wire [ROW_W-1:0] state_raddr;
  wire [TVEC_W-1:0] m_rdata;
  wire [VALS*DIFF_W-1:0] d_rdata;

  mtr_admm_issue #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(iter_head_valid),
      .head_slot(iter_head),
      .head_dummy(slot_dummy[iter_head]),
      .head_ready(head_ready),
      .head_dead(head_dead),
      .head_iter(slot_iter[iter_head]),
      .head_nvec(slot_nvec[iter_head]),
      .head_beta(slot_beta[iter_head]),
      .head_box(head_box),
      .pop(iter_pop),
      .fire_valid(fire_valid),
      .fire_live(fire_live),
      .fire_first(fire_first),
      .fire_last(fire_last),
      .fire_batch_last(fire_batch_last),
      .fire_group(fire_group),
      .fire_box(fire_box),
      .fire_open(fire_open),
      .m_re(m_re),
      .d_re(d_re),
      .state_raddr(state_raddr),
      .m_rdata(m_rdata),
      .d_rdata(d_rdata),
      .adm_sch_tile_next(adm_sch_tile_next),
      .adm_ap_tile_valid(adm_ap_tile_valid),
      .adm_ap_tile_first(adm_ap_tile_first),
      .adm_ap_tile_tag(adm_ap_tile_tag),
      .adm_ap_u(adm_ap_u),
      .adm_csr_cnt_iter(adm_csr_cnt_iter)
  );

  // WRITE-BACK
  wire                   lam_re;
  wire [      ROW_W-1:0] lam_raddr;
  wire [     TVEC_W-1:0] lam_rdata;
  wire                   state_we;
  wire [      ROW_W-1:0] state_waddr;
  wire [     TVEC_W-1:0] lam_wdata;
  wire [VALS*DIFF_W-1:0] diff_wdata;
  wire                   final_we;
  wire [     TVEC_W-1:0] final_wdata;

  mtr_admm_wb #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .fire_valid(fire_valid),
      .fire_live(fire_live),
      .fire_slot(iter_head),
      .fire_group(fire_group),
      .fire_first(fire_first),
      .fire_last(fire_last),
      .fire_batch_last(fire_batch_last),
      .fire_box(fire_box),
      .csr_ten_rst(csr_ten_rst),
      .ap_adm_x(ap_adm_x),
      .lam_re(lam_re),
      .lam_raddr(lam_raddr),
      .lam_rdata(lam_rdata),
      .state_we(state_we),
      .state_waddr(state_waddr),
      .lam_wdata(lam_wdata),
      .diff_wdata(diff_wdata),
      .final_we(final_we),
      .final_wdata(final_wdata),
      .finish_valid(finish_valid),
      .finish_slot(finish_slot)
  );

  // STATE MEMORIES
  // Vector v of a batch sits in tile bank v mod TILES at row slot * GROUPS + v / TILES.
  wire [BATCH_W-1:0] mf_index = slot_fill[mf_slot];
  wire [ TIDX_W-1:0] mf_bank = (TILES > 1) ? mf_index[TIDX_W-1:0] : {TIDX_W{1'b0}};
  wire [  ROW_W-1:0] mf_row = row_of(mf_slot, mf_index[BATCH_W-1:TIDX_W]);

  wire [  TILES-1:0] final_re;
  wire [  ROW_W-1:0] final_raddr;
  wire [ TVEC_W-1:0] final_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < TILES; bank = bank + 1) begin : g_bank
      mtr_admm_bank #(
          .ROWS  (ROWS),
          .VEC_W (LVEC_W),
          .DIFF_W(BANK_DIFF_W)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .m_we(mf_take && (mf_bank == bank)),
          .m_waddr(mf_row),
          .m_wdata(ap_dm_x),
          .m_re(m_re[bank]),
          .m_raddr(state_raddr),
          .m_rdata(m_rdata[bank*LVEC_W+:LVEC_W]),
          .d_re(d_re[bank]),
          .d_raddr(state_raddr),
          .d_rdata(d_rdata[bank*BANK_DIFF_W+:BANK_DIFF_W]),
          .lam_re(lam_re),
          .lam_raddr(lam_raddr),
          .lam_rdata(lam_rdata[bank*LVEC_W+:LVEC_W]),
          .state_we(state_we),
          .final_we(final_we),
          .state_waddr(state_waddr),
          .lam_wdata(lam_wdata[bank*LVEC_W+:LVEC_W]),
          .diff_wdata(diff_wdata[bank*BANK_DIFF_W+:BANK_DIFF_W]),
          .final_wdata(final_wdata[bank*LVEC_W+:LVEC_W]),
          .final_re(final_re[bank]),
          .final_raddr(final_raddr),
          .final_rdata(final_rdata[bank*LVEC_W+:LVEC_W])
      );
    end
  endgenerate

  // DRAIN
  // A slot drains once the write-back of its last tile op is done, unless its tenant is in reset.
  wire [NSLOT*BATCH_W-1:0] slot_nvec_flat;
  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NSLOT-1:0] slot_draining;
  /* verilator lint_on UNUSEDSIGNAL */
  reg tile_live;
  reg [BSLOT_W-1:0] tile_slot;

  wire finish_ready = finish_valid && (slot_state[finish_slot] == ST_ITER);
  assign finish_take = finish_ready && !csr_ten_rst[finish_slot[BSLOT_W-1-:TEN_W]];

  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_nvec
      assign slot_nvec_flat[slot*BATCH_W+:BATCH_W] = slot_nvec[slot];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_live <= 1'b0;
    end else begin
      tile_live <= fire_live;
    end
  end

  always @(posedge clk) begin
    tile_slot <= iter_head;
  end

  // A tile op's array slot belongs to the tenant of its batch. The scheduler tags no such slot.
  wire own_valid = sch_adm_own_valid || adm_ap_tile_valid;
  wire [TEN_W-1:0] own_tenant = adm_ap_tile_valid ? tile_slot[BSLOT_W-1-:TEN_W] :
      sch_adm_own_tenant;

  // TILE OPS STILL TO ISSUE
  // Counted down in the cycle of each live tile op, when its owner tag enters the drain.
  localparam TILES_LESS_INT = TILES - 1;
  localparam [BATCH_W:0] TILES_LESS = TILES_LESS_INT[BATCH_W:0];

  wire [BATCH_W:0] start_groups = ({1'b0, sch_adm_start_nvec} + TILES_LESS) >> TIDX_W;
  wire [ADM_OPS_W-1:0] start_tile_ops = {{(ADM_OPS_W - ITER_W) {1'b0}}, sch_adm_start_iter} *
      {{(ADM_OPS_W - BATCH_W - 1) {1'b0}}, start_groups};
  reg [ADM_OPS_W-1:0] slot_tile_ops[0:NSLOT-1];
  wire [NSLOT*ADM_OPS_W-1:0] tile_ops_next;
  wire [NSLOT*ADM_OPS_W-1:0] tile_ops_left;  // soft reset aside, for the drain count

  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_tile_ops
      localparam [BSLOT_W-1:0] SLOT_ID = slot;
      localparam TENANT = slot / ASLOTS;

      // A live tile op can still issue in the cycle after the reset pulse has cleared the count.
      wire issued = tile_live && (tile_slot == SLOT_ID) &&
          (slot_tile_ops[slot] != {ADM_OPS_W{1'b0}});
      wire start_open = sch_adm_start_valid && (start_slot == SLOT_ID) &&
          (slot_state[slot] == ST_IDLE);
      wire [ADM_OPS_W-1:0] ops_kept = slot_tile_ops[slot] - {{(ADM_OPS_W - 1) {1'b0}}, issued};

      assign tile_ops_left[slot*ADM_OPS_W+:ADM_OPS_W] = start_open ? start_tile_ops : ops_kept;
      assign tile_ops_next[slot*ADM_OPS_W+:ADM_OPS_W] = csr_ten_rst[TENANT] ? {ADM_OPS_W{1'b0}} :
          (start_take && (start_slot == SLOT_ID)) ? start_tile_ops : ops_kept;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_tile_ops[slot] <= {ADM_OPS_W{1'b0}};
        end else begin
          slot_tile_ops[slot] <= tile_ops_next[slot*ADM_OPS_W+:ADM_OPS_W];
        end
      end
    end
  endgenerate

  mtr_admm_drain #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .own_valid(own_valid),
      .own_tenant(own_tenant),
      .ap_dm_busy_next(ap_dm_busy_next),
      .finish_take(finish_take),
      .finish_ready(finish_ready),
      .finish_slot(finish_slot),
      .slot_nvec(slot_nvec_flat),
      .tile_ops_left(tile_ops_left),
      .csr_ten_rst(csr_ten_rst),
      .csr_ten_in_rst(csr_ten_in_rst),
      .drain_read(drain_read),
      .drain_slot(drain_slot),
      .drain_index(drain_index),
      .drain_end(drain_end),
      .slot_draining(slot_draining),
      .adm_sch_drain_cnt(adm_sch_drain_cnt),
      .adm_sch_drain_aslot(adm_sch_drain_aslot)
  );

  // FINAL VECTOR
  reg  [TIDX_W-1:0] drain_bank_r1;

  wire [TIDX_W-1:0] drain_bank = (TILES > 1) ? drain_index[TIDX_W-1:0] : {TIDX_W{1'b0}};

  assign final_raddr = row_of(drain_slot, drain_index[BATCH_W-1:TIDX_W]);

  generate
    for (bank = 0; bank < TILES; bank = bank + 1) begin : g_final_re
      assign final_re[bank] = drain_read && (drain_bank == bank);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_dm_valid <= 1'b0;
    end else begin
      adm_dm_valid <= drain_read;
    end
  end

  wire [OPM_W-1:0] drain_meta = slot_meta[drain_slot];

  always @(posedge clk) begin
    drain_bank_r1 <= drain_bank;
    drain_slot_r1 <= drain_slot;
    adm_dm_meta <= drain_meta;
    adm_dm_meta[OPM_PATH_LSB+:2] <= PATH_ADMM;
    adm_dm_meta[OPM_ASLOT_BIT] <= drain_slot[0];
    adm_dm_meta[OPM_FIRST_BIT] <= (drain_index == {BATCH_W{1'b0}});
    adm_dm_meta[OPM_LASTB_BIT] <= drain_end;
    adm_dm_meta[OPM_LASTJ_BIT] <= drain_end && drain_meta[OPM_LASTJ_BIT];
  end

  assign adm_dm_x = final_rdata[drain_bank_r1*LVEC_W+:LVEC_W];

endmodule
