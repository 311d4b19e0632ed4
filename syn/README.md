# Synthesis and layout

The design is synthesized with the OpenROAD flow scripts (ORFS) on the asap7 platform at the
320 MHz target clock (3,125 ps). Yosys reads the RTL through the slang frontend, OpenSTA times
the netlist at the slow (WC, SS 0.63 V 100 C) and fast (BC, FF 0.77 V 25 C) corners, and the
stock ORFS steps run the layout. Neither target runs in CI.

At full size (64 antennas, 16 layers, 4 tenants) the whole block has too many cells for OpenSTA
in 24 GiB, so it is timed hierarchically. Every unit is synthesized and timed on its own, and
OpenSTA writes a Liberty abstract of it per corner (`write_timing_model`). `mtr_top` is then
synthesized with the units as black boxes and timed with the abstracts, which checks every path
that crosses a unit boundary with the real delays on both sides.

## Targets

| target | what it does |
|---|---|
| `make synth` | `synth-unit` for every unit in `SYN_UNITS`, then `synth-top`, then `synth-report` |
| `make -j2 synth` | the same with two unit runs at a time |
| `make synth-unit SYN_TOP=<unit>` | synthesizes one unit, times it and writes its abstracts and RTL record |
| `make synth-unit-<unit>` | the same, one target per unit |
| `make synth-top` | checks the abstracts, synthesizes `mtr_top` and times it with them |
| `make syn-check` | only the abstract check of `synth-top` |
| `make synth-report` | one line per unit and for `mtr_top` in `build/syn/summary_<size>.txt` |
| `make pnr` | lays out every run of `PNR_RUNS` through `finish`, then `pnr-report` |
| `make pnr-<top>_<size>` | lays out one top at one size, such as `make pnr-mtr_cmem_layout` |
| `make pnr-report` | sign-off figures of every run of `PNR_RUNS`, fails on any miss |
| `make syn-budget SYN_TOP=<unit> SYN_BUDGET_INST=<instance> SYN_BUDGET_PINS="<pins>"` | arrival and required times at the pins of a sub-block in its unit's run, the figures of the SDC budget table |
| `make syn-netlist SYN_TOP=<top>` | only the Yosys netlist (the gate-level tests use each unit at the layout size) |
| `make test-gate` | every gate-level group (below) with top-level tests in Verilator |
| `make test-gate-x` | every gate-level group from unknown state through reset in Icarus |

| variable | values | meaning |
|---|---|---|
| `SYN_TOP` | a unit, or `mtr_top` | top module of `synth-unit` |
| `SYN_SIZE` | `full`, `layout`, `small` | ANT=64, LAY=16, TEN=4, or ANT=8, LAY=4, TEN=4, or ANT=4, LAY=4, TEN=4 (units only) |
| `SYN_UNITS` | unit modules | units timed alone and black-boxed in `mtr_top` |
| `SYN_STALE_OK` | `1` | `synth-top` times with stale abstracts, lists them, and still fails at the end |

Each run copies `rtl/` and `syn/` to `build/syn/<top>_<size>/` and works there, so edits made
during a run do not reach it, and results, reports and logs stay below `build/syn`. Every flow call takes the lock `build/syn/<top>_<size>.lock` and
uses three cores (`NUM_CORES=3`). Runs of different units can overlap, and a second run of the
same unit waits for the first. The timing report of a run is
`logs/asap7/<top>_<size>/base/1_4_sta.log` below its folder. It ends with a `SUMMARY` line
(cells, area, setup WC and BC, internal setup WC, hold WC and BC), which `synth-report`
collects. A unit that failed, or whose log has no such line, shows as `no result` and fails the
report. `make synth` goes on after a failed unit, and `synth-top` then stops at its missing
abstract, so the target fails.

## Abstracts

A unit run writes three files to `build/syn/abstract_<size>/`:

| file | contents |
|---|---|
| `<unit>_WC.lib`, `<unit>_BC.lib` | the Liberty abstract per corner (`write_timing_model`) |
| `<unit>.rtl` | the RTL record: the unit's Yosys cell count and area, then a `sha256sum` line per source file |

The record lists every `.v` and `.vh` file of the unit's own folder and `rtl/common`, and the
files of `rtl/include` that these include, with paths relative to `rtl/`, hashed from the copy
that the run synthesized. A unit reads no other files, so an include file of another unit (such
as `mtr_sched_defs.vh`) does not make its abstract stale. The run deletes the three files first and writes the record last,
so a failed run leaves no abstract behind.

`synth-top` first runs `syn-check`. It stops when any of the three files of a unit is missing,
and it names every unit whose record differs from the RTL of the tree being run, with the files
that differ. A stale abstract stops the run unless `SYN_STALE_OK=1` is given. The link then
fails on any module, port or bus width of the `mtr_top` netlist that no library or abstract
matches, because OpenSTA would otherwise link it as an empty black box or leave pins open.

To time `mtr_top` with abstracts made elsewhere (another clone, at the same RTL), copy the three
files of every unit into `build/syn/abstract_full/` and run `make synth-top`. The record
compares file contents only, so file dates do not matter.

The abstracts of an earlier RTL are useful while units are being fixed. With `SYN_STALE_OK=1`
the run reports as usual, names the stale units at the start and end of its log, and the
target exits non-zero. Such a run only links if the ports of the stale units still match.

### Accuracy of the abstracts

We checked the `mtr_csr` abstracts of `make synth-unit SYN_TOP=mtr_csr` (144,210 cells) against
the netlist they came from. Both were timed at WC with the same SDC, the abstract through a
wrapper module, and the worst setup and hold slack was compared at every data port with a path
(847 inputs and 9,800 outputs). With ideal input transitions and no output load, as in the unit
run, setup slack agrees within 0.003 ps at every port. Three examples:

| pin | unit run | abstract |
|---|---|---|
| `pwdata[3]` to `csr_wdata_q[3]` | 44.5 ps of logic + 34.8 ps flop setup = 79.3 ps | setup 79.27 ps (rise) |
| `penable` | slack +1,312.0 ps | setup 253.0 ps, slack +1,312.0 ps |
| `prdata[5]` clock to output | 103.2 ps, no load | 103.2 ps, extrapolated from 110.3 ps at 0.72 fF |

The limits we found:

- The abstract ignores the input transition. With 60 ps on every input the netlist slows down
  by 10 to 24 ps on the input paths, and the abstract does not.
- Each output keeps one clock-to-output arc, the longest path. Hold slack at an output is
  therefore optimistic wherever a shorter path also reaches it, by 2 to 100 ps in `mtr_csr`
  (434 of 9,800 outputs by more than 10 ps). Hold between units at `mtr_top` is only as good as
  that, and is checked again after placement.
- Output delays follow the load (10 fF on every output moved them by at most 1.2 ps from the
  netlist), and the pin capacitance is the sum over the internal pins, so the unit-to-unit nets
  are loaded correctly before placement. There is no wire load.
- Inputs that drive nothing have no arc, and paths inside the unit are not in the abstract. They
  are checked only by the unit run.

### Run time and memory

`make synth` spends most of its time in Yosys and ABC, one core per run, and in the OpenSTA
step of the large units, which writes the abstracts. The runs below were made at full size on
the shared 8-core machine, two at a time with `SYN_CORES=1`, at a load average of 15 to 27, so
they are slower than on an idle machine by an unknown factor. `mtr_apply`, `mtr_io` and
`mtr_top` were not run again with the units table below, and their rows are from the earlier
runs at a load of 12 to 24.

| unit | wall time | peak memory | of which |
|---|---|---|---|
| `mtr_apply` | 41 to 60 min | about 4.1 GB | Yosys 24 to 36 min (1.4 GB, 80% ABC), STA and abstracts 16 to 20 min |
| `mtr_io` | 35 min | | Yosys 11 min, STA and abstracts 23 min |
| `mtr_dlout` | 48 min | 4.7 GB | Yosys 19 min (0.8 GB), STA and abstracts 29 min |
| `mtr_ldl` | 48 min | 1.6 GB | Yosys 35 min (1.2 GB), STA and abstracts 12 min |
| `mtr_gram` | 46 min | 1.9 GB | Yosys 39 min (1.5 GB), STA and abstracts 6 min |
| `mtr_filt` | 2 h 8 min | 4.1 GB | Yosys 1 h 53 min (2.6 GB), STA and abstracts 14 min |
| `mtr_demap` | 8 min | 1.4 GB | Yosys 4 min |
| `mtr_admm` | 16 min | 2.6 GB | Yosys 2 min, STA and abstracts 14 min |
| `mtr_cmem` | 6 min | 0.7 GB | Yosys 3 min |
| `mtr_csr` | 11 min | 1.3 GB | Yosys 5 min |
| `mtr_sched` | 6 min | 0.9 GB | Yosys 3 min |
| `mtr_top` | 1 to 4 min | 0.8 GB | Yosys 18 s, STA with the eleven abstracts |

The largest single processes are the OpenSTA steps of `mtr_dlout` at 4.7 GB and of `mtr_apply`
and `mtr_filt` at about 4.1 GB each, so `make -j2 synth` stays below 9 GB. The units add up to about six and a half hours
one after another at these loads, and `make -j2 synth` takes more than three, with
`mtr_filt` alone at over two. It does not fit the 90 minutes we aimed at.

## Files

| file | contents |
|---|---|
| `config.mk` | ORFS design configuration for both sizes |
| `constraint.sdc` | clock and port budgets |
| `common.tcl` | corner setup, netlist clean-up, the checked link and the reports shared by the two scripts below |
| `model.tcl` | times each `mtr_cmul` variant alone and writes a Liberty model per corner |
| `sta.tcl` | times the netlist with the models and abstracts in place, and writes the unit abstract |
| `pnr.mk` | the layout targets |
| `hold.tcl` | hold repair of the layout runs without the buffer cap |
| `signoff.tcl` | the flow's last step of each layout run, writes `6_signoff.rpt` |
| `budget.tcl` | `make syn-budget` |
| `budget_check.tcl` | the budget check of `make pnr-report` |
| `pnr_report.sh` | `make pnr-report` |
| `elab.ys` | structural checks of `make elab`, not part of this flow |

## Constraints

The clock `clk` has a period of 3,125 ps. Every input except `clk` gets an input delay and every
output an output delay, each with its own -max and -min value:

| delay | -max | -min |
|---|---|---|
| input | 1,560 ps | 25 ps |
| output | 1,560 ps | -10 ps |

A register-to-register path across a unit boundary gets half the period on each side, so the two
budgets together stay within one period. The -min input delay is below the fast-corner
clock-to-Q of the asap7 flip-flops (about 40 ps), and the -min output delay makes each output
hold for 10 ps after the edge at the receiver. The same file constrains the units and `mtr_top`.
At `mtr_top` the budgets apply only to the external ports, and paths between units are timed
through the abstracts.

There are no false paths, multicycle paths or other exceptions. Before placement the reset nets
are unbuffered, so recovery and removal checks are switched off in the synthesis STA
(`sta_recovery_removal_checks_enabled 0`). Every data pin is timed.

## Memories

Synthesis defines `MTR_SRAM_MACROS`. With it, every RAM wrapper whose array has more than
4,096 bits builds the array from asap7 macros, tiled in depth and in width, and the timed read
paths start at the macro clock pin with its access time (218 ps). Smaller arrays stay
flip-flops. Without the define the wrappers keep their behavioral arrays, so simulation of the
units is unchanged.

| wrapper | macro | chosen when |
|---|---|---|
| `mtr_sram_1r1w` | `fakeregfile_128x64` | depth over 64 |
| `mtr_sram_1r1w` | `fakeregfile_64x64` | depth 33 to 64 |
| `mtr_sram_1r1w` | `fakeregfile_32x46` | depth up to 32 |
| `mtr_sram_1rw` | `fakeram7_256x256` | width 256 or more, depth over 64 |
| `mtr_sram_1rw` | `fakeram7_64x256` | width 256 or more, depth up to 64 |
| `mtr_sram_1rw` | `fakeram7_128x64` | width under 256 |

Both read and write clocks of a register file are `clk`, and its write mask is tied high. The
high address bits select the row of macros for a write and enable only that row for a read. A
register of the read row steers the row multiplexer after the macros, so the read data holds
while no read is made, as in the behavioral model.

The full-size design contains 1,134 `fakeregfile_128x64`, no `fakeregfile_64x64` and 128
`fakeram7_256x256` (read_slang elaboration of `mtr_top` with the define, and of `mtr_io_dlq` for
the DL queue of 128 vectors):

| unit | array | depth x width | macros |
|---|---|---|---|
| `mtr_io` | antenna ingress ring | 2,048 x 2,048 | 512 `fakeregfile_128x64` |
| `mtr_io` | egress banks (two) | 2,048 x 517 each | 288 `fakeregfile_128x64` |
| `mtr_io` | layer ingress ring | 2,048 x 512 | 128 `fakeregfile_128x64` |
| `mtr_io` | downlink queue | 128 x 2,048 | 32 `fakeregfile_128x64` |
| `mtr_cmem` | 32 sub-banks | 256 x 1,024 each | 128 `fakeram7_256x256` |
| `mtr_admm` | difference arrays (one per tile lane) | 96 x 544 each | 36 `fakeregfile_128x64` |
| `mtr_admm` | lambda arrays (one per tile lane) | 96 x 512 each | 32 `fakeregfile_128x64` |
| `mtr_admm` | per-tile M and final arrays (eight) | 96 x 512 each | 64 `fakeregfile_128x64` |
| `mtr_filt` | filter buffer | 512 x 360 | 24 `fakeregfile_128x64` |
| `mtr_gram` | H buffer | 256 x 512 | 16 `fakeregfile_128x64` |
| `mtr_sched` | charge table | 256 x 22 | 2 `fakeregfile_128x64` |

At the layout size the same rules give 64 x 256 macros for the coefficient sub-banks and
register files for the rings, egress banks, queue and filter buffer. The 32 x 128 H buffer has
exactly 4,096 bits and stays flip-flops.

Limits of the mapping:

- The register file and fakeram Liberty files have one timing corner (nominal 0.7 V), so the
  same access, setup and hold figures are used at WC and at BC.
- The platform's Verilog views of the macros are not simulation models (the register files show
  one port, and a write ORs into the word). The project's models in `rtl/common/asap7/` follow
  the Liberty pins and give the read and hold behavior of the wrappers. `make test-mtr_sram`
  checks the tiled wrappers built from them against an array model.
- Flip-flop arrays outside the wrappers are synthesized as flip-flops (`SYNTH_MOCK_LARGE_MEMORIES
  = 0`). The largest are the LDL matrix (256 x 48) and the Gram accumulators (32 x 312, two of
  them). `SYNTH_MEMORY_MAX_BITS = 65536` stops a run in which a RAM wrapper did not map, since
  every wrapper array is far larger than that.

## Flow settings

We keep the team's ORFS settings (`SYNTH_HDL_FRONTEND = slang`, `SYNTH_ARGS = -noabc`, empty
`ADDER_MAP_FILE`, `CORNER = WC`, `CORNERS = WC BC`). Other settings:

- `SYNTH_SLANG_ARGS = --disable-instance-caching=false` lets identical instances share one
  module. Without it read_slang writes one module per instance, and ABC maps each of the 1,024
  complex multipliers of `mtr_apply` separately.
- `SYNTH_HIERARCHICAL = 1` keeps the multiplier and tile modules, so each is mapped once.
- `SYNTH_BLACKBOXES` lists the units in the `mtr_top` run at full size. That run is flattened
  (`SYNTH_HIERARCHICAL = 0`), because the Yosys hierarchy pass needs a size for every black box.
- `ADDITIONAL_LIBS` and `ADDITIONAL_LEFS` name the six macros, and ORFS black-boxes them in
  read_slang.
- The black-boxed units keep their parameter lists in the `mtr_top` netlist. The OpenSTA reader
  does not accept them, so `model.tcl` removes them before anything reads the netlist.

The targets build only the Yosys netlist and skip the flow's `1_synth.odb`, because OpenROAD does
not hold the largest units. At full size each `mtr_cmul` variant is first timed alone and written
as a Liberty model (`1_3_model.log`), and the unit netlist is timed with the models
(`SYN_STA_MODELS = mtr_cmul`). A model keeps the input pin loads, the setup margins to the first
register stage and the clock-to-output delays, but it ignores the input slew. The unit
abstracts are built the same way and have the same limits (see "Accuracy of the abstracts").

In `mtr_top` the reset synchronizer drives the reset pins of all eleven units through one cell.
Their abstracts load that net with the sum of every internal reset pin (16 pF for `mtr_csr`
alone), which gave the driver a 50 ns delay. `sta.tcl` sets the net to 5 fF with
`set_load -subtract_pin_load`, the load of one buffer of the reset tree that placement builds.
The reset then arrives about 100 ps after the edge at WC, earlier than the 1,560 ps input delay
with which every unit run times its reset port. Recovery and removal stay off as in the unit runs.

## Results

Figures are from the Yosys netlist before placement, without wire parasitics or clock tree.
Setup slack is the worst of all endpoints with the port budgets above, and the internal slack
the worst register-to-register path (macros count as registers). Logic depth counts the
combinational cells between the launching register or port and the endpoint. The Yosys cell
count and area include the macros.

### Units

Every row comes from `make synth-unit SYN_TOP=<unit>` at full size, on the RTL of the commit in
the last column. `mtr_csr` and `mtr_gram` were run on the RTL that removed their port-to-port
paths (below), whose files are those of the current tree. `mtr_io`, `mtr_filt` and `mtr_cmem`
changed in the same way and were not run at full size again, so their rows are from the earlier
RTL, with the port-to-port paths that it had. The other units' own files are unchanged since their
runs, but the shared include files gained constants (the arbiter and ring-check constants,
`DLQ_DEPTH`), so `make syn-check` finds their RTL records stale and `mtr_top` has not been timed
with them. The prefetch of `mtr_apply` has changed since its run (`e3bd04f`, the job id of a
batch in the record header), and that RTL has not been synthesized at full size.

| unit | cells | area (um²) | setup WC (ps) | setup BC (ps) | internal setup WC (ps) | hold WC (ps) | hold BC (ps) | RTL commit |
|---|---|---|---|---|---|---|---|---|
| `mtr_apply` | 7,742,944 | 926,159 | +165.9 | +888.7 | +1,136.7 | +6.1 | +15.0 | `ba3bd77` |
| `mtr_io` | 244,840 | 293,473 | -332.4 | -159.1 | +1,002.3 | +6.1 | -2.0 | `113014e` |
| `mtr_dlout` | 976,236 | 118,568 | +827.8 | +1,213.3 | +1,476.5 | +6.1 | +15.0 | `e1cd06c` |
| `mtr_gram` | 1,526,563 | 190,271 | +661.3 | +1,141.0 | +1,590.8 | +6.1 | +7.1 | `4973ea1` |
| `mtr_ldl` | 567,321 | 69,284 | +160.6 | +903.0 | +761.8 | +29.6 | +25.9 | `f6aa3c4` |
| `mtr_filt` | 1,855,929 | 234,997 | -162.2 | -74.7 | +199.2 | +25.6 | +7.5 | `60f6c6c` |
| `mtr_demap` | 260,601 | 34,156 | +1,132.5 | +1,357.5 | +1,530.5 | +7.6 | +17.1 | `e1cd06c` |
| `mtr_admm` | 454,244 | 94,455 | +710.9 | +1,168.2 | +732.7 | -25.0 | -25.0 | `60f6c6c` |
| `mtr_cmem` | 81,318 | 359,557 | -669.8 | -312.5 | +2,091.8 | +6.1 | +15.0 | `f6aa3c4` |
| `mtr_csr` | 166,164 | 22,433 | +909.3 | +1,252.1 | +2,048.3 | +6.1 | +15.0 | `9501c9f` |
| `mtr_sched` | 129,760 | 17,824 | -246.9 | -117.0 | +978.2 | +6.1 | +1.1 | `a7941e0` |

Every register-to-register path of every unit meets 3,125 ps at both corners, and so does every
port of `mtr_csr` and `mtr_gram`. The failing setup figures are port-to-port paths (below), and
the two holds are those of a flop that drives a macro data pin. The tightest register-to-register path is in `mtr_filt`, 62 levels from
`u_inv/layers` to `u_inv/exp_min` (+199.2 ps at WC, +1,720.4 ps at BC). In `mtr_sched` the turn
credits give a 48-level path from one tenant's registered offer through the arbiter to another
tenant's interval deficit (+978.2 ps at WC).

### Paths between the ports of a unit

A path from an input port to an output port meets its two half-period budgets only with no
logic at all (1,560 + 1,560 ps leave 5 ps of the period, and a layout run's clock insertion
leaves less). `make elab` selects the input cone of every output port up to the flip-flops and
memories of each unit and each top of a layout run at 8 x 4, and fails on any input port in it,
except the budgeted paths of `mtr_csr_host` (see "Budgets of port-to-port paths") and the two
known failures `mtr_cmem` and `mtr_sched` (`PORT_KNOWN`), which it reports. Four port contracts
are kept with the logic placed so that each path starts and ends at a register:

| contract | how the unit keeps it |
|---|---|
| a soft reset acts in its first cycle (closing the egress in `mtr_io`, dropping a queued coefficient write in `mtr_filt`) | `mtr_csr` gives `csr_ten_rst_next` and `csr_ten_in_rst_next`, and these units, `mtr_io_out` and `mtr_filt_out` register their own copies of the soft reset from them |
| a coefficient write waits for a read on its sub-bank | `mtr_filt` and `mtr_cmem` evaluate the same collision rule on the read and write requests, so there is no ready signal |
| no stream input accepts a transfer in reset | `mtr_top` gates the TREADY of `ul_ant_s`, `lay_s` and `est_s` with the synchronized reset |

A checker bound to `mtr_top` asserts that the two evaluations of the collision rule agree and
that every copy of the soft reset equals the CSR's in every cycle after reset.

Two contracts still make port-to-port paths, each timed at `mtr_top` only:

| unit | slack WC / BC (ps) | depth | path | contract |
|---|---|---|---|---|
| `mtr_cmem` | -669.8 / -312.5 | 15 | `sch_cm_bind_slot`, `sch_cm_bind_tenant`, `sch_cm_claim_tenant` to every field of the bind and claim answers | bind and claim are answered in the cycle of the request |
| `mtr_sched` | -246.9 / -117.0 | 7 | `csr_ten_rst`, `csr_ten_in_rst` to `sch_io_lrd_valid`, `sch_io_rd_valid`, `sch_adm_start_valid`, `sch_ap_op_valid`, `sch_csr_push_err` and `sch_csr_cnt_admit` | ops of a tenant stop at once on its soft reset, and a push in the reset cycle is refused |

We built both mends (the bank table exporting its registers with the answer rule evaluated in
`mtr_sched` as well, and `mtr_sched` registering its own soft reset copy). Unit syntheses at full
size then gave +598.7 ps (`mtr_cmem`) and +334.0 ps (`mtr_sched`) at WC with every port path met,
and the top-level tests at 8 x 4 passed, but the unit testbench and the formal tasks of
`mtr_sched` were not brought to the new ports in time, so neither mend is on this tree.

Hold: `mtr_io` misses the 50 ps macro hold by 2.0 ps at BC from `u_dlpkt/vec_data` to
`wdata_in` of the downlink queue macros (2,048 endpoints, no logic between), with ideal clocks.
Hold repair after clock-tree synthesis inserts the delay, and a gate per bit in the RTL would
add 2,048 cells or flops for it. `mtr_admm` shows -25.0 ps at both corners from the input
`ap_dm_x` to `wdata_in` of the m-memory macros, because its 25 ps minimum input delay is below
the macro hold. At `mtr_top` the same path starts at a register of `mtr_apply` and passes
(+52.2 ps at BC). The register files and fakerams have one Liberty corner, so their hold and
setup figures are the same at WC and BC.

Paths fixed in the RTL by this work, with their figures before the fix:

- `mtr_io`, `csr_ten_en` to `io_sch_closed_valid` (-470.1 / -221.5 ps, 11 levels), after the
  hold of a tenant that is neither enabled nor live began to wait for its last egress beats. The
  hold is now a register. The soft reset term is a register of `mtr_io_out` too (above).
- `mtr_sched`, internal, 71 levels from the job table of one tenant through the arbiter to
  the deficit of another (-155.5 ps). Each tenant registers its offer (ready, class, UL or DL,
  cost), and the arbiter chooses among the offers of the cycle before. `TURN` becomes
  max(48, P_A + 8), which is still 48, so the wait bound is unchanged.
- `mtr_sched`, `csr_ten_rst` to the DL skip count (-775.3 / -377.7 ps, 19 levels). The skip and
  term requests see the reset through a register, and each job table registers its skip request
  and count. The soft reset bit of the status word comes from a register too.
- `mtr_io`, ring write address (-1,162.8 ps) and read address (-747.0 ps). Both rings are
  written from a register stage one cycle after the beat and read with an address registered one
  cycle after the pop. The egress room (-355.9 ps at BC) uses a registered partition size.
- `mtr_cmem`, bind and claim answers (-833.6 ps). Bank bases are kept in registers and the
  answers are formed per tenant before the tenant select (-669.8 ps). A second attempt, with the
  bank pick last, measured -688.0 ps and was reverted. The rest is timed at `mtr_top`.
- `mtr_csr`, DL counter read (-174.7 and -41.3 ps). The read request is a register, and a DL
  counter read takes two wait states.
- `mtr_admm`, soft reset to the difference-memory read address (-738.0 ps) and to
  `adm_sch_tile_next` (-184.7 ps at BC), and the write address (-266.0 ps internal). The reset
  no longer gates the issue decision, the lambda and difference arrays are split by tile lane
  with their own write registers, and the tile result is registered with the box step in two
  stages.
- `mtr_ldl` and `mtr_gram`, soft reset to the drop mark of the next unit (-136.4 and -95.0 ps).
  Both marks are registers, and the receiving unit sees a reset in the first cycle on its own
  inputs.
- `mtr_apply`. Yosys had merged the per-row copies of the multiplier and operand controls back
  into one register per tile, so one enable drove 256 multipliers. The copies are now kept.
- Run time, not slack: the Gram normalization takes LAY + 1 entries per cycle instead of the
  whole triangle at once, and the `mtr_dlout` gain and power steps are per-antenna modules with
  one adder tree per product part. Without these ABC did not finish `mtr_gram` in 110 minutes or
  `mtr_dlout` in 55. `mtr_demap` keeps its ADMM parameter sets in one flat register vector,
  which Yosys maps without memory mocking.

### mtr_top

`make synth-top` at full size, on the RTL of commit `ba3bd77` with the abstracts of the unit
runs of that commit (`syn-check` passed, no stale abstract). The netlist holds the eleven units
as black boxes and the reset synchronizer.

It has not been run on the RTL of the units table above, whose ports have changed since (the
soft reset a cycle ahead, the collision rule inputs of `mtr_filt`, the TREADY gates of
`mtr_top`). `make synth-top` needs the abstracts of every unit on the current
RTL, and `mtr_apply`, `mtr_io`, `mtr_filt`, `mtr_cmem`, `mtr_dlout`, `mtr_ldl`, `mtr_demap` and
`mtr_admm` were not synthesized again at full size for lack of machine time. The figures below are those of
the earlier RTL.

| cells (units and top) | area (um²) | setup WC (ps) | setup BC (ps) | worst unit crossing WC (ps) | hold WC (ps) | hold BC (ps) |
|---|---|---|---|---|---|---|
| 13,928,624 | 2,349,732 | +106.0 | +942.8 | +1,301.7 | +6.1 | +15.0 |

Every endpoint of `mtr_top` meets setup and hold at both corners. The cells and area are the
sum of the Yosys figures in the RTL records plus the synchronizer. The worst setup endpoint is an
external input (`dl_ant_m_tready` into `mtr_io` with its 1,560 ps budget, +106.0 ps at WC). The
worst path between two units (`WORST 20 UNIT CROSSINGS` in the log) has +1,301.7 ps at WC:

| slack WC (ps) | launch | capture |
|---|---|---|
| +1,301.7 | `u_ldl/ldl_flt_delta[0]` | `u_filt` |
| +1,319.2 | `u_io/io_ap_lvec[242]` | `u_apply` |
| +1,449.5 | `u_csr/csr_ten_in_rst[0]` | `u_io` (through to `io_sch_closed_valid`) |
| +1,475.2 | `u_io/io_sch_dlq_room[1]` | `u_sched` |
| +1,571.6 | `u_sched/sch_io_lskip_cnt[3]` | `u_io` |
| +1,821.4 | `u_sched/sch_cm_bind_slot[1]` through `u_cmem` to `cm_sch_claim_base[12]` | `u_sched` |

So every port-to-port path of the earlier RTL passed at `mtr_top`, the combinational bind and
claim answer of `mtr_cmem` included. The worst hold between two units is +52.2 ps at BC
(`u_apply/ap_dm_x[510]` to the m-memory macros in `u_admm`), which is optimistic by up to the
limits in "Accuracy of the abstracts". The worst hold overall is an input port at its 25 ps
minimum delay (+15.0 ps at BC). The run took about 3 minutes.

## Layout

`make pnr` lays out each run of `PNR_RUNS` with the stock ORFS steps from floorplan to `finish`,
from the same `config.mk` and `constraint.sdc` as synthesis, and then runs `make pnr-report`.
A run is named `<top>_<size>` and works in `build/pnr/<top>_<size>/` on its own copy of `rtl/` and
`syn/`. `make pnr-<top>_<size>` runs one of them, `make -j2 pnr` two at a time, and each run
uses two cores (`PNR_CORES`).

### What is laid out

At the layout size (8 antennas, 4 layers, 4 tenants) `mtr_top` has 1,632,440 cells in Yosys, and
every unit but `mtr_cmem` is past the size that finishes within a session. We keep a run near
30,000 cells, so a unit is laid out whole, at the small size of its own parameters (4 antennas,
4 layers, 4 tenants), or as a sub-block. A sub-block run counts for its unit only when it holds
the unit's worst register-to-register path of `make synth-unit SYN_SIZE=layout` (both its
start and its end) and every macro type the unit uses.

The worst register paths at the layout size come from `make synth-unit SYN_TOP=<unit>
SYN_SIZE=layout` on the current RTL: `mtr_apply`, `mtr_sched` and `mtr_admm` on `f15ef11`,
`mtr_csr`, `mtr_io` and `mtr_demap` on `a594157` (their files are the same on `f15ef11`), and the
other five units on `b3077a0`, whose files are the same on the current tree. The syntheses took 2
to 14 minutes per unit and 43 minutes for `mtr_filt`, one core each beside other jobs, at
0.3 to 2.6 GB.

| unit | cells at the layout size | worst register path, WC slack and depth | macros at the layout size | run that holds it |
|---|---|---|---|---|
| `mtr_filt` | 539,810 | `u_inv/pipe_i[1][0]` to `u_inv/u_intf/tau_s0[46]`, +965.2 ps, 48 (RTL `3d18dc2`); on the earlier RTL `u_out/u_var/var_len[4]` to `u_out/header[152]`, +1,076.3 ps, 43 | filter buffer (eight `fakeregfile_32x46`) | `mtr_filt_out_layout` holds the path of the earlier RTL and closed; no run holds the `mtr_filt_inv` path (89,700 cells with `mtr_filt_intf`) or the filter buffer |
| `mtr_apply` | 256,149 | `u_out/wide_half_s6[2]` to `u_out/wide_y[85]`, +1,569.2 ps, 31 | none | `mtr_apply_out_layout` |
| `mtr_gram` | 168,264 | `u_zf/u_recip/out_mant[18]` to `u_zf/prod[55]`, +1,535.7 ps, 31 | none (the H buffer is 4,096 bits of flip-flops) | `mtr_gram_zf_layout` |
| `mtr_ldl` | 126,976 | `u_scale/rcp_k_pipe[6][1]` to `u_scale/w_prod_re_s1[1][45]`, +1,303.0 ps, 38 | none | `mtr_ldl_scale_layout` (38,432 cells alone), closed |
| `mtr_dlout` | 127,873 | `g_prod[0].u_lane.y_s1[4]` to `g_prod[0].u_lane.biased_i_s2[32]`, +1,573.9 ps, 32, the same in every lane; the worst path of `u_out`, `dlo_io_vec[2]` to `power_s4[30]`, has +1,595.1 ps | none | `mtr_dlout_lane_layout` (8,830 cells alone), with `mtr_dlout_out_layout` for the output and power stage, both closed |
| `mtr_demap` | 103,173 | `u_param/g_lane[0].prod_dly[0][162]` to `u_param/g_lane[0].part_lo_h8[38]`, +1,583.7 ps, 31 | none | `mtr_demap_param_layout` (the same path is in `u_admm_param`) |
| `mtr_io` | 78,032 | `u_out.u_egress/used[17]` to `u_out.u_pack/partial[107]`, +1,644.2 ps, 31 | 196 `fakeregfile_128x64` (rings, egress banks, DL queue) | `mtr_io_out_layout` (32,892 cells with the 96 macros of the egress banks), not closed (below) |
| `mtr_csr` | 77,740 | `u_host/csr_host_rate[10]` to `u_host/u_check/ring_s5[43]`, +1,913.9 ps, 25 | none | `mtr_csr_host_layout`, closed |
| `mtr_sched` | 135,902 | `u_jobs/g_ten[2].u_ten/off_dl` to `u_jobs/g_ten[3].u_ten/u_dl/debt[17]`, +897.1 ps, 47 | charge table (two `fakeregfile_128x64`) | `mtr_sched_small` (the whole unit at 4 x 4 with queues of depth 4, 86,714 cells), not closed (below) |
| `mtr_admm` | 67,279 | `u_diff_ram` macro output of bank 0 to `u_issue/g_value[0].u_penalty/prod_s2[39]`, +1,749.0 ps, 27 | 42 `fakeregfile_128x64` at the small size | `mtr_admm_small` (the whole unit at its small size) |
| `mtr_cmem` | 9,026 | whole unit (`u_banks/bank_tag[25]` to `u_banks/bank_tag[16]`, +2,329.6 ps, 14) | eight `fakeram7_64x256` | `mtr_cmem_layout` (the whole unit) |

The sub-blocks `mtr_io_out`, `mtr_dlout_out` and `mtr_ldl_scale` were split out of their units
for these runs. Each split moves module boundaries only, and a Yosys equivalence proof of the
unit before and after the split at the layout size (`equiv_make`, `equiv_simple`,
`equiv_induct`, one-off scripts) passed for all three, besides the unit and top-level tests of
the unit. For `mtr_ldl` the eight W multipliers were cut out of the proof, since they are the
same text in both designs and SAT did not finish with them.

In `mtr_dlout` the gain product of stage 2 and the output and power stages are within 21 ps of
each other, and the job-start change was enough to move the worst path from one to the other
(+1,386.2 ps in the gain product before the split, in that synthesis). Each antenna's stage-1
sample and gain registers and its product are therefore a module of their own, `mtr_dlout_lane`,
laid out as `mtr_dlout_lane_layout` beside `mtr_dlout_out_layout`, so that either path is in a
run. The equivalence proof of `mtr_dlout` before and after this split at the layout size proved
all 9,369 `$equiv` cells in `equiv_simple`.

`mtr_ldl_scale` has since taken in the matrix store with its load and write-back, and the pivot
reciprocal (`mtr_recip`). Every input port now faces a register or a short path, the longest
being the diagonal regularization add (`scale_rho` to the store, +243.3 ps at WC against the
half-period budget in the sub-block's own synthesis). The same kind of proof of `mtr_ldl` before
and after this move, at 8 antennas and 4 layers with the W multipliers replaced by one stand-in
in both designs, proved all 12,141 `$equiv` cells in `equiv_simple` and left none for
`equiv_induct`. The unit test of `mtr_ldl` and the top-level tests `mmse_layers` and
`pivot_floor` at 8 x 4 passed on the moved RTL.

What keeps the remaining runs from closing:

- `mtr_cmem_layout` still has the port-to-port path of the bind and claim answers (above), which
  misses setup at WC by 897.9 ps in the run on `19cd708`. Its run on the RTL with the exported
  bank table reached +26.7 ps of setup after global routing and was then killed by the kernel
  for memory in detailed routing (13.0 GB beside two other runs), which is not an attempt. That
  RTL is not on this tree.
- `mtr_io_out_layout` stopped in macro placement at 40% utilization, because the 96 register
  files of the egress banks and their halos fill the core. It is floorplanned at 25% now
  (`syn/config.mk`), placed and routed globally with hold met, and was killed by the kernel for
  memory in detailed routing at 23.6 GB, alone with one other run. It needs more memory than the
  machine has at this floorplan.
- `mtr_sched_small` is the whole unit at its small size (86,714 cells). Its run on the RTL with
  the registered soft reset copy reached +26.9 ps of setup after global routing and was killed
  for memory in detailed routing at 20.9 GB. On this tree it also keeps the soft reset path
  above.
- In `mtr_filt` the worst register path moves between `mtr_filt_out` and `mtr_filt_inv` from
  one synthesis to the next (1.6 ps apart on `60f6c6c`). The quantizer now sits in `mtr_filt`
  beside the product buffer, so `mtr_filt_out` (variance, header, write queue) is 36,000 cells and
  closed as `mtr_filt_out_layout`, but on its own RTL the unit synthesis puts the worst path into
  `mtr_filt_inv` (+965.2 ps), which no run holds.
- `mtr_csr_host_layout` closed on `a594157`; its file has gained the `host_rst_last` output for
  the soft reset a cycle ahead, and the run was not repeated.

### Budgets of port-to-port paths

A path that runs combinationally from an input port of a run's top to one of its outputs meets
the two half-period budgets only with no logic at all. Such ports take the arrival (inputs) and
the required time (outputs) that the enclosing design gives the same pins. `constraint.sdc`
keeps them in one table, `port_budgets`, keyed by the run's top, with the source run and commit
of each figure, and a second table, `port_paths`, with each path's own delay in that run and
the reason the path is combinational. An output's -max budget is the period less its required
time, and its -min budget the negative of the time until which it must hold. The clock insertion
shift applies to these ports as to the others.

For a sub-block the figures come from its unit's run at the layout size: `make syn-budget
SYN_TOP=<unit> SYN_SIZE=layout SYN_BUDGET_INST=<instance> SYN_BUDGET_PINS="<pins>"` times the
unit's netlist again and prints, per pin and per bus, the latest arrival at WC and the earliest
at BC (inputs), the earliest required time at WC and the latest hold time at BC (outputs), and
the longest path between the listed pins. `make pnr-report` reads each run's own copy of the SDC
and checks, for every path of the table, that the period less both -max budgets leaves at least
the path's own delay, so no budget is eased. A port-to-port path that the table misses keeps
its two half-period budgets and fails the run's own timing. The table holds the five paths of
`mtr_csr_host`, all from `make syn-budget SYN_TOP=mtr_csr SYN_SIZE=layout SYN_BUDGET_INST=u_host`
on the RTL of `a594157` (the same `mtr_csr` files as the current tree):

| path | why it is combinational | -max in / out (ps) | -min in / out (ps) | own delay (ps) |
|---|---|---|---|---|
| `host_word` to `host_rdata` | the word index of the APB access selects the read data | 253.6 / 109.0 | 50.7 / 19.8 | 487.4 |
| `host_word` to `host_locked` | the word index picks the tenant whose lock answers | 253.6 / 90.9 | 50.7 / 17.1 | 383.4 |
| `host_word` to `host_chk_need` | a write asks for the page check by the word it writes | 253.6 / 150.3 | 50.7 / 18.0 | 393.4 |
| `host_wdata` to `host_chk_need` | a write of `TEN_EN` asks for it by the tenants it enables | 221.1 / 150.3 | 48.1 / 18.0 | 160.3 |
| `sch_csr_live` to `host_locked` | a tenant with live jobs locks its registers (an input port of `mtr_csr`, so its budget is the unit's own) | 1,560.0 / 90.9 | 25.0 / 17.1 | 291.6 |

The unit-level paths of `mtr_cmem`, `mtr_io`, `mtr_sched`, `mtr_filt` and `mtr_gram` (the table
of failing paths of the units above) get their figures from `make synth-top` once it has run on
the current RTL. No port has a register added in place of a budget so far.

### Clock insertion at the ports

In the chip every port faces a register of a neighbouring unit on the same clock tree. In the
layout runs (`SYN_LAYOUT_RUN`, set by `make pnr`) `constraint.sdc` therefore launches every input
and captures every output after the register insertion delay of the tree, which the
`mtr_io_dlq_layout` run measured after clock-tree synthesis as 144 to 161 ps at WC and 79 to
86 ps at BC. Each check takes the end of the range that is worst for it:

| port delay | check | sign-off at WC (ps) | sign-off at BC (ps) | flow (ps) |
|---|---|---|---|---|
| input -max | setup, latest launch | +161 | +86 | +161 |
| input -min | hold, earliest launch | +144 | +79 | +79 |
| output -max | setup, earliest capture | -144 | -79 | -144 |
| output -min | hold, latest capture | -161 | -86 | -86 |

The flow has one set of port delays for both corners, so it repairs with the figures of the
corner where each check is tight: setup with the WC figures and hold with the BC figures (last
column). `signoff.tcl` then sets each corner's own figures before it times that corner, so the
sign-off slacks of `make pnr-report` are the slacks with the tree of the corner they are reported
for. Synthesis keeps ideal clocks and the unshifted budgets.

### Flow settings

- The floorplan is sized from the cell and macro area at 40% utilization (`CORE_UTILIZATION`),
  and global placement aims at a density of 0.60.
- Macros are placed by the flow's macro placer with a 5 um halo (`MACRO_PLACE_HALO = 5 5`). The
  platform's power grid (`grid_strategy-M1-M2-M5-M6.tcl`) adds a macro grid that connects the M4
  power pins of the fakeram and fakeregfile macros to the M5 stripes, with a 2 um halo of its own.
- Hold is repaired at both corners by `repair_timing` after clock-tree synthesis and again after
  global routing, with a margin of 5 ps (`HOLD_SLACK_MARGIN`). `hold.tcl` lifts the cap that
  `repair_timing` puts on the number of inserted buffers (20% of the instances).
- After the flow's final report, `signoff.tcl` writes `6_signoff.rpt`: cells and area without
  fill, tap and decap cells, utilization of the core, signal nets with two or more pins and no
  wire, and the worst setup and hold slack of each corner with the OpenRCX parasitics of the
  routed design. `pnr_report.sh` counts the router's violations in `5_route_drc.rpt`.

### Results

`make pnr-report` prints cells and area without fill, tap and decap cells, the utilization of
the core, the worst setup and hold slack at WC and BC with the extracted parasitics of the
routed design and each corner's own clock insertion at the ports, unrouted nets, router DRC
violations, the flow time (the sum of the step logs) and the largest peak memory of a step.

Every run in the first table used the constraints and sign-off script of commit `871ce59` (the
port clock insertion per corner above) and the RTL of the commit in its row. The files of each
sub-block are the same on the current tree, except the `host_rst_last` output that
`mtr_csr_host` has gained since its run. `mtr_filt_out_layout` ran on two cores beside the
detailed routing of `mtr_io_out_layout` and `mtr_sched_small`. The runs took two to four cores each, beside one or two other layout runs
and the RTL and test jobs of other work, at a load of 5 to 14. `mtr_csr_host_layout` ran on the RTL
that keeps a tenant with a busy egress on the host page, with the port budgets of `6325460`
taken from the unit synthesis of that RTL, on six cores beside two gate-level builds. A first
run on the same RTL with the budgets of the earlier RTL also closed (+879.6 / +1,250.3 ps
setup, +50.7 / +22.6 ps hold, 48.9 min on three cores), and the budgets then changed by up to
23 ps, so it was run again.

`mtr_admm_small` on the RTL with the first tile op wait (`f15ef11`) was stopped in its first
detailed-routing optimization pass (30% done, 6,046 violations left) after 64 minutes on five
cores beside gate-level builds, at 16.8 GB, so that the CI run could finish within the session.
Global routing had found no setup violation. It is not an attempt. The run in the table ran
afterwards on the same RTL, alone with seven cores. `mtr_admm_small` took seven cores
and ran alone, and `mtr_dlout_lane_layout` six cores alone (8.3 minutes of wall time).

| unit | run | what the run leaves out | cells | area (um²) | utilization | setup WC / BC (ps) | hold WC / BC (ps) | unrouted | DRC | flow time | peak memory | RTL |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `mtr_gram` | `mtr_gram_zf_layout` | the Gram MAC array, normalization, H buffer and ranking | 12,489 | 1,529.8 | 39.6% | +1,148.3 / +1,376.9 | +62.9 / +26.7 | 0 | 0 | 19.3 min | 3.8 GB | `2260ec2` |
| `mtr_apply` | `mtr_apply_out_layout` | the four tiles, the coefficient registers and the prefetch | 27,815 | 3,229.9 | 43.2% | +27.5 / +862.4 | +56.8 / +27.9 | 0 | 0 | 63.5 min | 7.9 GB | `2260ec2` |
| `mtr_demap` | `mtr_demap_param_layout` | the layer datapaths, the ADMM parameter unit (the same module) and the header path | 26,585 | 3,547.7 | 40.8% | +1,136.1 / +1,385.8 | +56.5 / +24.6 | 0 | 0 | 26.7 min | 7.9 GB | `2260ec2` |
| `mtr_ldl` | `mtr_ldl_scale_layout` | the elimination (row reads, operand stage, complex multipliers and write-back arithmetic), the pivot floor with its per-layer store, the rounding of the L^H row, and the control and output | 43,270 | 5,213.6 | 43.5% | +10.3 / +868.1 | +60.3 / +25.1 | 0 | 0 | 80.5 min | 11.6 GB | `2260ec2` |
| `mtr_dlout` | `mtr_dlout_out_layout` | the gain select and gain products, the power sums, reports, clip counters and read port | 34,004 | 3,970.5 | 41.4% | +843.4 / +1,218.9 | +65.2 / +28.3 | 0 | 0 | 27.6 min | 9.5 GB | `7bc479a` |
| `mtr_dlout` | `mtr_dlout_lane_layout` | seven of the eight lanes, the gain select and take, the output register, the power sums, reports, clip counters and read port | 8,665 | 1,043.9 | 40.0% | +1,147.6 / +1,371.4 | +46.5 / +16.8 | 0 | 0 | 7.4 min | 4.1 GB | `a89af40` |
| `mtr_csr` | `mtr_csr_host_layout` | the tenant pages and event logs, the APB decode and read mux | 16,476 | 2,181.6 | 43.5% | +801.1 / +1,168.1 | +54.5 / +22.5 | 0 | 0 | 27.3 min | 6.4 GB | `a594157` |
| `mtr_filt` | `mtr_filt_out_layout` | the inverse, interference, product, side, gain and quantizer stages and the filter buffer | 39,099 | 4,707.0 | 42.4% | +203.2 / +953.7 | +53.9 / +24.7 | 0 | 0 | 132.2 min | 10.4 GB | `fee3c2f` |
| `mtr_admm` | `mtr_admm_small`, on the current RTL | three of the four tiles (one tile at 4 x 4) | 48,338 | 13,279.8 | 42.3% | +128.9 / +921.5 | +47.2 / +18.9 | 0 | 0 | 72.2 min | 17.3 GB | `f15ef11` |

The worst setup paths at WC are input paths with the latest launch of the clock tree:
`scale_gram[336]` into the matrix store of `mtr_ldl_scale_layout` (+10.3 ps) and `sums[232]` into
`wide_y[122]` of `mtr_apply_out_layout` (+27.5 ps). The unit's worst register path in
`mtr_ldl_scale_layout`, `rcp_k_pipe[6][0]` to `w_prod_im_s1[2][46]`, has +664.5 ps. In
`mtr_admm_small` the worst setup path at WC runs from the input `sch_adm_start_aslot` to
`slot_state[5]` (+21.3 ps), and the soft reset paths into the drain count no longer lead.

The first attempt of `mtr_admm_small` ran with the earlier constraints, one clock insertion of
120 ps at both corners:

| unit | run | what the run leaves out | cells | area (um²) | utilization | setup WC / BC (ps) | hold WC / BC (ps) | unrouted | DRC | flow time | peak memory | RTL | RTL |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `mtr_admm` | `mtr_admm_small`, first attempt on the drain-turn RTL | three of the four tiles (one tile at 4 x 4) | 44,736 | 12,967.1 | 42.1% | -18.9 / +808.0 | +50.8 / +21.1 | 0 | 0 | 32.1 min | 16.7 GB | `e239522` |

The first attempt of `mtr_admm_small` on the RTL with the drain turns (RTL `e239522`, six
cores, alone among the layout runs beside a two-core CI run, 32.9 min of wall time) misses setup
at WC by 18.9 ps on the input path from `csr_ten_rst[2]` to `u_drain/adm_sch_drain_cnt[10]`,
within the half-period input budget. The path runs through the drain choice, which sees the soft
reset of every tenant, and then through the whole count arithmetic of another tenant, and the
paths from `csr_ten_in_rst` were as long. The count is now formed from registers for each outcome
of the drain choice, which only selects one of them, and it is cleared from `csr_ten_in_rst` and a
registered copy of `csr_ten_rst` (ADMM detection, drain count). `make synth-unit SYN_TOP=mtr_admm
SYN_SIZE=small SYN_CORES=1` before and after that change gives:

| figure (WC unless stated) | before | after |
|---|---|---|
| cells, area | 36,615, 12,195.5 um2 | 38,126, 12,335.8 um2 |
| worst setup from `csr_ten_rst` | +360.7 ps, 26 cells, to `u_drain/adm_sch_drain_cnt[18]` | +757.2 ps, 17 cells, to `u_drain/slot_draining[2]` |
| `csr_ten_rst[2]` to the count of tenant 1 | +421.5 ps | +894.2 ps |
| worst setup from `csr_ten_in_rst` | +391.3 ps | +781.1 ps |
| worst setup of the unit, WC / BC | +360.7 / +986.2 ps | +697.0 / +1,149.5 ps, from `sch_adm_start_nvec[4]` to `u_drain/adm_sch_drain_cnt[1]` |
| worst register-to-register setup | +1,725.2 ps | +1,717.8 ps |

The second attempt, with the constraints of `871ce59` and this RTL (`a8e42b0`), closed (first table).

`mtr_admm_small` was resumed from its global-routing result of the earlier run (the unit's
files are unchanged). Its first detailed-routing pass took 1 h 39 min at up to 14.4 GB and left
6,422 violations, the second pass had reached 10% when it was stopped, because it could not
finish in the time left. It is not an attempt. With two router threads beside other runs it
needs more than five hours, so its next run should have the machine's cores to itself.

Earlier runs, which do not count (RTL of `60f6c6c` and `f6aa3c4`): `mtr_cmem_layout` was killed
by the kernel for memory in detailed routing, with setup -855.7 ps at `cm_sch_claim_base[6]`
after global routing (the bind and claim answer, combinational by its contract) and hold
-36.5 ps at a macro data pin after clock-tree synthesis; `mtr_sched_ten_layout` showed setup
-455.2 ps at the output `act_req` after global routing, a path from an input port to an output
port. `mtr_sched_ten_layout`, `mtr_io_dlq_layout`, `mtr_csr_page_layout`,
`mtr_filt_inv_layout`, `mtr_ldl_pivot_layout` and `mtr_dlout_gain_layout` do not hold their
unit's worst path and have left `PNR_RUNS`.

## Gate level

At the layout size `mtr_top` has 1,632,440 cells, and neither simulator holds it as one netlist
on this machine: Icarus ran out of memory at 10 and 12 GB before the first cycle, and Verilator
was still translating after 38 minutes at 9.2 GB. We therefore simulate the units' netlists in
groups. A group replaces the RTL of a few units inside `mtr_top` with their layout-size netlists
(`make syn-netlist SYN_TOP=<unit> SYN_SIZE=layout`) and keeps the other units as RTL. Every unit
is in exactly one group, and a group is kept small enough to build in about 8 GB.

| group | netlists | cells | Verilator tests |
|---|---|---|---|
| `io` | `mtr_io`, `mtr_cmem`, `mtr_admm` | 154,889 | `mmse_layers`, `admm_iters`, `dl_layers` |
| `gram` | `mtr_gram`, `mtr_ldl` | 295,240 | `mmse_layers` |
| `apply` | `mtr_apply` | 249,269 | `mmse_layers` |
| `filt` | `mtr_filt` | 542,685 | `mmse_layers` |
| `sched` | `mtr_sched`, `mtr_csr` | 215,218 | `mmse_layers` |
| `demap` | `mtr_demap`, `mtr_dlout` | 230,856 | `mmse_layers`, `admm_iters`, `dl_layers` |

The cells are Yosys cells with the macros, from the synthesis report of each unit.

Every group runs `mmse_layers` (one MMSE tenant at 1, 4 and 16 layers, QPSK to 256-QAM, every
LLR compared with the model). The groups that hold `mtr_admm`, `mtr_dlout` or the DL path of
`mtr_io` also run `admm_iters` (ADMM at K = 1, 3 and 8 for every modulation, box check and
iteration count) and `dl_layers` (ZF precoding of 1 to 16 layers over the masks and bundles,
every DL sample, clip counter and power report against the model). Each test runs with its own
seed from `dv/top/test.mk`, and `dv/known_failures.txt` does not excuse a failure here.

| target | what it does |
|---|---|
| `make test-gate` | `test-gate-<group>` for every group, going on after a failure |
| `make test-gate-<group>` | builds the group in Verilator if anything is newer, then runs its tests |
| `make gate-build-<group>` | only the build, in `build/gate/<group>` |
| `make test-gate-x` | `test-gate-x-<group>` for every group |
| `make test-gate-x-<group>` | the group in Icarus from unknown state through reset |

### Netlists

The unit netlists are hierarchical and keep the macros as cells. `dv/gate/netlist.awk` prefixes
every module of a netlist except its top with the unit name, so that the netlist keeps its own
module names beside the RTL units and other netlists of its build whatever the flow calls them.
With the present settings Yosys names a submodule after its RTL module and the path of its first
instance (`mtr_sram_1r1w$mtr_admm.g_bank[0].u_bank.u_m_ram`). The script also declares `ANT`,
`LAY` and `TEN` in the top, which `mtr_top` passes and the netlist ignores. The macros are
simulated by the models of `rtl/common/asap7`, while the RTL units use the behavioral arrays of
the RAM wrappers, because simulation does not define `MTR_SRAM_MACROS`.

A unit is synthesized again only when its own folder, `rtl/common`, the files of `rtl/include`
that these include or `syn/config.mk` are newer than its netlist. The flow itself would redo a
unit after a change anywhere in `rtl/`, because every run reads a copy of the whole tree.

### Verilator

The cells are the platform's Verilog models (`*_RVT_TT_201020.v`, `dff.v` and `empty.v`).
Verilator does not read the UDP tables of the sequential cells, so `dv/gate/asap7_seq.v` models
the two flip-flops that `dff.v` lacks (`DFFASRHQNx1` and `DFFHQx4`). The build leaves out the
bound checkers of `rtl/checkers.f` and `dv/formal/checkers.f`, which reach into the RTL
hierarchy, and keeps the probe of `dv/top/tb_probe.sv`, which binds to unit ports only. Verilator
exits before the C++ is compiled (two jobs by default, `GATE_JOBS`), so that its memory is free for the
compiler. The C++ is compiled at `-O0` (`GATE_OPT`): at `-Os` a netlist file took about ten times
longer to compile, and the compile, not the run, bounds a group.

### Icarus

`make test-gate-x` uses every platform cell model (`*RVT*.v`, whose flip-flops are UDPs and start
unknown) and `empty.v`. No RTL file, macro model or cell model has an initial value, so the RTL
units start unknown as well. `dv/gate/tb_gate_x.v` drives every input to an idle value from time
zero and holds `rst_n` low for 8 cycles. It then checks what the Reset section of the interface
specification requires:

- from the first rising edge, and for the two synchronizer cycles after `rst_n` rises, every
  TREADY and TVALID output and `pready` are low, `prdata` is zero and no interrupt is raised;
- an APB read of `ID` presented in the first cycle after the synchronized release completes
  with 0x4D545201 and `pslverr` low;
- for 200 cycles after the release, every control output is known: the TREADY outputs, the
  TVALID and TLAST outputs, `llr_m_tdest`, `pready`, `pslverr`, `irq_tenant` and `irq_host`.

An unknown value from an RTL unit fails the test like one from a netlist.

### Gate-level results

Both targets pass in every group on the current RTL. The netlists are those of the unit
syntheses in "What is laid out" (`make synth-unit SYN_SIZE=layout` writes the same Yosys netlist
that `make syn-netlist` does), so every unit's netlist is built from the files of that unit on
the current tree. The RTL units around the netlists and the harness are those of the tree in each
row, whose RTL is the same as the current tree's. The groups ran beside a layout run, other
groups or a CI run, with two C++ jobs each (`GATE_JOBS`), so the times are longer than on an
idle machine. Memory is the peak resident set of the largest process (`/usr/bin/time`), where
it was measured.

| group | tree | Verilator build | test runs | build and run memory | `make test-gate-<group>` | Icarus build and run | Icarus memory | `make test-gate-x-<group>` |
|---|---|---|---|---|---|---|---|---|
| `io` | `f15ef11` | 8.8 min | 27 s, 74 s, 64 s | not measured | passes | 78 s | 1.8 GB | passes |
| `gram` | `4c5259e` | 17.1 min | 29 s | 4.5 GB | passes | 85 s | 3.0 GB | passes |
| `apply` | `f15ef11` | 10.2 min | 50 s | not measured | passes | 77 s | 2.5 GB | passes |
| `filt` | `4c5259e` | 58.3 min, beside a CI run | 78 s | 8.8 GB | passes | 8.1 min, beside a CI run | 5.4 GB | passes |
| `sched` | `f15ef11` | 7.8 min | 14 s | not measured | passes | 132 s | 2.4 GB | passes |
| `demap` | `4c5259e` | 11.3 min | 58 s, 200 s, 112 s | 3.6 GB | passes | 72 s | 2.3 GB | passes |

The test runs are `mmse_layers`, then `admm_iters` and `dl_layers` where the group has them.
Every LLR, DL sample, completion entry and register read of the tests matched the model.

The first Icarus run from unknown state, with `mtr_cmem` and `mtr_admm` as netlists, failed:
the four lanes of `dl_ant_m_tlast` were unknown in every cycle after reset, because `mtr_io_dlq`
drove TLAST straight from its output register, which holds data and has no reset. The netlist of
`mtr_io` has the same flop. TLAST is now gated with the register's valid flag, which leaves every
transfer unchanged. No other unknown control output was seen, from a netlist or from an RTL unit.
