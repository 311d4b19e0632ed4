// Sixteen-entry error log that takes several events in one cycle.

module mtr_csr_log #(
    parameter NSRC = 6
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [    NSRC-1:0] ev_valid,
    input  wire [NSRC*31-1:0]  ev_entry,  // {info[14:0], tag, src, code} per source
    input  wire                pop,
    output wire [        31:0] head,
    output wire [         4:0] count,
    output wire                lost,
    output wire                logged
);

  localparam DEPTH = 16;
  localparam PTR_W = 4;
  localparam CNT_W = 5;
  localparam POS_W = 4;

  reg  [      30:0] log_mem   [0:DEPTH-1];
  reg  [ PTR_W-1:0] log_wr_ptr;
  reg  [ PTR_W-1:0] log_rd_ptr;
  reg  [ CNT_W-1:0] log_count;
  reg               log_lost;

  reg  [NSRC*POS_W-1:0] log_pos;
  reg  [     POS_W-1:0] log_rank;
  reg  [     CNT_W-1:0] log_accept;
  wire [     CNT_W-1:0] log_free;
  wire                  log_pop;
  integer               s;

  assign log_free = DEPTH[CNT_W-1:0] - log_count;
  assign log_pop  = pop && (log_count != {CNT_W{1'b0}});
  assign head     = (log_count != {CNT_W{1'b0}}) ? {1'b1, log_mem[log_rd_ptr]} : 32'd0;
  assign count    = log_count;
  assign lost     = log_lost;
  assign logged   = |ev_valid;

  // SLOT OF EACH EVENT, in source order
  always @(*) begin
    log_rank = {POS_W{1'b0}};
    log_pos  = {NSRC * POS_W{1'b0}};
    for (s = 0; s < NSRC; s = s + 1) begin
      log_pos[s*POS_W+:POS_W] = log_rank;
      if (ev_valid[s]) begin
        log_rank = log_rank + 1'b1;
      end
    end
    if ({1'b0, log_rank} > log_free) begin
      log_accept = log_free;
    end else begin
      log_accept = {1'b0, log_rank};
    end
  end

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_wr_ptr <= {PTR_W{1'b0}};
      log_rd_ptr <= {PTR_W{1'b0}};
      log_count  <= {CNT_W{1'b0}};
      log_lost   <= 1'b0;
    end else begin
      log_wr_ptr <= log_wr_ptr + log_accept[PTR_W-1:0];
      if (log_pop) begin
        log_rd_ptr <= log_rd_ptr + 1'b1;
      end
      log_count <= log_count + log_accept - {{(CNT_W - 1) {1'b0}}, log_pop};
      if (pop) begin
        log_lost <= 1'b0;
      end
      if ({1'b0, log_rank} > log_free) begin
        log_lost <= 1'b1;
      end
    end
  end

  // STORAGE
  always @(posedge clk) begin
    for (s = 0; s < NSRC; s = s + 1) begin
      if (ev_valid[s] && ({1'b0, log_pos[s*POS_W+:POS_W]} < log_free)) begin
        log_mem[log_wr_ptr+log_pos[s*POS_W+:POS_W]] <= ev_entry[s*31+:31];
      end
    end
  end

endmodule
