// Per-tenant receive matching and ingress rings in one shared 1R1W SRAM.

module mtr_io_ingress #(
    parameter ANT   = 64,
    parameter LAY   = 16,
    parameter TEN   = 4,
    parameter VEC_W = 2048,
    parameter DEPTH = 2048
) (
    clk,
    rst_n,
    ten_en,
    ten_idle,
    ten_rst,
    part_base,
    part_size,
    beat_valid,
    beat_tenant,
    beat_slot,
    beat_sym,
    beat_sos,
    beat_last,
    beat_data,
    rx_act,
    rx_slot,
    rx_sym,
    rx_nvec,
    rx_jid,
    next_act,
    next_slot,
    next_sym,
    next_nvec,
    next_jid,
    rx_done,
    rx_status,
    avail,
    rd_valid,
    rd_tenant,
    skip_valid,
    skip_tenant,
    skip_cnt,
    rd_vec,
    drop,
    drop_code
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = $clog2(DEPTH);
  localparam CW = AW + 1;
  localparam PW = AW + 2;
  localparam NVEC_W = 12;

  localparam [1:0] DROP_NO_JOB = 2'd0;
  localparam [1:0] DROP_SIDEBAND = 2'd1;
  localparam [1:0] DROP_NO_SOS = 2'd2;

  input wire clk;
  input wire rst_n;

  // TENANT CONTROL
  input wire [TEN-1:0] ten_en;
  input wire [TEN-1:0] ten_idle;  // neither enabled nor live
  input wire [TEN-1:0] ten_rst;
  input wire [TEN*CW-1:0] part_base;
  input wire [TEN*CW-1:0] part_size;

  // BEAT, ALREADY REGISTERED AND LOCKSTEP CHECKED
  input wire beat_valid;
  input wire [1:0] beat_tenant;
  input wire [7:0] beat_slot;
  input wire [3:0] beat_sym;
  input wire beat_sos;
  input wire beat_last;
  input wire [VEC_W-1:0] beat_data;

  // RECEIVING JOB
  input wire [TEN-1:0] rx_act;
  input wire [TEN*8-1:0] rx_slot;
  input wire [TEN*4-1:0] rx_sym;
  input wire [TEN*12-1:0] rx_nvec;
  input wire [TEN*4-1:0] rx_jid;
  input wire [TEN-1:0] next_act;
  input wire [TEN*8-1:0] next_slot;
  input wire [TEN*4-1:0] next_sym;
  input wire [TEN*12-1:0] next_nvec;
  input wire [TEN*4-1:0] next_jid;
  output reg [TEN-1:0] rx_done;
  output reg [TEN*4-1:0] rx_status;
  output wire [TEN*CW-1:0] avail;

  // POP AND SKIP
  input wire rd_valid;
  input wire [1:0] rd_tenant;
  input wire skip_valid;
  input wire [1:0] skip_tenant;
  input wire [CW-1:0] skip_cnt;
  output wire [VEC_W-1:0] rd_vec;

  // COUNTED DROPS
  output reg [TEN-1:0] drop;
  output reg [1:0] drop_code;

  // RING STATE
  reg  [CW-1:0] wr_ptr     [0:TEN-1];
  reg  [CW-1:0] rd_ptr     [0:TEN-1];
  reg  [CW-1:0] occupancy  [0:TEN-1];

  // RECEIVE STATE
  reg  [ TEN-1:0] act_q;
  reg  [     3:0] jid_q      [0:TEN-1];
  reg  [     7:0] slot_q     [0:TEN-1];
  reg  [     3:0] sym_q      [0:TEN-1];
  reg  [NVEC_W-1:0] count    [0:TEN-1];
  reg  [ TEN-1:0] ended;
  reg  [ TEN-1:0] discard;
  reg  [     7:0] discard_slot[0:TEN-1];
  reg  [     3:0] discard_sym[0:TEN-1];

  // SRAM PORTS
  wire          ram_we;
  reg  [AW-1:0] ram_waddr;
  wire [VEC_W-1:0] ram_rdata;
  reg  [AW-1:0] ram_raddr;

  // ring pointer plus k, wrapped into [base, base + size)
  function [CW-1:0] ring_add;
    input [CW-1:0] ptr;
    input [CW-1:0] k;
    input [CW-1:0] base;
    input [CW-1:0] size;
    reg [PW-1:0] sum;
    reg [PW-1:0] limit;
    begin
      sum   = {1'b0, ptr} + {1'b0, k};
      limit = {1'b0, base} + {1'b0, size};
      if (sum >= limit) begin
        ring_add = sum[CW-1:0] - size;
      end else begin
        ring_add = sum[CW-1:0];
      end
    end
  endfunction

  // RECEIVING JOB OF THE CYCLE
  // The scheduler moves the next job up only in the cycle after the receive report, or after the
  // cycle in which a cut-short job is counted. Matching the next job in those cycles lets a symbol
  // follow the previous one without an idle cycle.
  reg [TEN-1:0] job_act;
  reg [7:0] job_slot[0:TEN-1];
  reg [3:0] job_sym[0:TEN-1];
  reg [NVEC_W-1:0] job_nvec[0:TEN-1];
  reg [3:0] job_jid[0:TEN-1];

  integer t;

  always @(*) begin
    for (t = 0; t < TEN; t = t + 1) begin
      if (rx_done[t] || !rx_act[t]) begin
        job_act[t]  = next_act[t];
        job_slot[t] = next_slot[8*t+:8];
        job_sym[t]  = next_sym[4*t+:4];
        job_nvec[t] = next_nvec[NVEC_W*t+:NVEC_W];
        job_jid[t]  = next_jid[4*t+:4];
      end else begin
        job_act[t]  = rx_act[t];
        job_slot[t] = rx_slot[8*t+:8];
        job_sym[t]  = rx_sym[4*t+:4];
        job_nvec[t] = rx_nvec[NVEC_W*t+:NVEC_W];
        job_jid[t]  = rx_jid[4*t+:4];
      end
    end
  end

  // MATCHING
  reg [TEN-1:0] new_job;
  reg [TEN-1:0] job_lost;
  reg [TEN-1:0] in_discard;
  reg [TEN-1:0] write_ten;
  reg [TEN-1:0] end_ten;
  reg [TEN-1:0] drop_ten;
  reg [TEN-1:0] discard_set;
  reg [TEN-1:0] discard_clr;
  reg [    3:0] end_status;
  reg [    1:0] code;

  always @(*) begin
    new_job     = {TEN{1'b0}};
    job_lost    = {TEN{1'b0}};
    in_discard  = {TEN{1'b0}};
    write_ten   = {TEN{1'b0}};
    end_ten     = {TEN{1'b0}};
    drop_ten    = {TEN{1'b0}};
    discard_set = {TEN{1'b0}};
    discard_clr = {TEN{1'b0}};
    end_status  = ST_OK;
    code        = DROP_NO_JOB;
    for (t = 0; t < TEN; t = t + 1) begin
      new_job[t] = job_act[t] && (!act_q[t] || (job_jid[t] != jid_q[t]));
      job_lost[t] = act_q[t] && (!job_act[t] || new_job[t]) && (count[t] != {NVEC_W{1'b0}}) &&
          !ended[t];
      in_discard[t] = discard[t] || job_lost[t];
    end

    for (t = 0; t < TEN; t = t + 1) begin
      if (beat_valid && (beat_tenant == t[1:0]) && !ten_rst[t]) begin
        if (in_discard[t] && (beat_slot == (discard[t] ? discard_slot[t] : slot_q[t])) &&
            (beat_sym == (discard[t] ? discard_sym[t] : sym_q[t]))) begin
          discard_clr[t] = beat_last;
        end else begin
          discard_clr[t] = 1'b1;
          if (!ten_en[t] || !job_act[t] || (ended[t] && !new_job[t])) begin
            drop_ten[t] = 1'b1;
            code        = DROP_NO_JOB;
          end else if ((beat_slot != job_slot[t]) || (beat_sym != job_sym[t])) begin
            drop_ten[t] = 1'b1;
            code        = DROP_SIDEBAND;
          end else if (((count[t] == {NVEC_W{1'b0}}) || new_job[t]) && !beat_sos) begin
            drop_ten[t] = 1'b1;
            code        = DROP_NO_SOS;
          end else if (occupancy[t] == part_size[CW*t+:CW]) begin
            end_ten[t]     = 1'b1;
            end_status     = ST_OVERFLOW;
            discard_set[t] = !beat_last;
          end else if (beat_last != ((new_job[t] ? {NVEC_W{1'b0}} : count[t]) + 1'b1 ==
                                     job_nvec[t])) begin
            end_ten[t]     = 1'b1;
            end_status     = ST_LENGTH;
            discard_set[t] = !beat_last;
          end else begin
            write_ten[t] = 1'b1;
            end_ten[t]   = beat_last;
            end_status   = ST_OK;
          end
        end
      end
    end
  end

  // RECEIVE STATE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q     <= {TEN{1'b0}};
      ended     <= {TEN{1'b0}};
      discard   <= {TEN{1'b0}};
      rx_done   <= {TEN{1'b0}};
      rx_status <= {TEN * 4{1'b0}};
      drop      <= {TEN{1'b0}};
      drop_code <= DROP_NO_JOB;
      for (t = 0; t < TEN; t = t + 1) begin
        jid_q[t]        <= 4'd0;
        slot_q[t]       <= 8'd0;
        sym_q[t]        <= 4'd0;
        count[t]        <= {NVEC_W{1'b0}};
        discard_slot[t] <= 8'd0;
        discard_sym[t]  <= 4'd0;
      end
    end else begin
      drop      <= drop_ten;
      drop_code <= code;
      rx_done   <= end_ten;
      for (t = 0; t < TEN; t = t + 1) begin
        jid_q[t]  <= job_jid[t];
        slot_q[t] <= job_slot[t];
        sym_q[t]  <= job_sym[t];
        if (end_ten[t]) begin
          rx_status[4*t+:4] <= end_status;
        end
        if (ten_rst[t]) begin
          act_q[t]   <= 1'b0;
          ended[t]   <= 1'b0;
          discard[t] <= 1'b0;
          count[t]   <= {NVEC_W{1'b0}};
        end else begin
          act_q[t] <= job_act[t];

          // count and end of the receive
          if (write_ten[t]) begin
            count[t] <= (new_job[t] ? {NVEC_W{1'b0}} : count[t]) + 1'b1;
          end else if (new_job[t]) begin
            count[t] <= {NVEC_W{1'b0}};
          end
          if (end_ten[t]) begin
            ended[t] <= 1'b1;
          end else if (new_job[t]) begin
            ended[t] <= 1'b0;
          end

          // discard of the rest of a job
          if (discard_set[t]) begin
            discard[t]      <= 1'b1;
            discard_slot[t] <= beat_slot;
            discard_sym[t]  <= beat_sym;
          end else if (discard_clr[t]) begin
            discard[t] <= 1'b0;
          end else if (job_lost[t] && !discard[t]) begin
            discard[t]      <= 1'b1;
            discard_slot[t] <= slot_q[t];
            discard_sym[t]  <= sym_q[t];
          end
        end
      end
    end
  end

  // RING POINTERS AND OCCUPANCY
  reg [CW-1:0] read_step[0:TEN-1];

  always @(*) begin
    for (t = 0; t < TEN; t = t + 1) begin
      read_step[t] = {CW{1'b0}};
      if (skip_valid && (skip_tenant == t[1:0])) begin
        read_step[t] = skip_cnt;
      end
      if (rd_valid && (rd_tenant == t[1:0])) begin
        read_step[t] = read_step[t] + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < TEN; t = t + 1) begin
        wr_ptr[t]    <= {CW{1'b0}};
        rd_ptr[t]    <= {CW{1'b0}};
        occupancy[t] <= {CW{1'b0}};
      end
    end else begin
      for (t = 0; t < TEN; t = t + 1) begin
        if (ten_rst[t] || ten_idle[t]) begin
          wr_ptr[t]    <= part_base[CW*t+:CW];
          rd_ptr[t]    <= part_base[CW*t+:CW];
          occupancy[t] <= {CW{1'b0}};
        end else begin
          if (write_ten[t]) begin
            wr_ptr[t] <= ring_add(wr_ptr[t], {{(CW - 1) {1'b0}}, 1'b1}, part_base[CW*t+:CW],
                                  part_size[CW*t+:CW]);
          end
          rd_ptr[t] <= ring_add(rd_ptr[t], read_step[t], part_base[CW*t+:CW],
                                part_size[CW*t+:CW]);
          occupancy[t] <= occupancy[t] + {{(CW - 1) {1'b0}}, write_ten[t]} - read_step[t];
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_avail
      assign avail[CW*g+:CW] = occupancy[g];
    end
  endgenerate

  // RING SRAM
  assign ram_we = |write_ten;

  always @(*) begin
    ram_waddr = {AW{1'b0}};
    ram_raddr = {AW{1'b0}};
    for (t = 0; t < TEN; t = t + 1) begin
      if (beat_tenant == t[1:0]) begin
        ram_waddr = wr_ptr[t][AW-1:0];
      end
      if (rd_tenant == t[1:0]) begin
        ram_raddr = rd_ptr[t][AW-1:0];
      end
    end
  end

  // RING ACCESS STAGE
  // Both the write and the read are made one cycle after the beat or the pop, from registers, to
  // keep the scheduler's receive and pop ports off the ring address pins. A pop can only name an
  // entry counted in the occupancy, which was written at least one cycle earlier, so the two
  // ports never meet on one entry and the read needs no forwarding.
  reg              ram_we_s1;
  reg [    AW-1:0] ram_waddr_s1;
  reg [ VEC_W-1:0] ram_wdata_s1;
  reg              ram_re_s1;
  reg [    AW-1:0] ram_raddr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_we_s1    <= 1'b0;
      ram_waddr_s1 <= {AW{1'b0}};
      ram_re_s1    <= 1'b0;
      ram_raddr_s1 <= {AW{1'b0}};
    end else begin
      ram_we_s1    <= ram_we;
      ram_waddr_s1 <= ram_waddr;
      ram_re_s1    <= rd_valid;
      ram_raddr_s1 <= ram_raddr;
    end
  end

  // datapath register, no reset
  always @(posedge clk) begin
    if (ram_we) begin
      ram_wdata_s1 <= beat_data;
    end
  end

  mtr_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(VEC_W)
  ) u_ring (
      .clk  (clk),
      .we   (ram_we_s1),
      .waddr(ram_waddr_s1),
      .wdata(ram_wdata_s1),
      .re   (ram_re_s1),
      .raddr(ram_raddr_s1),
      .rdata(ram_rdata)
  );

  // READ DATA, TWO CYCLES AFTER THE POP
  assign rd_vec = ram_rdata;

endmodule
