`verilator_config

// Every entry carries -match, which makes Verilator check it when the warning is raised. Without
// it, a file waiver missed some inclusions of the shared include files.

// Shared include files declare every size and code, and each module reads only the ones it needs.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// Pipelined leaf modules state their delay in LATENCY for the reader, and no logic inside reads it.
lint_off -rule UNUSEDPARAM -file "*rtl/common/*.v" -match "*'LATENCY'*"
