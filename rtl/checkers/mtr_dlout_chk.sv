// Bound assertions of the fixed mtr_dlout latency and its register read port.

module mtr_dlout_chk #(
    parameter OPM_W = 19,
    parameter OPM_TEN_LSB = 0,
    parameter OPM_JID_LSB = 2,
    parameter OPM_FIRST_BIT = 13,
    parameter TEN = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             ap_dl_valid,
    input wire [OPM_W-1:0] ap_dl_meta,
    input wire             ap_dl_job_start,
    input wire [  TEN-1:0] csr_ten_rst,
    input wire [  TEN-1:0] csr_ten_in_rst,
    input wire             dlo_io_valid,
    input wire [OPM_W-1:0] dlo_io_meta,
    input wire             csr_dlo_rd_valid,
    input wire [  TEN-1:0] csr_cfg_dl_gain_pending,
    input wire [  TEN-1:0] dlo_csr_gain_take
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // THREE CYCLES, NO STALL
  a_vector_leaves :
  assert property (ap_dl_valid |-> ##3 dlo_io_valid && dlo_io_meta == $past(ap_dl_meta, 3));
  a_no_vector_from_nowhere :
  assert property (!ap_dl_valid |-> ##3 !dlo_io_valid);

  // BATCHES ARRIVE WHOLE
  // The gains are held from the first vector of a batch, so every other vector must belong to
  // the same tenant and job.
  reg batch_open;
  reg [5:0] batch_owner;  // {jid, tenant}

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_open  <= 1'b0;
      batch_owner <= 6'd0;
    end else if (ap_dl_valid && ap_dl_meta[OPM_FIRST_BIT]) begin
      batch_open  <= 1'b1;
      batch_owner <= {ap_dl_meta[OPM_JID_LSB+:4], ap_dl_meta[OPM_TEN_LSB+:2]};
    end
  end

  a_batch_whole :
  assert property (ap_dl_valid && !ap_dl_meta[OPM_FIRST_BIT] |->
      batch_open && batch_owner == {ap_dl_meta[OPM_JID_LSB+:4], ap_dl_meta[OPM_TEN_LSB+:2]});

  // GAIN COPY
  // A take answers a pending copy at the first vector of a batch, one tenant at a time, and the
  // page has cleared the copy before the tenant can take again.
  a_take_needs_pending :
  assert property (##1 (dlo_csr_gain_take & ~$past(csr_cfg_dl_gain_pending)) == '0);
  a_take_at_first_vector :
  assert property (|dlo_csr_gain_take |-> $past(ap_dl_valid && ap_dl_meta[OPM_FIRST_BIT]));
  a_take_one_tenant :
  assert property ($onehot0(dlo_csr_gain_take));
  a_take_once :
  assert property (##1 (dlo_csr_gain_take & $past(dlo_csr_gain_take)) == '0);

  // JOB START
  // Every DL vector that does not start a job belongs to the job of its tenant's previous DL
  // vector. A vector that starts a job takes a pending copy unless its tenant is in soft reset
  // or took one in the cycle before.
  reg [TEN-1:0] seen;
  reg [TEN*4-1:0] last_jid;
  wire [1:0] in_tenant = ap_dl_meta[OPM_TEN_LSB+:2];
  wire [3:0] in_jid = ap_dl_meta[OPM_JID_LSB+:4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen     <= '0;
      last_jid <= '0;
    end else if (ap_dl_valid) begin
      seen[in_tenant]          <= 1'b1;
      last_jid[in_tenant*4+:4] <= in_jid;
    end
  end

  a_job_continues :
  assert property (ap_dl_valid && !ap_dl_job_start |->
      seen[in_tenant] && last_jid[in_tenant*4+:4] == in_jid);
  a_take_at_job_start :
  assert property (|dlo_csr_gain_take |-> $past(ap_dl_valid && ap_dl_job_start));
  a_job_start_takes :
  assert property (ap_dl_valid && ap_dl_job_start && csr_cfg_dl_gain_pending[in_tenant] &&
      !csr_ten_rst[in_tenant] && !csr_ten_in_rst[in_tenant] && !dlo_csr_gain_take[in_tenant] |=>
      dlo_csr_gain_take[$past(
      in_tenant
  )]);

  // READ PORT, one APB access at a time
  a_read_one_cycle :
  assert property (csr_dlo_rd_valid |=> !csr_dlo_rd_valid);

endmodule

bind mtr_dlout mtr_dlout_chk #(
    .OPM_W(OPM_W),
    .OPM_TEN_LSB(OPM_TEN_LSB),
    .OPM_JID_LSB(OPM_JID_LSB),
    .OPM_FIRST_BIT(OPM_FIRST_BIT),
    .TEN(TEN)
) u_mtr_dlout_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ap_dl_valid            (ap_dl_valid),
    .ap_dl_meta             (ap_dl_meta),
    .ap_dl_job_start        (ap_dl_job_start),
    .csr_ten_rst            (csr_ten_rst),
    .csr_ten_in_rst         (csr_ten_in_rst),
    .dlo_io_valid           (dlo_io_valid),
    .dlo_io_meta            (dlo_io_meta),
    .csr_dlo_rd_valid       (csr_dlo_rd_valid),
    .csr_cfg_dl_gain_pending(csr_cfg_dl_gain_pending),
    .dlo_csr_gain_take      (dlo_csr_gain_take)
);
