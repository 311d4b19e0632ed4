`verilator_config

// CHECKERS
// Bound checkers are verification code, not design, and would count their own assertion blocks.
coverage_off -file "*rtl/checkers/*"
