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
| `make pnr` | runs the stock flow through `finish` on `mtr_top` at the layout size |

| variable | values | meaning |
|---|---|---|
| `SYN_TOP` | a unit, or `mtr_top` | top module of `synth-unit` |
| `SYN_SIZE` | `full`, `layout` | ANT=64, LAY=16, TEN=4 or ANT=8, LAY=4, TEN=4 |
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
the shared 8-core machine, most of them with a load average of 12 to 24, so they are slower
than on an idle machine by an unknown factor.

| unit | wall time | peak memory | of which |
|---|---|---|---|
| `mtr_apply` | 41 to 60 min | about 4.1 GB | Yosys 24 to 36 min (1.4 GB, 80% ABC), STA and abstracts 16 to 20 min |
| `mtr_io` | 35 min | | Yosys 11 min, STA and abstracts 23 min |
| `mtr_dlout` | about 40 min | | Yosys 20 min, STA and abstracts 20 min |
| `mtr_ldl` | 38 min | 1.2 GB in Yosys | Yosys 34 min, most of it ABC on the `mtr_ldl` module |
| `mtr_gram` | 28 min | 1.4 GB in Yosys | Yosys 23 min |
| `mtr_filt` | FILT_TIME | | most of it ABC on `mtr_filt_inv` and `mtr_filt_prod` |
| `mtr_demap` | 24 min | 1.4 GB | |
| `mtr_admm` | 12 min | | |
| `mtr_cmem` | 10 min | 0.7 GB | |
| `mtr_csr` | 8 min | 1.2 GB | |
| `mtr_sched` | 5 min | 2.3 GB in Yosys | |
| `mtr_top` | 1 to 4 min | 0.8 GB | Yosys 18 s, STA with the eleven abstracts |

The largest single process is the OpenSTA step of `mtr_apply` at about 4.1 GB, so
`make -j2 synth` stays below 8 GB. The units add up to about five hours one after another at
this load, and `make -j2 synth` takes about two and a half, with `mtr_apply` and `mtr_filt` on
the critical path. It does not fit the 90 minutes we aimed at.

## Files

| file | contents |
|---|---|
| `config.mk` | ORFS design configuration for both sizes |
| `constraint.sdc` | clock and port budgets |
| `common.tcl` | corner setup, netlist clean-up, the checked link and the reports shared by the two scripts below |
| `model.tcl` | times each `mtr_cmul` variant alone and writes a Liberty model per corner |
| `sta.tcl` | times the netlist with the models and abstracts in place, and writes the unit abstract |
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

The full-size design contains 1,102 `fakeregfile_128x64`, 32 `fakeregfile_64x64` and 128
`fakeram7_256x256` (read_slang elaboration of `mtr_top` with the define):

| unit | array | depth x width | macros |
|---|---|---|---|
| `mtr_io` | antenna ingress ring | 2,048 x 2,048 | 512 `fakeregfile_128x64` |
| `mtr_io` | egress banks (two) | 2,048 x 517 each | 288 `fakeregfile_128x64` |
| `mtr_io` | layer ingress ring | 2,048 x 512 | 128 `fakeregfile_128x64` |
| `mtr_io` | downlink queue | 64 x 2,048 | 32 `fakeregfile_64x64` |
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

Every row comes from `make synth-unit SYN_TOP=<unit>` at full size (also run by `make synth`).

| unit | cells | area (um²) | setup WC (ps) | setup BC (ps) | internal setup WC (ps) | hold WC (ps) | hold BC (ps) |
|---|---|---|---|---|---|---|---|
| `mtr_csr` | 147,464 | 20,153 | -174.7 | -82.4 | +1,719.7 | +6.1 | +15.0 |
| `mtr_sched` | 102,460 | 14,099 | -775.3 | -377.7 | -155.5 | +6.1 | +1.1 |
| `mtr_demap` (see below) | 234,524 | 30,597 | +1,210.1 | +1,395.0 | +1,618.3 | +7.6 | +17.1 |
| `mtr_io` | 217,071 | 262,714 | -1,162.8 | -355.9 | +262.1 | +6.1 | -2.0 |
| `mtr_cmem` (see below) | 80,485 | 359,424 | -833.6 | -395.0 | +2,246.6 | +6.1 | +15.0 |

The `mtr_demap` row was measured with its ADMM parameter array (`admm_set`, 8 x 672) still
cut to one row by the memory mocking that the flow used then. `mtr_gram` and `mtr_ldl` stopped
in that version with a Yosys assertion in `memory_map` on their mocked accumulator arrays. Both
failures led to the current setting (no mocking), with which they have not been rerun yet.

Not run yet: `mtr_gram`, `mtr_ldl`, `mtr_dlout`, `mtr_admm` and `mtr_filt` (whose inverse
module is still to be split by its owner), and the `mtr_demap` rerun without mocking. The run of
`mtr_apply` on the merged RTL (registered header) was stopped in ABC after 26 minutes on a
loaded machine, so there is no current figure for it. The last figures, from the RTL before the
header change and without macros, are in the project README.

### Failing paths

Every failing path but one starts or ends at a port, so it fails only against the half-period
budgets, and it must be fixed in the unit that owns it or checked at `mtr_top` with the
abstracts. The exception is the internal path of `mtr_sched` below.

The rows of `mtr_io`, `mtr_cmem` and `mtr_csr` are from before their fixes (described below),
which are in the RTL and have not been re-timed yet. The `mtr_sched` rows are from the run after
its skip fix.

| unit | slack WC / BC (ps) | depth | startpoint | endpoint |
|---|---|---|---|---|
| `mtr_io` | -1,162.8 / | 20 | `sch_io_rx_act[1]` | `waddr_in` of the antenna ring macros in row 13 |
| `mtr_io` | / -355.9 | 15 | `csr_host_egr_size[40]` | `io_sch_egr_room[41]` and up |
| `mtr_sched` | -775.3 / -377.7 | 19 | `csr_ten_rst[2]` | `sch_io_lskip_cnt[9]`, `sch_io_lskip_valid` |
| `mtr_sched` (internal) | -155.5 / | 71 | `g_ten[2].u_ten/u_dl/job_taken[17]` | `g_ten[0].u_ten/u_dl/debt[10]` and up |
| `mtr_cmem` | -833.6 / -395.0 | 18 | `sch_cm_bind_tenant[1]` | `cm_sch_bind_base[12]`, `cm_sch_claim_base` |
| `mtr_csr` | -174.7 / -82.4 | 5 | `penable` | `csr_dlo_rd_valid` |
| `mtr_csr` | -41.3 / | 2 | `paddr[9]`, `paddr[13]`, `paddr[2]` to `[7]` | `csr_dlo_rd_sel`, `csr_dlo_rd_tenant`, `csr_dlo_rd_ant` |

- `mtr_io`, antenna ring write address. The address is computed from the scheduler's
  `sch_io_rx_act` in the same cycle, and 1.9 ns of the path is unbuffered fan-out in the RAM
  wrapper: the row decode (`AND5x1`, 39 loads, 1,107 ps) and the gated address of row 13
  (`AND2x2`, 32 macros, 806 ps). Placement buffering should remove most of the wrapper part. The
  unit should still register the write address (or `sch_io_rx_act`) before the ring, because
  the remaining 15 levels already use most of the input budget. Before the per-row gating in
  the wrapper, one address net loaded all 512 ring macros and `mtr_io` failed by 15,064 ps.
  Both rings are now written from a register stage one cycle after the beat, and a pop of that
  entry in the same cycle is forwarded from the stage.
- `mtr_io`, egress room. `io_sch_egr_room` was computed from the host configuration without a
  register. The room now uses a registered copy of the egress partition size.
- `mtr_sched`, skip count. The old worst path ran from `io_sch_avail` through `skip_room` in
  `mtr_sched_ul` and the skip arbiter to `sch_io_skip_*` (-1,138.7 / -533.4 ps, 28 levels). The
  skip now uses a registered copy of the occupancy, and that path is gone. The same skip logic
  in the downlink instance (`u_dl`) still has `csr_ten_rst` on its request through `in_reset`,
  which now leads the list on `sch_io_lskip_*`. Registering the reset term needs the ring
  position `cons_pos` to ignore a skip in the reset cycle, and that is not done yet.
- `mtr_sched`, internal. The 71-level path from `job_taken` of one tenant's downlink instance
  to `debt` of another is the only failing register-to-register path so far. The run is the
  first on the RTL with the downlink scheduling merged, and the path has not been analysed yet.
- `mtr_cmem`, bind and claim responses. The partition start of the requested tenant and bank
  was computed in the cycle of the request. Each bank's start is now kept in a register that
  follows the host partition one cycle later, so only a multiplexer is left on the path. The
  answer is still combinational from the request, as the port contract requires, so the unit
  keeps some negative slack against the two half-period budgets.
- `mtr_csr`, downlink gain read. The APB decode drives the read port of the `mtr_dlout` gain
  table directly. The read request is now registered in `mtr_csr`, and the APB read of a DL
  counter completes one cycle later.

At BC, flip-flops that drive a macro data pin directly miss the 50 ps macro hold time by up to
2.0 ps (`u_dlpkt/vec_data` to `wdata_in` of the downlink queue in `mtr_io`) or pass with 1.1 ps
(`chg_wdata` in `mtr_sched`). The clocks are ideal here, and hold repair after clock tree
synthesis in the layout flow inserts the delay.

The `mtr_cmem` row was measured at commit `b712897`, before the merge of the ADMM and downlink
work and before the per-row address gating. The `mtr_cmem` sources did not change in that merge,
and each coefficient sub-bank has one row of macros, so the gating adds one gate before the
address pins.

### mtr_top

`make synth-top` runs to the end. The `mtr_top` netlist holds the eleven units as black boxes
and the reset synchronizer (16 cells of its own), and OpenSTA links every unit to its abstract.
Not every unit had a current abstract yet, so the figures below come from a trial run,
`make synth-top SYN_ABSTRACT_DIR=build/syn/abstract_trial SYN_STALE_OK=1`, which exited with an
error as it must:

| unit | abstract used |
|---|---|
| `mtr_apply`, `mtr_io`, `mtr_csr`, `mtr_cmem`, `mtr_demap`, `mtr_ldl` | `make synth-unit` at the RTL of this tree (RTL record matches) |
| `mtr_sched` | `make synth-unit` at commit `6cb578e`, before the scheduler split (stale, ports unchanged) |
| `mtr_admm` | `make synth-unit` at a later RTL of `rtl/admm` (stale, ports unchanged) |
| `mtr_gram`, `mtr_filt`, `mtr_dlout` | port-only stand-ins (20 ps setup, 60 ps clock to output), a flow test only |

| run | cells | area (um²) | setup WC (ps) | setup BC (ps) | hold WC (ps) | hold BC (ps) |
|---|---|---|---|---|---|---|
| `make synth-top`, trial abstracts | 8,816,886 (eight units) | 1,732,788 (eight units) | -21.1 | +942.8 | +6.1 | +15.0 |

The cells and area are the sum of the Yosys figures in the RTL records, so they leave out the
three stand-ins. Slack covers every endpoint, the paths into and out of the stand-ins included,
but only the paths between real abstracts are figures of the design.

The worst setup paths between two real abstracts at WC (`WORST 20 UNIT CROSSINGS` in the log):

| slack WC (ps) | launch | capture |
|---|---|---|
| -21.1 | `u_io/io_sch_dlq_room[1]` (929.6 ps after the clock) | `u_sched/io_sch_dlq_room[1]` (2,216.5 ps to its register) |
| +612.5 | `u_csr/csr_ten_rst[2]` | `u_admm/csr_ten_rst[2]` |
| +616.0 | `u_csr/csr_ten_in_rst[3]` through `u_sched` to `sch_io_rd_valid` | `u_io/sch_io_rd_valid` |
| +617.3 | `u_csr/csr_ten_in_rst[1]` | `u_sched/csr_ten_in_rst[1]` |
| +667.6 | `u_sched/sch_io_rd_tenant[1]` | `u_io/sch_io_rd_tenant[1]` |
| +795.8 | `u_admm/adm_sch_slot_busy[2]` | `u_sched/adm_sch_slot_busy[2]` |
| +831.1 | `u_apply/ap_sch_pf_tready` | `u_sched/ap_sch_pf_tready` |
| +1,697.4 | `u_io/io_ap_lvec[211]` | `u_apply/io_ap_lvec[211]` |
| +1,861.5 | `u_sched/sch_cm_bind_valid` through `u_cmem` to `cm_sch_claim_base[6]` | `u_sched/cm_sch_claim_base[6]` |

The one failing crossing is the downlink queue room: `mtr_io` computes `io_sch_dlq_room` from
`dl_taken` without a register, and `mtr_sched` takes it through deep logic to its register.
`mtr_io` meets its output budget on this net, but the part in `mtr_sched` exceeds the 1,560 ps
input budget by 650 ps. That part comes from the `mtr_sched` abstract before the scheduler
split, and the path must be timed again with the current one. The combinational bind and claim answer of `mtr_cmem` (from
`sch_cm_bind_*` to `cm_sch_claim_base`) passes with +1,861.5 ps or more at `mtr_top`, although
`mtr_cmem` fails its own port budgets on it (-740.7 ps). The worst setup path at BC is from the
input port `dl_ant_m_tready[1]` (+942.8 ps), and the worst hold paths are the input ports at the
25 ps minimum input delay (+15.0 ps at BC). Between real abstracts the worst hold at BC is
+52.2 ps (`u_apply/ap_dm_x[510]` to `u_admm`), which the abstracts may overstate (see
"Accuracy of the abstracts").

## Layout

`make pnr` runs the stock flow through `finish` on `mtr_top` at the layout size, with the same
macro mapping. It was not run for these figures.
