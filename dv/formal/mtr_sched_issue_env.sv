// Formal environment of the batch issue: reset, offers, prefetch timing and batch sizes.

module mtr_sched_issue_env #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire [TEN*16-1:0] host_rsv,
    input wire [   TEN-1:0] cand_rdy,
    input wire [   TEN-1:0] cand_drain,
    input wire [   TEN-1:0] choose_gnt,
    input wire [   TEN-1:0] hold_busy,
    input wire [   TEN-1:0] ten_item,
    input wire [   TEN-1:0] gate,
    input wire [ TEN*3-1:0] cand_n,
    input wire [ TEN*2-1:0] cand_kind,
    input wire [ TEN*4-1:0] cand_iter,
    input wire [TEN*16-1:0] cand_cost,
    input wire [TEN*16-1:0] cand_tiles,
    input wire             sch_ap_pf_valid,
    input wire             ap_sch_pf_done,
    input wire             sch_ap_op_valid,
    input wire             sch_io_rd_valid,
    input wire             sch_io_lrd_valid,
    input wire             sch_adm_start_valid,
    input wire             adm_sch_tile_next,
    input wire             cur_valid,
    input wire             cur_hold,
    input wire             nxt_valid
);

  localparam REC_WORDS = 3 * ANT / 8 + 1;
  localparam SLOT_WORDS = (3 * LAY + 7) / 8;
  localparam [5:0] P_ADMM = REC_WORDS + 1 + SLOT_WORDS;
  localparam TILES = ANT / LAY;
  localparam [15:0] TILE_RT = 16'd12;
  localparam SPAN_RECORD = REC_WORDS + SLOT_WORDS + 8;
  localparam SPAN_DEMAP = LAY / 2 + 12;
  localparam [15:0] SPAN = (SPAN_RECORD > SPAN_DEMAP) ? SPAN_RECORD : SPAN_DEMAP;
  localparam [1:0] KIND_ADMM = 2'd1;
  localparam [15:0] BATCH_MAX = 16'd48;
  // A proof task may cap the drain length below BATCH_MAX.
`ifdef MTR_FV_DRAIN_MAX
  localparam [15:0] DRAIN_MAX = `MTR_FV_DRAIN_MAX;
`else
  localparam [15:0] DRAIN_MAX = BATCH_MAX;
`endif

  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  // A reset after the first cycle only repeats a shorter trace, so the bounded tasks leave it out.
`ifdef MTR_FV_RESET_ONCE
  always @* if (!init) assume (rst_n);
`endif

  // RESERVATIONS HELD
  // The host page sets them while the tenants are disabled. A proof task may fix them, which keeps
  // the quanta and the round-end thresholds constant for the solver.
  reg [TEN*16-1:0] host_rsv_q;
  always @(posedge clk) host_rsv_q <= host_rsv;
  always @* if (!init) assume (host_rsv == host_rsv_q);
`ifdef MTR_FV_RSV
  always @* assume (host_rsv == `MTR_FV_RSV);
`endif

  // PREFETCH CONTRACT OF MTR_APPLY
  // One done per accepted prefetch, at most P_A cycles after the accept.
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

  // NO OFFER FROM A TENANT IN SOFT RESET
  // The offer of cycle c is made in cycle c - 1, so the gate of that cycle rules it out.
  reg [TEN-1:0] gate_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q <= {TEN{1'b0}};
    end else begin
      gate_q <= gate;
    end
  end
  always @* assume ((cand_rdy & gate_q) == {TEN{1'b0}});

  // NO OFFER RIGHT AFTER A CHOICE
  // An offer is registered, and the tenant's choice withholds the offer of the next cycle.
  reg [TEN-1:0] gnt_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_q <= {TEN{1'b0}};
    end else begin
      gnt_q <= choose_gnt;
    end
  end
  always @* assume ((cand_rdy & gnt_q) == {TEN{1'b0}});

  // DRAIN OFFERS
  // A drain is offered only when the tenant had no pending hold in the cycle before and no item in
  // the issue stage in the two cycles before, because the drain count shows owned slots two cycles
  // late.
  reg [TEN-1:0] hold_busy_q;
  reg [TEN-1:0] item_q;
  reg [TEN-1:0] item_qq;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_busy_q <= {TEN{1'b0}};
      item_q      <= {TEN{1'b0}};
      item_qq     <= {TEN{1'b0}};
    end else begin
      hold_busy_q <= hold_busy;
      item_q      <= ten_item;
      item_qq     <= item_q;
    end
  end
  always @* assume ((cand_rdy & cand_drain & (hold_busy_q | item_q | item_qq)) == {TEN{1'b0}});
`ifdef MTR_FV_NO_DRAIN
  always @* assume (cand_drain == {TEN{1'b0}});
`endif

  // BATCHES OF ONE TO FOUR PRBS, DRAINS OF ONE TO BATCH_MAX SLOTS, AND THEIR COSTS
  // A batch costs max(v, SPAN), plus its tile term K max(v / TILES, TILE_RT) for an ADMM bank. The
  // tile term of an AUTO batch comes with the offer and is charged when its record turns out ADMM. A
  // drain turn costs its length and has no tile term.
  genvar gt;
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_ten
      wire [2:0] prbs = cand_n[gt*3+:3];
      wire [3:0] iters = cand_iter[gt*4+:4];
      wire [15:0] vectors = {10'd0, prbs, 3'd0} + {11'd0, prbs, 2'd0};
      wire [15:0] full = (vectors > SPAN) ? vectors : SPAN;
      wire [15:0] ops = ({10'd0, prbs, 3'd0} + {11'd0, prbs, 2'd0}) >> $clog2(TILES);
      wire [15:0] per_iter = (ops > TILE_RT) ? ops : TILE_RT;
      wire [15:0] tiles = per_iter * {12'd0, iters};
      wire [15:0] length = cand_cost[gt*16+:16];
      always @* begin
        assume ((prbs >= 3'd1) && (prbs <= 3'd4));
        assume ((iters >= 4'd1) && (iters <= 4'd8));
        if (cand_drain[gt]) begin
          assume (cand_tiles[gt*16+:16] == 16'd0);
          assume ((length >= 16'd1) && (length <= DRAIN_MAX));
        end else begin
          assume (cand_tiles[gt*16+:16] == tiles);
          assume (length == full + ((cand_kind[gt*2+:2] == KIND_ADMM) ? tiles : 16'd0));
        end
      end
    end
  endgenerate

  // REACHABILITY
  // UL and DL ops, and a tile op that takes a cycle from a running batch after an ADMM start.
  reg admm_started;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admm_started <= 1'b0;
    end else if (sch_adm_start_valid) begin
      admm_started <= 1'b1;
    end
  end
  c_ul_op :
  cover property (@(posedge clk) disable iff (!rst_n) sch_io_rd_valid);
  c_dl_op :
  cover property (@(posedge clk) disable iff (!rst_n) sch_io_lrd_valid);
  c_admm_tile :
  cover property (@(posedge clk) disable iff (!rst_n)
      admm_started && adm_sch_tile_next && sch_ap_op_valid);

  // A drain offered, chosen and holding the array, and a batch chosen behind a hold.
  wire drain_chosen = ((choose_gnt & cand_drain) != {TEN{1'b0}});
  wire batch_chosen = ((choose_gnt & ~cand_drain) != {TEN{1'b0}});
  wire hold_ahead = cur_valid && cur_hold;
  reg  drain_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_seen <= 1'b0;
    end else if (drain_chosen) begin
      drain_seen <= 1'b1;
    end
  end
  c_drain_chosen :
  cover property (@(posedge clk) disable iff (!rst_n) drain_chosen);
  c_drain_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      drain_seen && cur_valid && cur_hold && !adm_sch_tile_next);
  c_batch_behind_hold :
  cover property (@(posedge clk) disable iff (!rst_n) batch_chosen && hold_ahead);

endmodule

bind mtr_sched_issue mtr_sched_issue_env #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_mtr_sched_issue_env (
    .clk            (clk),
    .rst_n          (rst_n),
    .host_rsv       (host_rsv),
    .cand_rdy       (cand_rdy),
    .cand_drain     (cand_drain),
    .choose_gnt     (choose_gnt),
    .hold_busy      (hold_busy),
    .ten_item       (ten_item),
    .gate           (gate),
    .cand_n         (cand_n),
    .cand_kind      (cand_kind),
    .cand_iter      (cand_iter),
    .cand_cost      (cand_cost),
    .cand_tiles     (cand_tiles),
    .sch_ap_pf_valid(sch_ap_pf_valid),
    .ap_sch_pf_done (ap_sch_pf_done),
    .sch_ap_op_valid(sch_ap_op_valid),
    .sch_io_rd_valid(sch_io_rd_valid),
    .sch_io_lrd_valid(sch_io_lrd_valid),
    .sch_adm_start_valid(sch_adm_start_valid),
    .adm_sch_tile_next(adm_sch_tile_next),
    .cur_valid      (cur_valid),
    .cur_hold       (cur_hold),
    .nxt_valid      (nxt_valid)
);
