// Scheduler widths and record fields, after mtr_cfg.vh and mtr_defs.vh

// COUNTS
localparam JOB_NVEC_W  = $clog2(SC_PER_PRB * PRB_MAX + 1);  // vectors of one job
localparam DESCQ_CNT_W = $clog2(DESCQ_DEPTH + 1);
localparam CPLQ_CNT_W  = $clog2(CPLQ_DEPTH + 1);
localparam BATCH_PRB   = BATCH_MAX / SC_PER_PRB;
localparam BATCH_PRB_W = 3;                  // PRBs of one batch, 1 to 4
localparam BUNDLE_PRB_W = 5;                 // PRBs of one bundle, 2 to 16
localparam PRB_LLR_BITS_W = $clog2(SC_PER_PRB * LAY * 8 + 1);  // LLR bits of one PRB of a job
localparam BATCH_LLR_BITS_W = PRB_LLR_BITS_W + 2;  // LLR bits of a batch of four PRBs
localparam JOB_CNT_W   = 2;                  // active UL or DL jobs of a tenant, 0 to 2
localparam DL_COMMIT_W = 8;                  // DL vectors chosen and not yet in the DL FIFO
localparam ITER_MAX    = 8;                  // ADMM iterations of an UL job
localparam QUANTUM_W   = 3;                  // batches per round-robin turn
localparam JOB_TIME_W  = 2 * CYC_W;          // UL deadline and DL lead sampled at push

// BATCH COST
// A batch shorter than the span still holds the array from its first op to the next batch's first
// op, which waits for its record prefetch (longest with an inverse slot) and the demapper spacing.
localparam SPAN_RECORD = REC_WORDS + TREC_WORDS + 8;
localparam SPAN_DEMAP  = LAY / 2 + 12;
localparam BATCH_SPAN  = (SPAN_RECORD > SPAN_DEMAP) ? SPAN_RECORD : SPAN_DEMAP;
// mtr_admm iterates one batch at a time, and tile op j of an iteration is ready ADM_TILE_RT cycles
// after tile op j of the iteration before. A batch of v vectors at K iterations therefore holds the
// array for its tile term K max(v / TILES, ADM_TILE_RT), even with fewer tile ops per iteration.
localparam PRB_TILE_OPS = (SC_PER_PRB + TILES - 1) / TILES;  // tile ops per PRB and iteration
localparam BATCH_TILE_OPS = BATCH_PRB * PRB_TILE_OPS;  // tile ops of a full batch and iteration
localparam BATCH_ROUND = (BATCH_TILE_OPS > ADM_TILE_RT) ? BATCH_TILE_OPS : ADM_TILE_RT;  // one iteration
localparam TILE_MAX    = ITER_MAX * BATCH_ROUND;  // tile term of one batch, 96 at full size
localparam BATCH_HOLD  = (BATCH_MAX > BATCH_SPAN) ? BATCH_MAX : BATCH_SPAN;  // full-op term of a batch
localparam COST_MAX    = BATCH_HOLD + TILE_MAX;  // C_MAX, 144 at full size, 240 at 8 x 4

// TURN CREDIT
// Q_T = max(1, R_T >> QSHIFT) array cycles. The credit runs from -(COST_MAX - 1) to Q_T.
localparam QSHIFT      = 5;
localparam TURN_Q_W    = CYC_W - QSHIFT;     // quantum in array cycles
localparam CREDIT_W    = TURN_Q_W + 1;       // signed turn credit
localparam RAISE_MAX   = 8;                  // largest round-end shift
localparam RAISE_W     = 4;

// RING CHECK OF THE HOST PAGE
// 256 (SIZE - RING_FIX) >= RATE (RING_HOLD + 2 (n - 1) TILE_MAX + 2 (SQ - Q_T) + (n - 1) (COST_MAX - 1))
// for n counted tenants with quanta summing to SQ (interface specification, host page).
localparam RING_FIX    = 4 * BATCH_MAX;
localparam RING_HOLD   = 2 * BATCH_HOLD;
// A quantum below SHORT_QUANTUM (2 Q_T < BATCH_HOLD) takes the share check at twice its rate:
// RATE x SQ x 2 <= 256 Q_T.
localparam SHORT_QUANTUM = (BATCH_HOLD + 1) / 2;

// CODES AND RECORDS
localparam ST_CODE_W     = 4;                // ST_ code
localparam BUN_W         = 2;                // BUN_ code
localparam OPM_PATH_W    = 2;                // PATH_ code of an op record
localparam KIND_SET_W    = 4;                // one enable bit per KIND_ code
localparam VE_CODE_W     = 4;                // VE_ code
localparam DESC_WORD_W   = 32;
localparam DESC_W        = 3 * DESC_WORD_W;  // descriptor words 0 to 2
localparam CQ_ENTRY_W    = 32;
localparam CQ_INFO_W     = 8;
localparam SCH_STATUS_W  = 32;               // status word of a tenant
