# Synthesis and layout

The design is synthesized with the OpenROAD flow scripts (ORFS) on the asap7 platform at the
320 MHz target clock (3,125 ps). Yosys reads the RTL through the slang frontend, OpenSTA times
the netlist at the slow (WC, SS 0.63 V 100 C) and fast (BC, FF 0.77 V 25 C) corners, and the
stock ORFS steps run the layout. Neither target runs in CI.

## Targets

| target | what it does |
|---|---|
| `make synth` | Synthesizes `SYN_TOP` (default `mtr_apply`) at `SYN_SIZE` (default `full`) and times the Yosys netlist with OpenSTA |
| `make pnr` | Runs the stock flow through `finish` on `mtr_top` at the layout size |

| variable | values | meaning |
|---|---|---|
| `SYN_TOP` | `mtr_apply`, `mtr_top` | top module |
| `SYN_SIZE` | `full`, `layout` | ANT=64, LAY=16, TEN=4 or ANT=8, LAY=4, TEN=4 |

Both targets copy `rtl/` to `build/syn/<top>_<size>/rtl` and run the flow there, so results,
reports and logs stay below `build/syn`. Every flow call takes `build/syn/flow.lock` and uses
four cores (`NUM_CORES=4`), so a second run waits for the first. The timing reports are in
`build/syn/<top>_<size>/logs/asap7/<top>_<size>/base/1_4_sta.log`.

## Files

| file | contents |
|---|---|
| `config.mk` | ORFS design configuration for both sizes |
| `constraint.sdc` | clock and port budgets |
| `common.tcl` | corner setup, model renaming and the path report shared by the two scripts below |
| `model.tcl` | times each modelled module alone and writes a Liberty model per corner |
| `sta.tcl` | times the netlist with the models in place of the modelled modules |
| `elab.ys` | structural checks of `make elab`, not part of this flow |

## Constraints

The clock `clk` has a period of 3,125 ps. Every other port gets an input or output delay of
1,560 ps (-max), so a register-to-register path across the block boundary gets half the period
on each side and the two budgets together stay within one period. The -min input delay (25 ps) is
below the fast-corner clock-to-Q of the asap7 flip-flops (about 40 ps measured), and the -min
output delay (-10 ps) makes each output hold for 10 ps after the edge at the receiver. There are no false paths or multicycle paths.

Before placement the reset nets are unbuffered, so recovery and removal checks are switched
off in the synthesis STA (`sta_recovery_removal_checks_enabled 0`). Every data pin is timed.

## Flow settings

We keep the team's ORFS settings (`SYNTH_HDL_FRONTEND = slang`, `SYNTH_ARGS = -noabc`, empty
`ADDER_MAP_FILE`, `CORNER = WC`, `CORNERS = WC BC`). Three settings were added:

- `SYNTH_SLANG_ARGS = --disable-instance-caching=false` lets identical instances share one
  module. Without it read_slang writes one module per instance, and ABC maps each of the 1,024
  complex multipliers separately (a first attempt had not finished the layout-size array after
  10 minutes).
- `SYNTH_HIERARCHICAL = 1` keeps the multiplier and tile modules, so each is mapped once.
- `SYNTH_MOCK_LARGE_MEMORIES = 1` cuts every RAM array over 4,096 bits to one row. The port
  logic and read register stay and are timed, but the array and its address decode are gone.
  We did not map the RAM wrappers to macros, because asap7 has only one-port fakeram and a
  single 32 x 46 register file, while most of the wrapper bits are in `mtr_sram_1r1w`.
  The one-port coefficient memory could be mapped to `fakeram7_256x256` (full size) or
  `fakeram7_64x256` (layout size) in a later step.

The full-size `mtr_apply` has about 7.1 million cells, which OpenSTA and OpenROAD cannot hold
in 24 GiB (about 4 KB per timed instance was measured at the layout size). The `synth` target
therefore builds only the Yosys netlist and skips the flow's `1_synth.odb`. At full size
(`SYN_STA_MODELS = mtr_cmul`) each `mtr_cmul` module is first timed alone and written as a
Liberty model with `write_timing_model`, and the full netlist is timed with the models. A model
keeps the input pin loads, the setup margins to the first register stage and the
clock-to-output delays, but it ignores the input slew. Paths inside `mtr_cmul` are in
`1_3_model.log`.

## Results

Figures are from `make synth` after synthesis, without placement or wire parasitics. Slack is
setup slack at the WC corner unless stated otherwise. Logic depth counts the combinational cells
between the launching register or port and the endpoint. A modelled `mtr_cmul` counts as one.

| item | `mtr_apply`, full | `mtr_cmul` alone |
|---|---|---|
| cells | 7,118,589 | 6,432 |
| cell area | 864,113 um² | 768 um² |
| worst setup slack, WC | -218.4 ps | +400.0 ps |
| worst setup slack, BC | -106.1 ps | +1,011.6 ps |
| worst internal setup slack, WC | +36.5 ps | |
| worst hold slack, BC | +15.0 ps | +33.5 ps |
| Yosys run time, peak memory | 14.5 min, 0.97 GB | |

The `mtr_apply` column was measured by `make synth` (its two OpenSTA steps were rerun by hand
with the target's commands after the netlist was built). The `mtr_cmul` column comes from the model
step of the same run (`1_3_model.log`). The OpenSTA run of the full array took 72 s and 2.7 GB.

### mtr_apply at full size

The 1,025 failing endpoints are all combinational paths from input ports to output ports, so
they fail only because of the 1,560 ps budget on each side. Every path that starts or ends at a
register inside `mtr_apply` meets timing.

| slack (ps) | depth | startpoint | endpoint |
|---|---|---|---|
| -218.4 | 5 | `cm_ap_rd_valid` | `ap_dm_hdr_valid` |
| -16.4 | 1 | `cm_ap_rd_data[0]` | `ap_dm_hdr[0]` |
| -16.4 | 1 | `cm_ap_rd_data[1000]` to `[1007]` (eight paths) | `ap_dm_hdr[1000]` to `[1007]` |

- `ap_dm_hdr_valid` is `ret_header`, decoded from `cm_ap_rd_valid`, `pf_busy` and
  `ret_count` in five levels without a register. `ap_dm_hdr` is `cm_ap_rd_data` passed
  straight through (one buffer level). Both should be registered in `mtr_apply`, or the demap
  side must capture them within its own budget at `mtr_top`.

The worst internal endpoints are the multiplier enables.

| slack (ps) | depth | startpoint | endpoint |
|---|---|---|---|
| +36.5 | 2 | `op_valid[2]` | `g_tile[0].u_tile/g_row[0].g_col[0].u_cmul/en` |
| +36.5 | 2 | `op_valid[2]` | `en` of nine more multipliers in `g_tile[0].u_tile/g_row[0]` |

- `op_valid[2]` reaches the enable of all 1,024 multipliers (about 175,000 flip-flops)
  through `in_valid | valid_s1` in each tile, two cells deep. A margin of 36.5 ps before any
  placement buffering is small for a net of that size. A registered copy of the enable per tile
  or per row would remove the risk.

Inside `mtr_cmul` the worst path runs from `a_im[1]` through the 12 x 16 array multiplier to
`im_re_s1[27]` with 25 levels and +400 ps of slack, with the 1,560 ps input budget applied.

### mtr_top at the layout size

`make synth SYN_TOP=mtr_top SYN_SIZE=layout` was started but had not finished within this
session. Yosys was still mapping the kept modules after 30 minutes (the last one reached was
`mtr_gram_norm`), so there are no figures for it yet.

## Layout

`make pnr` was queued behind that synthesis in the same background job and had not started
when this note was written. It reuses the layout-size Yosys netlist from `build/syn/mtr_top_layout`
and runs floorplan, placement, CTS, routing and finish with the large arrays cut to one row.

## Not run

- `mtr_top` was not timed at either size. The full-size run was not attempted.
- No run maps the RAM wrappers to fakeram macros. All figures have the large arrays cut to
  one row.
- Hold and recovery checks after CTS, and any timing with wire parasitics, come from `make pnr`.
