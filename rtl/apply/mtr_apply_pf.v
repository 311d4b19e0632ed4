// Prefetch of a record, and of the side slot of an ADMM record, with the header to the demapper.

module mtr_apply_pf #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    sch_ap_pf_valid,
    sch_ap_pf_tenant,
    sch_ap_pf_job_start,
    sch_ap_pf_ul,
    sch_ap_pf_addr,
    sch_ap_pf_aslot,
    sch_ap_pf_drop,
    ap_sch_pf_ready,
    ap_sch_pf_tready,
    ap_sch_pf_done,
    ap_sch_pf_fault,
    ap_sch_pf_kind,
    ap_cm_rd_valid,
    ap_cm_rd_tenant,
    ap_cm_rd_addr,
    cm_ap_rd_valid,
    cm_ap_rd_data,
    cm_ap_rd_fault,
    ap_dm_hdr_valid,
    ap_dm_hdr,
    ap_dm_hdr_tenant,
    ap_dm_hdr_aslot,
    ap_dm_hdr_job_start,
    ap_dm_hdr_ul,
    full_swap,
    tile_swap,
    word_valid,
    word_index,
    shadow_full,
    shadow_job_start,
    tile_loaded,
    tile_oldest,
    tile_load_set
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ALL_WORDS = REC_WORDS + TREC_WORDS;
  localparam WORD_W = $clog2(ALL_WORDS);
  localparam KIND_W = 2;
  localparam [WORD_W-1:0] LAST_WORD = REC_WORDS[WORD_W-1:0] - 1'b1;
  localparam [WORD_W-1:0] LAST_SIDE = TREC_WORDS[WORD_W-1:0] - 1'b1;
  localparam [WORD_W-1:0] LAST_ALL = ALL_WORDS[WORD_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;

  // SCHEDULER
  input wire sch_ap_pf_valid;
  input wire [TEN_W-1:0] sch_ap_pf_tenant;
  input wire sch_ap_pf_job_start;
  input wire sch_ap_pf_ul;
  input wire [CMEM_AW-1:0] sch_ap_pf_addr;
  input wire sch_ap_pf_aslot;
  input wire sch_ap_pf_drop;
  output wire ap_sch_pf_ready;
  output wire ap_sch_pf_tready;
  output reg ap_sch_pf_done;
  output reg ap_sch_pf_fault;
  output reg [KIND_W-1:0] ap_sch_pf_kind;

  // CMEM READ
  output wire ap_cm_rd_valid;
  output wire [TEN_W-1:0] ap_cm_rd_tenant;
  output wire [CMEM_AW-1:0] ap_cm_rd_addr;
  input wire cm_ap_rd_valid;
  input wire [CMEM_W-1:0] cm_ap_rd_data;
  input wire cm_ap_rd_fault;

  // HEADER TO DEMAP
  output reg ap_dm_hdr_valid;
  output reg [CMEM_W-1:0] ap_dm_hdr;
  output reg [TEN_W-1:0] ap_dm_hdr_tenant;
  output reg ap_dm_hdr_aslot;
  output reg ap_dm_hdr_job_start;
  output reg ap_dm_hdr_ul;

  // SHADOW SETS
  input wire full_swap;  // the full shadow set became active
  input wire tile_swap;  // the oldest tile shadow set became active
  output wire word_valid;  // a word of the prefetch returns on cm_ap_rd_data
  output reg [WORD_W-1:0] word_index;  // record words first, then the side words
  output reg shadow_full;
  output reg shadow_job_start;  // the full shadow set holds the first record of a job
  output reg [1:0] tile_loaded;  // tile shadow sets loaded, 0 to 2
  output reg tile_oldest;  // the tile shadow set that the next first tile op takes
  output wire tile_load_set;  // the tile shadow set that side words fill

  // READ SIDE
  reg                rd_active;
  reg                rd_side;
  reg  [ WORD_W-1:0] rd_count;
  reg  [CMEM_AW-1:0] rd_addr;
  reg  [  TEN_W-1:0] rd_tenant;
  reg                rd_job_start;
  reg                rd_ul;
  reg                rd_aslot;
  reg                pf_busy;
  reg                ret_fault;
  reg                shadow_admm;  // the full shadow set holds an ADMM record
  reg  [ KIND_W-1:0] rec_kind;

  wire               pf_accept = sch_ap_pf_valid && ap_sch_pf_ready;
  wire               ret_header = word_valid && (word_index == {WORD_W{1'b0}});
  wire               hdr_admm = (rec_kind == KIND_ADMM);
  wire               ret_last;

  // A record has at least four words, so its header kind and slot are registered by the time
  // its last word is read and decide there whether the side reads follow.
  wire               rd_last_main = rd_active && !rd_side && (rd_count == LAST_WORD);
  wire               rd_last_side = rd_active && rd_side && (rd_count == LAST_SIDE);

  assign word_valid = cm_ap_rd_valid && pf_busy;
  assign ret_last = word_valid && (hdr_admm ? (word_index == LAST_ALL) : (word_index == LAST_WORD));

  assign ap_sch_pf_ready = !pf_busy && !shadow_full;
  assign ap_sch_pf_tready = !pf_busy && (tile_loaded != 2'd2);
  assign tile_load_set = tile_oldest ^ (tile_loaded == 2'd1);
  assign ap_cm_rd_valid = rd_active;
  assign ap_cm_rd_tenant = rd_tenant;
  assign ap_cm_rd_addr = rd_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active <= 1'b0;
      rd_side <= 1'b0;
      rd_count <= {WORD_W{1'b0}};
      rd_addr <= {CMEM_AW{1'b0}};
      rd_tenant <= {TEN_W{1'b0}};
      rd_job_start <= 1'b0;
      rd_ul <= 1'b0;
      rd_aslot <= 1'b0;
    end else if (pf_accept) begin
      rd_active <= 1'b1;
      rd_side <= 1'b0;
      rd_count <= {WORD_W{1'b0}};
      rd_addr <= sch_ap_pf_addr;
      rd_tenant <= sch_ap_pf_tenant;
      rd_job_start <= sch_ap_pf_job_start;
      rd_ul <= sch_ap_pf_ul;
      rd_aslot <= sch_ap_pf_aslot;
    end else if (rd_last_main) begin
      rd_active <= hdr_admm;
      rd_side   <= 1'b1;
      rd_count  <= {WORD_W{1'b0}};
      rd_addr   <= ap_dm_hdr[HD_SLOT_LSB+:CMEM_AW];
    end else if (rd_last_side) begin
      rd_active <= 1'b0;
    end else if (rd_active) begin
      rd_count <= rd_count + 1'b1;
      rd_addr  <= rd_addr + 1'b1;
    end
  end

  // RETURN SIDE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_busy         <= 1'b0;
      word_index      <= {WORD_W{1'b0}};
      ret_fault       <= 1'b0;
      ap_sch_pf_done  <= 1'b0;
      ap_sch_pf_fault <= 1'b0;
      ap_sch_pf_kind  <= {KIND_W{1'b0}};
      rec_kind        <= {KIND_W{1'b0}};
    end else begin
      if (ret_header) begin
        rec_kind <= cm_ap_rd_data[HD_KIND_LSB+:KIND_W];
      end

      ap_sch_pf_done <= ret_last;
      if (ret_last) begin
        ap_sch_pf_fault <= ret_fault || cm_ap_rd_fault;
        ap_sch_pf_kind  <= rec_kind;
      end

      if (pf_accept) begin
        pf_busy    <= 1'b1;
        word_index <= {WORD_W{1'b0}};
        ret_fault  <= 1'b0;
      end else begin
        if (word_valid) begin
          word_index <= word_index + 1'b1;
          ret_fault  <= ret_fault || cm_ap_rd_fault;
        end
        if (ret_last) begin
          pf_busy <= 1'b0;
        end
      end
    end
  end

  // SHADOW STATE
  // The tile shadow sets are filled and taken in load order. A drop abandons the record in the full
  // shadow set and, for an ADMM record, the tile set loaded with it, which is always the newer one.
  // A tile set whose record was already swapped in waits for its first tile op instead.
  wire tile_load = ret_last && hdr_admm;
  wire tile_drop = sch_ap_pf_drop && shadow_admm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_full      <= 1'b0;
      shadow_admm      <= 1'b0;
      shadow_job_start <= 1'b0;
      tile_loaded      <= 2'd0;
      tile_oldest      <= 1'b0;
    end else begin
      if (ret_last) begin
        shadow_full      <= 1'b1;
        shadow_admm      <= hdr_admm;
        shadow_job_start <= rd_job_start;
      end else if (full_swap || sch_ap_pf_drop) begin
        shadow_full      <= 1'b0;
        shadow_admm      <= 1'b0;
        shadow_job_start <= 1'b0;
      end

      tile_loaded <= tile_loaded + {1'b0, tile_load} - {1'b0, tile_swap} - {1'b0, tile_drop};
      if (tile_swap) begin
        tile_oldest <= !tile_oldest;
      end
    end
  end

  // HEADER TO DEMAP
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_dm_hdr_valid <= 1'b0;
    end else begin
      ap_dm_hdr_valid <= ret_header;
    end
  end

  always @(posedge clk) begin
    if (ret_header) begin
      ap_dm_hdr           <= cm_ap_rd_data;
      ap_dm_hdr_tenant    <= rd_tenant;
      ap_dm_hdr_job_start <= rd_job_start;
      ap_dm_hdr_ul        <= rd_ul;
      ap_dm_hdr_aslot     <= rd_aslot;
    end
  end

endmodule
