`verilator_config

// CHECKERS
// Bound checkers are verification code, not design, and would count their own assertion blocks.
coverage_off -file "*rtl/checkers/*"

// CONSTANT TABLES
// The index is eight bits and every value has its own arm, so the default arm is never taken.
coverage_off -file "*rtl/common/mtr_recip_table.vh" -lines 263
coverage_off -file "*rtl/common/mtr_rsqrt_table.vh" -lines 263

// ELABORATION-TIME FUNCTIONS
// stage_block and stage_dist size the bitonic network and run only while parameters are resolved.
coverage_off -file "*rtl/gram/mtr_gram_rank.v" -lines 32-68

// FULL CASES
// The two-bit APB state register has an arm for each of its four values.
coverage_off -file "*rtl/csr/mtr_csr.v" -lines 397
