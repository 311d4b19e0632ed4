// Codes, field positions and register offsets shared by every unit

// JOB TYPES
localparam [1:0] JOB_EST = 2'd0;
localparam [1:0] JOB_UL  = 2'd1;
localparam [1:0] JOB_DL  = 2'd2;

// BANK AND RECORD KINDS
localparam [1:0] KIND_MMSE = 2'd0;
localparam [1:0] KIND_ADMM = 2'd1;
localparam [1:0] KIND_AUTO = 2'd2;           // bank kind only, a record is MMSE or ADMM
localparam [1:0] KIND_ZF   = 2'd3;

// MODULATION
localparam [1:0] MOD_QPSK   = 2'd0;
localparam [1:0] MOD_QAM16  = 2'd1;
localparam [1:0] MOD_QAM64  = 2'd2;
localparam [1:0] MOD_QAM256 = 2'd3;

// JOB STATUS, completion entries and llr_m TUSER
localparam [3:0] ST_OK        = 4'd0;
localparam [3:0] ST_MALFORMED = 4'd1;
localparam [3:0] ST_DEADLINE  = 4'd2;
localparam [3:0] ST_OVERFLOW  = 4'd3;
localparam [3:0] ST_LENGTH    = 4'd4;
localparam [3:0] ST_PARTITION = 4'd5;
localparam [3:0] ST_RESET     = 4'd6;
localparam [3:0] ST_NOT_READY = 4'd7;

// PUSH VALIDATION ERRORS
localparam [3:0] VE_NONE      = 4'd0;
localparam [3:0] VE_TYPE      = 4'd1;
localparam [3:0] VE_PRB       = 4'd2;
localparam [3:0] VE_LAYERS    = 4'd3;
localparam [3:0] VE_MODE      = 4'd4;
localparam [3:0] VE_MOD       = 4'd5;
localparam [3:0] VE_ITER      = 4'd6;
localparam [3:0] VE_WINDOW    = 4'd7;
localparam [3:0] VE_CMEM      = 4'd8;
localparam [3:0] VE_ADMIT     = 4'd9;
localparam [3:0] VE_FBUDGET   = 4'd10;
localparam [3:0] VE_QFULL     = 4'd11;
localparam [3:0] VE_CQ_ROOM   = 4'd12;
localparam [3:0] VE_DISABLED  = 4'd13;
localparam [3:0] VE_BUNDLE    = 4'd14;

// ERROR LOG SOURCES
localparam [3:0] EL_PUSH      = 4'd0;        // refused descriptor, code is a VE_ value
localparam [3:0] EL_JOB       = 4'd1;        // aborted job, code is an ST_ value
localparam [3:0] EL_PIVOT     = 4'd2;        // pivot floor hit, code unused
localparam [3:0] EL_CMEM      = 4'd3;        // partition fault on cmem
localparam [3:0] EL_DROP      = 4'd4;        // stream beat dropped
localparam [3:0] EL_LOCKSTEP  = 4'd5;        // host only, misaligned antenna beat
localparam [3:0] EL_CONFIG    = 4'd6;        // host only, refused partition setting

// DESCRIPTOR WORD 0
localparam D0_TYPE_LSB   = 0;   localparam D0_TYPE_W   = 2;
localparam D0_TAG_LSB    = 8;   localparam D0_TAG_W    = 8;
localparam D0_SLOT_LSB   = 16;  localparam D0_SLOT_W   = 8;
localparam D0_SYM_LSB    = 24;  localparam D0_SYM_W    = 4;
// DESCRIPTOR WORD 1
localparam D1_PRB0_LSB   = 0;   localparam D1_PRB0_W   = 9;
localparam D1_NPRB_LSB   = 16;  localparam D1_NPRB_W   = 9;
// DESCRIPTOR WORD 2
localparam D2_MASK_LSB   = 0;   localparam D2_MASK_W   = 4;
localparam D2_LAY_LSB    = 8;   localparam D2_LAY_W    = 5;
localparam D2_KIND_LSB   = 16;  localparam D2_KIND_W   = 2;
localparam D2_MOD_LSB    = 20;  localparam D2_MOD_W    = 2;
localparam D2_ITER_LSB   = 24;  localparam D2_ITER_W   = 4;

// STREAM SIDEBANDS
localparam UL_TUSER_W    = 13;               // {slot[7:0], start of symbol, symbol[3:0]}
localparam TU_SYM_LSB    = 0;
localparam TU_SOS_BIT    = 4;
localparam TU_SLOT_LSB   = 5;
localparam EST_TUSER_W   = 16;               // {slot[7:0], group[7:0]}
localparam TE_GROUP_LSB  = 0;
localparam TE_SLOT_LSB   = 8;
localparam DL_TUSER_W    = 12;               // {slot[7:0], symbol[3:0]}
localparam LLR_TUSER_W   = 4;                // job status on the last beat

// COMPLETION ENTRY
localparam CQ_TAG_LSB    = 0;
localparam CQ_STATUS_LSB = 8;
localparam CQ_TYPE_LSB   = 12;
localparam CQ_INFO_LSB   = 16;
localparam CQ_VALID_BIT  = 31;

// ERROR LOG ENTRY
localparam EL_CODE_LSB   = 0;
localparam EL_SRC_LSB    = 4;
localparam EL_TAG_LSB    = 8;
localparam EL_INFO_LSB   = 16;
localparam EL_VALID_BIT  = 31;

// RECORD HEADER, word 0 of every record
localparam HD_KIND_LSB   = 0;                // record kind, MMSE, ADMM or ZF
localparam HD_SHIFT_LSB  = 8;                // coefficient shift, 6 bits
localparam HD_LAY_LSB    = 16;               // layers, 5 bits
localparam HD_FLOOR_BIT  = 24;               // pivot floor hit in this group
localparam HD_VEXP_LSB   = 32;               // shared exponent of the v field, 8 bits signed
localparam HD_SLOT_LSB   = 48;               // ADMM side slot, 16 bits
localparam HD_LAYER_LSB  = 64;               // per-layer fields from here
localparam HD_LAYER_W    = 32;               // {v[15:0], mu[15:0]}

// APB PAGES
localparam PAGE_W        = 12;               // 4 KB per page
localparam APB_AW        = 16;

// OP RECORD, travels with every full op from mtr_sched to mtr_io
localparam OPM_TEN_LSB   = 0;                // tenant, 2 bits
localparam OPM_JID_LSB   = 2;                // job id, 4 bits
localparam OPM_MOD_LSB   = 6;                // modulation, 2 bits
localparam OPM_LAY_LSB   = 8;                // layers, 5 bits
localparam OPM_FIRST_BIT = 13;               // first op of the batch
localparam OPM_LASTB_BIT = 14;               // last op of the batch
localparam OPM_LASTJ_BIT = 15;               // last vector of the job
localparam OPM_PATH_LSB  = 16;               // destination of the result, 2 bits
localparam OPM_ASLOT_BIT = 18;               // ADMM batch slot of the tenant
localparam OPM_W         = 19;

// OP PATHS, where the result of a full op goes
localparam [1:0] PATH_MMSE = 2'd0;           // x to mtr_demap
localparam [1:0] PATH_ADMM = 2'd1;           // matched filter output to mtr_admm
localparam [1:0] PATH_DL   = 2'd2;           // antenna vector to mtr_dlout

// BUNDLE CODES, PRBs per group = 2 << code
localparam [1:0] BUN_2  = 2'd0;
localparam [1:0] BUN_4  = 2'd1;
localparam [1:0] BUN_8  = 2'd2;
localparam [1:0] BUN_16 = 2'd3;

// MTR_ADMM
localparam HD_TSHIFT_LSB = 40;               // ADMM tile shift, 6 bits
localparam HD_BETA_W     = 24;               // ADMM penalty N(rho), unsigned
localparam BETA_FRAC     = 22;               // fraction bits of the penalty
localparam [15:0] BOX_QPSK   = 16'd2896;     // box half-widths in Q3.12
localparam [15:0] BOX_QAM16  = 16'd3886;
localparam [15:0] BOX_QAM64  = 16'd4424;
localparam [15:0] BOX_QAM256 = 16'd4712;

// MTR_APPLY
localparam       AP_MODE_W    = 2;           // multiplier use of an op in the array
localparam [1:0] AP_MODE_UL   = 2'd0;        // W y, uplink MMSE and matched filter
localparam [1:0] AP_MODE_DL   = 2'd1;        // P s, downlink precoding
localparam [1:0] AP_MODE_TILE = 2'd2;        // A^-1 u in every tile, ADMM
