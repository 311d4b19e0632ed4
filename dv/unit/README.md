# Unit tests

Each unit test lives in `dv/unit/<unit>/`, next to its C++ testbench, with a make fragment `test.mk`. The top-level Makefile includes every `dv/unit/*/test.mk` and `dv/top/test.mk`, and `make test` runs all of them.

A fragment appends its target `test-<unit>` to `UNIT_TESTS` (the top-level harness appends to `TOP_TESTS`) and defines that target with the canned recipes below:

```make
UNIT_TESTS += test-mtr_fifo

MTR_FIFO_TB := dv/unit/mtr_fifo/tb_mtr_fifo.cpp

test-mtr_fifo:
	$(call vl_test,mtr_fifo/d4w8,mtr_fifo,DEPTH=4 WIDTH=8,$(MTR_FIFO_TB),11)
	$(call vl_test,mtr_fifo/d16w40,mtr_fifo,DEPTH=16 WIDTH=40,$(MTR_FIFO_TB),12)
```

## Recipes

| recipe | arguments | what it does |
|---|---|---|
| `vl_test` | name, top module, parameters, C++ sources, seed, extra Verilator flags (optional) | builds in `build/unit/<name>/` with coverage and runs once |
| `vl_build` | folder, top module, parameters, C++ sources, extra Verilator flags (optional), extra make arguments (optional), testbench C++ flags (optional) | builds `<folder>/sim`, with the log in `<folder>/build.log` |
| `vl_run` | name, folder, seed, plusargs (optional) | runs `<folder>/sim` and records the result with its run time |

Parameters are a space-separated list (`ANT=8 LAY=4 TEN=4`). Each one reaches the RTL as `-G` and the testbench C++ as a macro with the prefix `PARAM_` (`PARAM_ANT`). A harness that runs many seeds or tests on one model calls `vl_build` once and `vl_run` for each run. A testbench that uses the reference model lists `$(MODEL_LIB)` among its C++ sources instead of the model's files, and the recipe makes the library first.

Every build uses the whole design (`RTL_F`, `rtl/mtr.f`) and every bound checker (`CHK_F`, `rtl/checkers.f`), with `--assert` and X values randomized. Every run gets `+verilator+rand+reset+2 +verilator+seed+N +seed=N`, so the same seed gives the same run. A build with coverage writes its data to `build/cov/data/`, which `make coverage` reads.

`dv/verilate.sh` runs Verilator without `--build`, and make compiles the generated C++ in the job slots of the make that runs the test (`make -j`), or with `NUM` jobs when it runs without `-j`. A generated file that did not change keeps its time, so a second build compiles only what changed. `dv/sim.mk` sets the compile options of every build. The targets of `make test` run in parallel, so a fragment's target must not build into a folder that another target builds.

Fragments can also use `VERILATOR`, `VFLAGS`, `NUM` (the `nproc` count), `BUILD`, `PYTHON` (the project's virtual environment in `build/venv`) and `TEST_RESULTS`. A target that does not use the recipes must append its own `PASS <name>` or `FAIL <name>` lines to `$(TEST_RESULTS)`.

## Testbench rules

- The seed comes from `+seed=N` and is printed at the start.
- A watchdog ends the run with a FAIL line when the design stops making progress.
- Expected values come from the reference model or from an independent computation in the testbench.
- The run prints PASS or FAIL lines and exits non-zero on failure. It passes only if it exits 0, prints a line starting with `PASS` and prints none starting with `FAIL`. A test that cannot build or run counts as failed.

`make test` writes every result line to `build/test_results.txt` and ends with the line `N passed, M failed, K known failures`. A failing run listed in `dv/known_failures.txt` counts as a known failure (XFAIL). A single unit runs with `make test-<unit>`. An engineer who works beside others in one tree can keep a private build folder with `make test-<unit> BUILD=build/<name>`.
