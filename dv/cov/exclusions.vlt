`verilator_config

// Every entry that names lines carries the text of each line it names, one "// line N: text"
// comment per line above it, and dv/cov/report.py fails when the source no longer holds that
// text at that line.

// CHECKERS
// Bound checkers are verification code, not design, and would count their own assertion blocks.
coverage_off -file "*rtl/checkers/*"

// CONSTANT TABLES
// The index is eight bits and every value has its own arm, so the default arm is never taken.
// line 263: default: mtr_recip_table = 16'd0;
coverage_off -file "*rtl/common/mtr_recip_table.vh" -lines 263
// line 263: default: mtr_rsqrt_table = 16'd0;
coverage_off -file "*rtl/common/mtr_rsqrt_table.vh" -lines 263

// ELABORATION-TIME FUNCTIONS
// stage_block and stage_dist size the bitonic network and run only while parameters are resolved.
// line 33: function integer stage_block;
// line 50: endfunction
// line 52: function integer stage_dist;
// line 68: end
coverage_off -file "*rtl/gram/mtr_gram_rank.v" -lines 33-68

// FULL CASES
// The two-bit APB state register has an arm for each of its four values.
// line 425: default: csr_state <= ST_IDLE;
coverage_off -file "*rtl/csr/mtr_csr.v" -lines 425
