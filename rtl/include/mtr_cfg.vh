// Sizes derived from the ANT, LAY and TEN parameters of the including module

// STREAMS
localparam SMP_W       = 16;                 // one I or Q sample
localparam CPX_W       = 2 * SMP_W;          // {Q, I}
localparam LANES       = 4;
localparam LANE_ANT    = ANT / LANES;        // antennas per lane beat
localparam LANE_W      = LANE_ANT * CPX_W;   // 512 at full size
localparam AVEC_W      = ANT * CPX_W;        // one antenna vector
localparam LVEC_W      = LAY * CPX_W;        // one layer vector or H row
localparam LLR_BEAT_W  = LAY * CPX_W;        // llr_m beat
localparam TID_W       = 2;
localparam TEN_W       = (TEN > 1) ? $clog2(TEN) : 1;
localparam ANT_W       = $clog2(ANT + 1);
localparam LAY_W       = $clog2(LAY + 1);
localparam LAY_IDX_W   = (LAY > 1) ? $clog2(LAY) : 1;
localparam ANT_IDX_W   = $clog2(ANT);

// LLR
localparam LLR_W       = 6;
localparam LLR_VEC_W   = LAY * 8 * LLR_W;    // 16 layers x 8 bits x 6 = 768
localparam LLR_CNT_W   = $clog2(LAY * 8 + 1);

// COEFFICIENT RECORD
localparam COEF_W      = 12;                 // mantissa of I and of Q
localparam COEF_CPX_W  = 2 * COEF_W;         // {Q, I}
localparam CMEM_W      = 64 * LAY;           // 1,024 at full size
localparam REC_CWORDS  = 3 * ANT / 8;        // 24 coefficient words
localparam REC_WORDS   = REC_CWORDS + 1;     // plus the header word
localparam COEF_SET_W  = LAY * ANT * COEF_CPX_W;  // 24,576 at full size
localparam CMEM_DEPTH  = 8 * ANT * LAY;      // 8,192 words at full size
localparam CMEM_AW     = $clog2(CMEM_DEPTH);
localparam CMEM_SUBS   = (CMEM_DEPTH >= 8192) ? 32 : 8;
localparam CMEM_SUB_W  = $clog2(CMEM_SUBS);
localparam CMEM_SUB_DEPTH = CMEM_DEPTH / CMEM_SUBS;
localparam CMEM_SUB_AW = $clog2(CMEM_SUB_DEPTH);

// INGRESS AND EGRESS
localparam AING_DEPTH  = 2048;               // antenna vectors, all tenants
localparam AING_AW     = $clog2(AING_DEPTH);
localparam LING_DEPTH  = 2048;               // layer vectors, all tenants
localparam LING_AW     = $clog2(LING_DEPTH);
localparam EGR_DEPTH   = 4096;               // LLR beats in two banks
localparam EGR_AW      = $clog2(EGR_DEPTH);
localparam DLQ_DEPTH   = 128;                // DL output FIFO, two DL batches and the op latency
localparam DLQ_AW      = $clog2(DLQ_DEPTH);

// ADMM
localparam TILES       = ANT / LAY;          // independent LAY x LAY tiles, 4 at full size
localparam TVEC_W      = TILES * LVEC_W;     // one tile op, a layer vector per tile
localparam TREC_WORDS  = (3 * LAY + 7) / 8;  // inverse slot words, 6 at full size
localparam TCOEF_W     = LAY * LAY * COEF_CPX_W;  // tile coefficient set
localparam ASLOTS      = 2;                  // ADMM batch slots per tenant
localparam ITER_W      = 4;                  // ADMM iterations, 1 to 8
localparam ADM_TAG_W   = 16;                 // tile op tag, owned by mtr_admm

// GRAM AND LDL
localparam GR_ENT_W    = 24;                 // normalized entry part, Q1.22
localparam GR_ENT_C    = 2 * GR_ENT_W;       // {Q, I}
localparam GR_TRI      = LAY * (LAY + 1) / 2;  // upper-triangle entries
localparam GR_TRI_W    = GR_TRI * GR_ENT_C;  // gr_ldl_gram
localparam GR_EXP_W    = 6;                  // group exponent E
localparam GR_ACC_W    = 2 * SMP_W + 1 + ANT_IDX_W;  // exact Gram entry part
localparam GR_DIAG_W   = GR_ACC_W - 1;       // Gram diagonal, non-negative
localparam TAG_JID_W   = 4;                  // job id of a group
localparam TAG_KIND_W  = 2;                  // KIND_ code
localparam TAG_MASK_W  = LANES;              // antenna group mask
localparam TAG_HSLOT_W = 2;                  // H buffer slot
localparam LDL_DEXP_W  = 5;                  // reciprocal exponent of a pivot
localparam TCFG_W      = 32;                 // rho, floor, AUTO threshold
localparam ZF_CFG_W    = 32;                 // ZF sigma^2 and power
localparam LOG_SRC_W   = 4;                  // event port fields
localparam LOG_CODE_W  = 4;
localparam LOG_TAG_W   = 8;
localparam LOG_INFO_W  = 16;

// H BUFFER
localparam HBUF_GROUPS = 4;
localparam HBUF_DEPTH  = HBUF_GROUPS * ANT;
localparam HBUF_AW     = $clog2(HBUF_DEPTH);

// WORK
localparam PRB_MAX     = 273;
localparam PRB_W       = 9;
localparam SC_PER_PRB  = 12;
localparam GROUP_W     = 8;                  // group index inside one job
localparam BATCH_MAX   = 48;
localparam BATCH_W     = 6;
localparam DESCQ_DEPTH = 16;
localparam CPLQ_DEPTH  = 16;
localparam SLOT_W      = 8;
localparam SYM_W       = 4;
localparam SYMS_PER_SLOT = 14;
localparam CYC_W       = 16;                 // cycle counts inside one symbol

// MTR_ADMM
localparam HD_BETA_LSB = 64 + 32 * LAY;      // after the per-layer fields of the header
localparam ADM_TILE_RT = 12;                 // tile op round trip
localparam ADM_TILE_LAT = 7;                 // tile op to its result
localparam AP_FULL_LAT = 9;                  // full op to ap_dm_valid
localparam ADM_OWN_DELAY = AP_FULL_LAT - 1;  // owner tag to the ap_dm_busy_next of its slot
localparam ADM_OPS_W = $clog2(((1 << ITER_W) - 1) * (BATCH_MAX / TILES) + 1);  // tile ops of a batch
