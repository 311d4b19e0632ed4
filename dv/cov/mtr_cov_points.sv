// Cover points of the test plan, bound into the units that see them.

// PUSH CODES, BUNDLES, MASKS AND COMPLETION ENTRIES
module mtr_cov_sched #(
    parameter TEN = 4
) (
    input wire          clk,
    input wire          rst_n,
    input wire [  95:0] push_desc,
    input wire [   1:0] push_tenant,
    input wire          push_done,
    input wire [   3:0] push_err,
    input wire [TEN*2-1:0] cfg_bundle,
    input wire [TEN*9-1:0] cfg_nprb,
    input wire [TEN-1:0] ten_en,
    input wire [TEN*32-1:0] cq_head
);
  `include "mtr_defs.vh"

  wire [1:0] push_type = push_desc[D0_TYPE_LSB+:2];
  wire [8:0] push_prb0 = push_desc[32+D1_PRB0_LSB+:9];
  wire [8:0] push_nprb = push_desc[32+D1_NPRB_LSB+:9];
  wire [3:0] push_mask = push_desc[64+D2_MASK_LSB+:4];
  wire [1:0] push_bundle = cfg_bundle[push_tenant*2+:2];
  wire [8:0] bundle_mask = (9'd2 << push_bundle) - 9'd1;
  wire [8:0] push_end = push_prb0 + push_nprb;
  wire refused = push_done && push_err != VE_NONE;
  wire admitted = push_done && push_err == VE_NONE;
  wire admitted_ul = admitted && push_type == JOB_UL;

  function automatic head_status(input [TEN*32-1:0] head, input [3:0] code);
    integer t;
    begin
      head_status = 1'b0;
      for (t = 0; t < TEN; t = t + 1) begin
        if (head[t*32+CQ_VALID_BIT] && head[t*32+CQ_STATUS_LSB+:4] == code) head_status = 1'b1;
      end
    end
  endfunction

  // push codes in rule order, VE_MOD and VE_BUNDLE cannot occur in this build
  c_push_ok : cover property (@(posedge clk) disable iff (!rst_n) admitted);
  c_push_disabled : cover property (@(posedge clk) disable iff (!rst_n) refused && push_err == VE_DISABLED);
  c_push_type : cover property (@(posedge clk) disable iff (!rst_n) refused && push_err == VE_TYPE);
  c_push_prb : cover property (@(posedge clk) disable iff (!rst_n) refused && push_err == VE_PRB);
  c_push_layers : cover property (@(posedge clk) disable iff (!rst_n) refused && push_err == VE_LAYERS);
  c_push_mode : cover property (@(posedge clk) disable iff (!rst_n) refused && push_err == VE_MODE);
  c_push_iter : cover property (@(posedge clk) disable iff (!rst_n) refused && push_err == VE_ITER);
  c_push_window : cover property (@(posedge clk) disable iff (!rst_n) refused && push_err == VE_WINDOW);
  c_push_cmem : cover property (@(posedge clk) disable iff (!rst_n) refused && push_err == VE_CMEM);
  c_push_admit : cover property (@(posedge clk) disable iff (!rst_n) refused && push_err == VE_ADMIT);
  c_push_fbudget : cover property (@(posedge clk) disable iff (!rst_n) refused && push_err == VE_FBUDGET);
  c_push_qfull : cover property (@(posedge clk) disable iff (!rst_n) refused && push_err == VE_QFULL);
  c_push_cq_room : cover property (@(posedge clk) disable iff (!rst_n) refused && push_err == VE_CQ_ROOM);

  // bundle sizes, and a job that starts and ends inside a group
  c_bundle_2 : cover property (@(posedge clk) disable iff (!rst_n) admitted_ul && push_bundle == 2'd0);
  c_bundle_4 : cover property (@(posedge clk) disable iff (!rst_n) admitted_ul && push_bundle == 2'd1);
  c_bundle_8 : cover property (@(posedge clk) disable iff (!rst_n) admitted_ul && push_bundle == 2'd2);
  c_bundle_16 : cover property (@(posedge clk) disable iff (!rst_n) admitted_ul && push_bundle == 2'd3);
  c_job_inside_group : cover property (@(posedge clk) disable iff (!rst_n)
      admitted_ul && (push_prb0 & bundle_mask) != 9'd0 && (push_end & bundle_mask) != 9'd0);

  // antenna masks with one bit set
  c_mask_0 : cover property (@(posedge clk) disable iff (!rst_n) admitted_ul && push_mask == 4'b0001);
  c_mask_1 : cover property (@(posedge clk) disable iff (!rst_n) admitted_ul && push_mask == 4'b0010);
  c_mask_2 : cover property (@(posedge clk) disable iff (!rst_n) admitted_ul && push_mask == 4'b0100);
  c_mask_3 : cover property (@(posedge clk) disable iff (!rst_n) admitted_ul && push_mask == 4'b1000);

  // A carrier more than twice as wide as each of three others, the layout analogue of a 100 MHz
  // tenant beside three of at most 40 MHz.
  function automatic widest(input [1:0] ten, input [TEN*9-1:0] nprb);
    integer o;
    begin
      widest = (TEN == 4);
      for (o = 0; o < TEN; o = o + 1) begin
        if (o != 32'(ten) && {1'b0, nprb[ten*9+:9]} <= {nprb[o*9+:9], 1'b0}) widest = 1'b0;
      end
    end
  endfunction

  c_wide_of_four : cover property (@(posedge clk) disable iff (!rst_n)
      admitted_ul && (&ten_en) && widest(push_tenant, cfg_nprb));

  // completion entries by status
  c_entry_ok : cover property (@(posedge clk) disable iff (!rst_n) head_status(cq_head, ST_OK));
  c_entry_malformed : cover property (@(posedge clk) disable iff (!rst_n) head_status(cq_head, ST_MALFORMED));
  c_entry_deadline : cover property (@(posedge clk) disable iff (!rst_n) head_status(cq_head, ST_DEADLINE));
  c_entry_overflow : cover property (@(posedge clk) disable iff (!rst_n) head_status(cq_head, ST_OVERFLOW));
  c_entry_length : cover property (@(posedge clk) disable iff (!rst_n) head_status(cq_head, ST_LENGTH));
  c_entry_partition : cover property (@(posedge clk) disable iff (!rst_n) head_status(cq_head, ST_PARTITION));
  c_entry_reset : cover property (@(posedge clk) disable iff (!rst_n) head_status(cq_head, ST_RESET));
  c_entry_not_ready : cover property (@(posedge clk) disable iff (!rst_n) head_status(cq_head, ST_NOT_READY));
endmodule

// ADMISSION WINDOW EDGES
// Sampled in the stage that applies the window rule, with the time it compares against. Each
// edge is covered on both sides: the last distance or symbol that passes every field rule, and
// the first that the window refuses.
module mtr_cov_window #(
    parameter SLOT_W = 8,
    parameter SYM_W  = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire              valid,
    input wire              is_ul,
    input wire              is_est,
    input wire [       3:0] code,
    input wire [SLOT_W-1:0] distance,
    input wire [ SYM_W-1:0] sym,
    input wire [ SYM_W-1:0] now_sym
);
  `include "mtr_defs.vh"

  wire passed = valid && code == VE_NONE;
  wire refused = valid && code == VE_WINDOW;

  c_window_ul_now : cover property (@(posedge clk) disable iff (!rst_n)
      passed && is_ul && distance == 0 && sym == now_sym);
  c_window_ul_past : cover property (@(posedge clk) disable iff (!rst_n)
      refused && is_ul && distance == 0 && sym + 1'b1 == now_sym);
  c_window_ul_far : cover property (@(posedge clk) disable iff (!rst_n)
      passed && is_ul && distance == 2);
  c_window_ul_beyond : cover property (@(posedge clk) disable iff (!rst_n)
      refused && is_ul && distance == 3);
  c_window_est_near : cover property (@(posedge clk) disable iff (!rst_n)
      passed && is_est && distance == 1);
  c_window_est_now : cover property (@(posedge clk) disable iff (!rst_n)
      refused && is_est && distance == 0);
  c_window_est_far : cover property (@(posedge clk) disable iff (!rst_n)
      passed && is_est && distance == 2);
  c_window_est_beyond : cover property (@(posedge clk) disable iff (!rst_n)
      refused && is_est && distance == 3);
endmodule

// LLR PACKET STATUS AND BEAT BOUNDARIES
module mtr_cov_io #(
    parameter TEN = 4
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    llr_last,
    input wire [             3:0] llr_status,
    input wire                    vec_acc,
    input wire [             1:0] vec_ten,
    input wire                    vec_aligned,
    input wire                    vec_close,
    input wire                    term_hit,
    input wire [             1:0] term_ten,
    input wire                    term_fill_zero
);
  `include "mtr_defs.vh"

  // A packet holds data once a vector is appended that does not close it.
  reg [TEN-1:0] has_data;
  integer t;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_data <= {TEN{1'b0}};
    end else begin
      for (t = 0; t < TEN; t = t + 1) begin
        if ((vec_acc && vec_close && vec_ten == t[1:0]) || (term_hit && term_ten == t[1:0])) has_data[t] <= 1'b0;
        else if (vec_acc && vec_ten == t[1:0]) has_data[t] <= 1'b1;
      end
    end
  end

  // job status on the TLAST beat, MALFORMED and NOT_READY jobs never open a packet
  c_llr_ok : cover property (@(posedge clk) disable iff (!rst_n) llr_last && llr_status == ST_OK);
  c_llr_deadline : cover property (@(posedge clk) disable iff (!rst_n) llr_last && llr_status == ST_DEADLINE);
  c_llr_overflow : cover property (@(posedge clk) disable iff (!rst_n) llr_last && llr_status == ST_OVERFLOW);
  c_llr_length : cover property (@(posedge clk) disable iff (!rst_n) llr_last && llr_status == ST_LENGTH);
  c_llr_partition : cover property (@(posedge clk) disable iff (!rst_n) llr_last && llr_status == ST_PARTITION);
  c_llr_reset : cover property (@(posedge clk) disable iff (!rst_n) llr_last && llr_status == ST_RESET);

  // packets that end on a beat boundary
  c_ok_aligned : cover property (@(posedge clk) disable iff (!rst_n) vec_aligned);
  c_term_aligned : cover property (@(posedge clk) disable iff (!rst_n) term_hit && term_fill_zero && has_data[term_ten]);
endmodule

// MODULATION AND LAYER COUNT AT THE DEMAPPER
module mtr_cov_demap (
    input wire       clk,
    input wire       rst_n,
    input wire       op_first,
    input wire [1:0] op_mod,
    input wire [4:0] op_layers
);
  `include "mtr_defs.vh"

  wire one = op_first && op_layers == 5'd1;
  wire four = op_first && op_layers == 5'd4;
  wire sixteen = op_first && op_layers == 5'd16;

  c_qpsk_1 : cover property (@(posedge clk) disable iff (!rst_n) one && op_mod == MOD_QPSK);
  c_qam16_1 : cover property (@(posedge clk) disable iff (!rst_n) one && op_mod == MOD_QAM16);
  c_qam64_1 : cover property (@(posedge clk) disable iff (!rst_n) one && op_mod == MOD_QAM64);
  c_qam256_1 : cover property (@(posedge clk) disable iff (!rst_n) one && op_mod == MOD_QAM256);
  c_qpsk_4 : cover property (@(posedge clk) disable iff (!rst_n) four && op_mod == MOD_QPSK);
  c_qam16_4 : cover property (@(posedge clk) disable iff (!rst_n) four && op_mod == MOD_QAM16);
  c_qam64_4 : cover property (@(posedge clk) disable iff (!rst_n) four && op_mod == MOD_QAM64);
  c_qam256_4 : cover property (@(posedge clk) disable iff (!rst_n) four && op_mod == MOD_QAM256);
  c_qpsk_16 : cover property (@(posedge clk) disable iff (!rst_n) sixteen && op_mod == MOD_QPSK);
  c_qam16_16 : cover property (@(posedge clk) disable iff (!rst_n) sixteen && op_mod == MOD_QAM16);
  c_qam64_16 : cover property (@(posedge clk) disable iff (!rst_n) sixteen && op_mod == MOD_QAM64);
  c_qam256_16 : cover property (@(posedge clk) disable iff (!rst_n) sixteen && op_mod == MOD_QAM256);
endmodule

// FLOORED AND UNFLOORED GROUPS
module mtr_cov_ldl (
    input wire clk,
    input wire rst_n,
    input wire group_last,
    input wire group_floor
);
  c_group_floored : cover property (@(posedge clk) disable iff (!rst_n) group_last && group_floor);
  c_group_unfloored : cover property (@(posedge clk) disable iff (!rst_n) group_last && !group_floor);
endmodule

// RECORD READS AND SATURATION
// A record crosses a sub-bank when its words run past the last sub-bank into the next row, so
// its reads use two rows. A sample saturates when the narrow output of an active layer of an
// UL op is clipped to the rails.
module mtr_cov_apply #(
    parameter SHIFT_W = 6,
    parameter AW = 8,
    parameter SUB_W = 3,
    parameter REC_WORDS = 4,
    parameter LAY = 4
) (
    input wire               clk,
    input wire               rst_n,
    input wire               header,
    input wire [SHIFT_W-1:0] shift,
    input wire               pf_accept,
    input wire [     AW-1:0] pf_addr,
    input wire               done,
    input wire               ul_s8,
    input wire [        4:0] layers_s8
);
  reg crossing;  // the record being read crosses a sub-bank
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) crossing <= 1'b0;
    else if (pf_accept) crossing <= (32'(pf_addr[SUB_W-1:0]) + REC_WORDS) > (1 << SUB_W);
  end

  // The clip flags are read from the output stage of the unit this checker is bound into.
  wire [2*LAY-1:0] clipped;
  genvar layer;
  generate
    for (layer = 0; layer < LAY; layer = layer + 1) begin : g_clip
      assign clipped[2*layer] = (layer < layers_s8) &&
          (u_out.g_narrow[layer].g_part[0].over_s8 || u_out.g_narrow[layer].g_part[0].under_s8);
      assign clipped[2*layer+1] = (layer < layers_s8) &&
          (u_out.g_narrow[layer].g_part[1].over_s8 || u_out.g_narrow[layer].g_part[1].under_s8);
    end
  endgenerate

  c_record_straddle : cover property (@(posedge clk) disable iff (!rst_n) done && crossing);
  c_shift_zero : cover property (@(posedge clk) disable iff (!rst_n) header && shift == {SHIFT_W{1'b0}});
  c_ant_rail : cover property (@(posedge clk) disable iff (!rst_n) ul_s8 && clipped != 0);
endmodule

// SHORT BATCHES
// A reserved batch with fewer vectors than the array time it holds, SPAN as in the scheduler's
// batch cost.
module mtr_cov_batch #(
    parameter SPAN = 14
) (
    input wire       clk,
    input wire       rst_n,
    input wire       chosen,
    input wire [2:0] prbs
);
  c_short_batch : cover property (@(posedge clk) disable iff (!rst_n) chosen && 12 * prbs < SPAN);
endmodule

// CONFIGURATION COMMIT DURING A FILTER BUILD
// A tenant's shadow configuration commits at a slot strobe while its EST job is past its first
// cycle in mtr_gram. The signals are read from the units of the top this checker is bound into.
module mtr_cov_commit #(
    parameter TEN = 4
) (
    input wire clk,
    input wire rst_n
);
  wire [TEN-1:0] mid_build;
  genvar ten;
  generate
    for (ten = 0; ten < TEN; ten = ten + 1) begin : g_ten
      assign mid_build[ten] = u_csr.g_page[ten].u_page.slot_stb && u_csr.g_page[ten].u_page.commit_req &&
          u_gram.sch_gr_est_act[ten] && !u_gram.job_start[ten];
    end
  endgenerate

  c_commit_mid_build : cover property (@(posedge clk) disable iff (!rst_n) mid_build != 0);
endmodule

bind mtr_sched mtr_cov_sched #(
    .TEN(TEN)
) u_cov_sched (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_desc  (csr_sch_push_desc),
    .push_tenant(2'(csr_sch_push_tenant)),
    .push_done  (sch_csr_push_done),
    .push_err   (sch_csr_push_err),
    .cfg_bundle (csr_cfg_bundle),
    .cfg_nprb   (csr_cfg_nprb),
    .ten_en     (csr_ten_en),
    .cq_head    (sch_csr_cq_head)
);

bind mtr_io mtr_cov_io #(
    .TEN(TEN)
) u_cov_io (
    .clk           (clk),
    .rst_n         (rst_n),
    .llr_last      (llr_m_tvalid && llr_m_tready && llr_m_tlast),
    .llr_status    (llr_m_tuser),
    .vec_acc       (u_out.u_pack.vec_acc),
    .vec_ten       (2'(u_out.u_pack.vec_ten)),
    .vec_aligned   (u_out.u_pack.vec_aligned),
    .vec_close     (u_out.u_pack.vec_close),
    .term_hit      (u_out.u_pack.term_hit),
    .term_ten      (2'(u_out.u_pack.term_ten)),
    .term_fill_zero(u_out.u_pack.fill[u_out.u_pack.term_ten] == 0)
);

bind mtr_demap mtr_cov_demap u_cov_demap (
    .clk      (clk),
    .rst_n    (rst_n),
    .op_first (ap_dm_valid && ap_dm_meta[OPM_FIRST_BIT]),
    .op_mod   (ap_dm_meta[OPM_MOD_LSB+:2]),
    .op_layers(ap_dm_meta[OPM_LAY_LSB+:5])
);

bind mtr_ldl mtr_cov_ldl u_cov_ldl (
    .clk        (clk),
    .rst_n      (rst_n),
    .group_last (ldl_flt_valid && flt_ldl_ready && ldl_flt_last),
    .group_floor(ldl_flt_floor)
);

bind mtr_apply mtr_cov_apply #(
    .SHIFT_W  (SHIFT_W),
    .AW       (CMEM_AW),
    .SUB_W    (CMEM_SUB_W),
    .REC_WORDS(REC_WORDS),
    .LAY      (LAY)
) u_cov_apply (
    .clk      (clk),
    .rst_n    (rst_n),
    .header   (word_valid && word_index == 0),
    .shift    (cm_ap_rd_data[HD_SHIFT_LSB+:SHIFT_W]),
    .pf_accept(sch_ap_pf_valid && ap_sch_pf_ready),
    .pf_addr  (sch_ap_pf_addr),
    .done     (ap_sch_pf_done),
    .ul_s8    (op_valid[8] && (op_mode[8] == AP_MODE_UL)),
    .layers_s8(u_out.layers_s8)
);

bind mtr_sched_admit mtr_cov_window #(
    .SLOT_W(SLOT_W),
    .SYM_W (SYM_W)
) u_cov_window (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (s1_valid),
    .is_ul   (is_ul),
    .is_est  (is_est),
    .code    (4'(s1_code)),
    .distance(slot_dist),
    .sym     (d_sym),
    .now_sym (s1_cur_sym)
);

bind mtr_sched_ten mtr_cov_batch #(
    .SPAN(((REC_WORDS + TREC_WORDS + 8) > (LAY / 2 + 12)) ? (REC_WORDS + TREC_WORDS + 8) : (LAY / 2 + 12))
) u_cov_batch (
    .clk   (clk),
    .rst_n (rst_n),
    .chosen(choose_gnt && choose_rsv && !cand_dl),
    .prbs  (3'(cand_n))
);

bind mtr_top mtr_cov_commit #(
    .TEN(TEN)
) u_cov_commit (
    .clk  (clk),
    .rst_n(rst_n)
);
