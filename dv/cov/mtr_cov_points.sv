// Cover points of the test plan, bound into the units that see them.

// PUSH CODES, WINDOW EDGES, BUNDLES, MASKS AND COMPLETION ENTRIES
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
    input wire [   7:0] time_slot,
    input wire [   3:0] time_sym,
    input wire [TEN*32-1:0] cq_head
);
  `include "mtr_defs.vh"

  wire [1:0] push_type = push_desc[D0_TYPE_LSB+:2];
  wire [7:0] push_slot = push_desc[D0_SLOT_LSB+:8];
  wire [3:0] push_sym = push_desc[D0_SYM_LSB+:4];
  wire [8:0] push_prb0 = push_desc[32+D1_PRB0_LSB+:9];
  wire [8:0] push_nprb = push_desc[32+D1_NPRB_LSB+:9];
  wire [3:0] push_mask = push_desc[64+D2_MASK_LSB+:4];
  wire [7:0] push_distance = push_slot - time_slot;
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

  // admission window edges
  c_window_ul_now : cover property (@(posedge clk) disable iff (!rst_n)
      admitted_ul && push_distance == 8'd0 && push_sym == time_sym);
  c_window_ul_far : cover property (@(posedge clk) disable iff (!rst_n)
      admitted_ul && push_distance == 8'd2);
  c_window_est_near : cover property (@(posedge clk) disable iff (!rst_n)
      admitted && push_type == JOB_EST && push_distance == 8'd1);
  c_window_est_far : cover property (@(posedge clk) disable iff (!rst_n)
      admitted && push_type == JOB_EST && push_distance == 8'd2);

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

// LLR PACKET STATUS, BEAT BOUNDARIES AND FULL-SCALE SAMPLES
module mtr_cov_io #(
    parameter TEN = 4,
    parameter SAMPLES = 128
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    llr_last,
    input wire [             3:0] llr_status,
    input wire [SAMPLES*16-1:0]   ant_data,
    input wire                    ant_accept,
    input wire                    vec_acc,
    input wire [             1:0] vec_ten,
    input wire                    vec_aligned,
    input wire                    vec_close,
    input wire                    term_hit,
    input wire [             1:0] term_ten,
    input wire                    term_fill_zero
);
  `include "mtr_defs.vh"

  function automatic rail(input [SAMPLES*16-1:0] data);
    integer k;
    begin
      rail = 1'b0;
      for (k = 0; k < SAMPLES; k = k + 1) begin
        if (data[k*16+:16] == 16'h8000 || data[k*16+:16] == 16'h7FFF) rail = 1'b1;
      end
    end
  endfunction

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

  c_ant_rail : cover property (@(posedge clk) disable iff (!rst_n) ant_accept && rail(ant_data));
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

// RECORD READS
// CMEM_W = 64 LAY is never a multiple of the 24-bit coefficient, so every record that is read
// has a coefficient across two words.
module mtr_cov_apply #(
    parameter SHIFT_W = 6
) (
    input wire               clk,
    input wire               rst_n,
    input wire               header,
    input wire [SHIFT_W-1:0] shift,
    input wire               done
);
  c_record_straddle : cover property (@(posedge clk) disable iff (!rst_n) done);
  c_shift_zero : cover property (@(posedge clk) disable iff (!rst_n) header && shift == {SHIFT_W{1'b0}});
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
    .time_slot  (u_jobs.time_slot),
    .time_sym   (u_jobs.time_sym),
    .cq_head    (sch_csr_cq_head)
);

bind mtr_io mtr_cov_io #(
    .TEN    (TEN),
    .SAMPLES(LANES * LANE_W / 16)
) u_cov_io (
    .clk           (clk),
    .rst_n         (rst_n),
    .llr_last      (llr_m_tvalid && llr_m_tready && llr_m_tlast),
    .llr_status    (llr_m_tuser),
    .ant_data      (ul_ant_s_tdata),
    .ant_accept    ((&ul_ant_s_tvalid) && (&ul_ant_s_tready)),
    .vec_acc       (u_pack.vec_acc),
    .vec_ten       (2'(u_pack.vec_ten)),
    .vec_aligned   (u_pack.vec_aligned),
    .vec_close     (u_pack.vec_close),
    .term_hit      (u_pack.term_hit),
    .term_ten      (2'(u_pack.term_ten)),
    .term_fill_zero(u_pack.fill[u_pack.term_ten] == 0)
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
    .SHIFT_W(SHIFT_W)
) u_cov_apply (
    .clk   (clk),
    .rst_n (rst_n),
    .header(word_valid && word_index == 0),
    .shift (cm_ap_rd_data[HD_SHIFT_LSB+:SHIFT_W]),
    .done  (ap_sch_pf_done)
);
