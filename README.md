# Monterosso-MIMO

Monterosso-MIMO is a massive-MIMO uplink detector and downlink precoder for a
64-antenna TDD radio unit shared by up to four operators (tenants). It is
written in Verilog-2005, with SystemVerilog only in the bound assertion
checkers, and targets one 320 MHz clock on ASAP7.

```
 est_s ──> mtr_gram ──> mtr_ldl ──> mtr_filt ──write──> mtr_cmem
  (H rows)  (Gram, H buffer, (LDL^H, pivot  (MMSE W, ADMM H^H    (partitions,
             norms, ranking)  floor, L^-1)    and A^-1, ZF P)     slot-tagged banks)
                                                                   │ prefetch
 ul_ant_s[4] ─> mtr_io ingress rings ──> mtr_apply (1,024 CMACs) <─┘
 lay_s ──────>         ^                  │ 16x64    │ tiles  │ 64x16
                       │ pops, batches    v          v  ^     v
                   mtr_sched          mtr_demap <─ mtr_admm  mtr_dlout
             (queues, admission,          │       (box, λ, u)    │
              deficit arbitration,        v                      v
              banks, deadlines)    mtr_io egress ──> llr_m   mtr_io DL FIFO ──> dl_ant_m[4]
 APB ──> mtr_csr (host page, one page per tenant, error logs, counters, irq)
```

## Features

- Four 512-bit antenna lanes in lockstep, a 512-bit channel-estimate stream,
  a 512-bit layer stream, four 512-bit DL antenna lanes, and a 512-bit LLR
  stream with TDEST per tenant and a credit return per tenant, shared
  among the tenants in proportion to their declared peak rates.
- Filter build per group: Gram matrix of the Hermitian upper triangle, block
  exponent, LDL^H with a pivot floor, triangular inversion, and one of three
  records with 12-bit mantissas and a shared exponent: the MMSE filter with
  the gain and error variance of every layer, the ADMM matched filter with
  A^-1 in a side slot, or the regularized ZF precoder normalized to the
  tenant's transmit power. AUTO banks choose MMSE or ADMM per group from the
  minimum pivot, within the tenant's ADMM budget.
- Coefficient memory of 8,192 x 1,024 bits in 32 sub-banks, per-tenant
  partitions checked on every access, two slot-tagged banks per tenant, so
  the UL tail of one slot and the DL head of the next run side by side.
- Apply array of four 16x16 complex MAC tiles in 16x64 (UL), 64x16 (DL) and
  four independent 16x16 tiles (ADMM), one vector per cycle, with active and
  shadow coefficient sets for full ops and for tile ops.
- ADMM infinity-norm detection with 1 to 8 iterations, two batch slots per
  tenant, every output inside the constellation box, and soft output from
  the LDL terms.
- Max-log demapping for QPSK to 256-QAM with TS 38.211 bit labels, a
  variance floor and 6-bit saturation.
- DL output with a per-antenna complex gain, rounding and saturation to
  16 bits, clip counters and per-antenna power reports.
- Per-tenant descriptor and completion queues, validation at push,
  admission against reserved array cycles in the interval where each job
  runs, deficit-weighted arbitration with reserved and slack classes, turns
  counted in array cycles (a signed turn credit per tenant, with a quantum
  taken from its reservation) and a stated wait bound, host-page checks of
  reservations, turn shares and ring sizes, deadlines and aborts reported
  to the tenant only.
- APB host page and one page per tenant with shadow configuration committed
  at slot strobes, error logs, counters and interrupts. The software view is
  `sw/mtr_regs.h`.

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the review record `doc/design_review.rst` and the
test plan `doc/verification.rst`. Synthesis is described in `syn/README.md`.

## Building and testing

```
make ci        # lint, test, elab, formal, coverage and mutants, as CI runs them
make lint      # Verilator -Wall and slang at both shipped sizes
make test      # unit and top-level tests, prints "N passed, M failed, K known failures"
make elab      # Yosys read_slang, no latch, loop, undriven or multi-driven net
make formal    # SymbiYosys proofs of the scheduler, the coefficient memory and the FIFO
make coverage  # line, branch and cover-point coverage at the layout size
make mutants   # deliberate one-line RTL faults, each on its own copy of rtl/
```

CI runs `.ci/run`, which installs what the flow needs and then calls
`make ci`. `make test` runs the top-level tests at full size and again at
8 antennas and 4 layers, with the formal checkers bound beside the RTL
ones. Four drain-turn tests (`arb_auto_late_mmse`, `arb_drain_reset`,
`arb_admm_cover` and `arb_drain_egress`), `reset_close_contention` and
the `isolation_drain` scenarios run at 8 antennas and 4 layers only. Eleven
tests run at full size only. The two-carrier tests `throughput2`,
`throughput2_burst`, `arrival_profiles`, `admm_mmse_mix`,
`dl_zf_beside_mmse`, `egress_share` and `interval_admm_mmse` have carriers
that do not fit the smaller coefficient memory, and so do the 273-PRB ADMM
and AUTO carriers of `admm_k1_gap`, `interval_admm_lone` and
`interval_auto_lone`. `arb_drain_job_end` needs an MMSE backlog that
outlasts two drain turns, more than the 2,048 ring entries and 16 queued
jobs hold at that size. Every build and run of `make test` shares `nproc` job slots
(`NUM`), the longest top-level tests first. `make ci` runs lint, test, elab
and formal side by side in those slots. Coverage then merges the data that
the test runs wrote, because the layout-size top and the unit testbenches
are built with coverage, and the mutants start from the full-size build and
the results of `make test`.

Builds are shared and cached within one run:

- The reference model is compiled once into `libmtr_model.a`, which every
  testbench, the model self-test and the accuracy programs link.
- The Verilator runtime objects come from ccache after the first build has
  compiled them. The sizes and the coverage hook reach only the testbench
  objects (`dv/sim.mk`), so that the runtime compiles alike in every build.
- The generated C++ is compiled at `-O1`. At `-Os`, the long functions of
  some unit builds took over a minute per file.
- A mutant copy starts from the objects of the unmutated build and compiles
  only the generated files that its fault changed. The full-size top is
  verilated without the DFG pass (`-fno-dfg`), which numbers its
  temporaries across the whole design and made many faults recompile
  every file.

A failing test listed in `dv/known_failures.txt` (name, a tab, the reason)
is recorded as XFAIL and fails neither `make test` nor `make coverage`,
which leaves its data out. Each listed test also stands in the known
issues below.

Longer runs are kept out of CI, which holds a shorter form of each:

| target | runs | in CI |
|---|---|---|
| `make test-isolation` | all 200 isolation scenarios, 100 of the four-tenant mix, 100 of the mix with ADMM load (`isolation_admm`) and 40 of AUTO and ADMM tenants beside an MMSE backlog (`isolation_drain`) at 8 antennas, 4 layers, 4 tenants, and 20 of the mix with ADMM load at full size | 50, 10, 10 and 4 scenarios at that size, 2, 1 and 2 at full size |
| `make test-isolation-admm-slot` | the 100 MHz tenant beside ADMM and AUTO load at K = 8 (`isolation_admm_load`, `isolation_admm_fast`) over a whole slot at full size | 3 symbols at both sizes |
| `make test-throughput2-slot` | both two-carrier throughput cases over a whole slot of 14 symbols at full size | 4 symbols of each |
| `make test-mix4-slot` | 100 + 40 + 40 + 20 MHz at peak load over a whole slot at full size (`mix4`) | 3 symbols at both sizes |
| `make model-lone` | the model's cycle simulation of every ADMM and AUTO job that a bank holds, alone and at the rated symbol beside an MMSE carrier, which gives the symbol lengths of the scheduling section | not run; `interval_admm_lone`, `interval_auto_lone` and `interval_admm_mmse` run three of its cases at the top level |
| `make coverage-full` | coverage with every unit testbench added | the top-level tests and five unit testbenches |
| `make synth` | every unit alone at full size, then `mtr_top` with the unit abstracts | not run |
| `make pnr` | layout of the units and sub-blocks of `PNR_RUNS`, then `make pnr-report` | not run |
| `make test-gate` | the layout-size netlists of the eleven units, in six groups inside the RTL of the others, with top-level tests in Verilator | not run |
| `make test-gate-x` | the same groups from unknown state through reset in Icarus | not run |

## Measured results

Figures come from the make target named beside them, on the full build
(64 antennas, 16 layers, 4 tenants) unless stated. The long targets
`make test-throughput2-slot` and `make test-mix4-slot` were not run again
after the turn credits changed the RTL. Their rows are from the tree
before, and only their short forms in `make test` ran on this one (four
symbols of `throughput2` at 11,042 to 11,119 cycles, three of `mix4`
below).

| item | target | result | make target |
|---|---|---|---|
| last LLR after the first subcarrier, two 100 MHz MMSE carriers, 256-QAM, interleaved at the FFT rate, 10% TREADY low, 14 symbols | 11,400 cycles | 11,027 to 11,174 cycles | `make test-throughput2-slot` |
| the same, each symbol in one burst at one vector per cycle | 11,400 cycles | 11,009 to 11,151 cycles | `make test-throughput2-slot` |
| isolation: tenant B bit-identical to B alone, no deadline miss, every batch within the reserved-share bound (8 antennas, 4 layers) | 200 of 200 scenarios | 200 of 200, smallest margin to the bound 2,739 cycles; also 100 of 100 of the four-tenant mix and 100 of 100 of the ADMM mix at 8 x 4, and 20 of 20 of the ADMM mix at full size (smallest margin 2,434 cycles) | `make test-isolation` |
| 100 MHz MMSE tenant beside 40 + 40 + 20 MHz tenants at ADMM and AUTO, K = 8, rings at the host page's smallest, 10% TREADY low, 14 symbols | no OVERFLOW, no deadline miss, the 100 MHz tenant exact | passes at full size, the only size the target runs, on the tree before the drain turns; ring peak of the 100 MHz tenant 179 of its bound 692 (ADMM on all three) and 119 of 704 (AUTO) | `make test-isolation-admm-slot` |
| 100 MHz DL-only ZF tenant beside a 100 MHz MMSE tenant draining 1,000 vectors, 10% TREADY low | ZF output identical to its run alone, no OVERFLOW | passes; layer-ring peak 79 of its bound 526 (61 alone) | `make test` (dl_zf_beside_mmse) |
| two 100 MHz tenants at 16 layers and 256-QAM, one with a consumer that returns a credit at most every 8 cycles | the other tenant identical to its run alone, no OVERFLOW | passes; its last LLR 8,529 to 8,536 cycles after the first subcarrier (8,511 to 8,515 alone) | `make test` (egress_share) |
| turn-credit arbiter: RSV 20, quantum one, debt, disable with admitted jobs, refused enable, ZF at the slot boundary, late AUTO charge, choice in the strobe cycle | each passes against the model and fails on the batch arbiter | 8 of 8 at both sizes | `make test` (arb_*) |
| drain turns: an AUTO tenant beside an admitted MMSE backlog that stays back to back longer than the drain bound | drain wait within the model's bound, LLRs exact, no deadline miss | 632 cycles against 2,320 at full size, 1,256 against 4,158 at 8 x 4 (8,900 and 8,120 before the drain turns) | `make test` (arb_auto_drain) |
| drain turns: late AUTO batch beside an MMSE tenant (8 x 4), a job end with both slots draining (full size) | within the model's bound | 584 against 3,657 (7,160 before); 341 against 4,590 (8,189 before) | `make test` (arb_auto_late_mmse, arb_drain_job_end) |
| ring at shifted round ends: 50 + 40 + 30 + 20 MHz at RSV 1,632, 1,312, 992 and 736 (one short quantum), rings at the host page's smallest, 10% TREADY low | no OVERFLOW, no deadline miss, peaks within the model's bound | passes at both sizes; peaks 96, 96, 96 and 61 of 445, 397, 348 and 298 at full size | `make test` (arb_shift_ring) |
| two ADMM carriers of 273 PRBs at K = 2 (RSV 5,700 each), 14 symbols | every admitted job OK | 28 of 28 OK, last LLR 10,083 to 10,119 cycles after the strobe, batch spacing median 72 against a charge of 72, ring peaks 497 and 524 of 1,005 | `make test` (admm_two_carriers) |
| one ADMM (K = 3) and one MMSE 100 MHz carrier, 10% TREADY low, MMSE reservation 3,776 beside 5,883 (with the drain and tile terms) | 11,400 cycles | 11,129 to 11,189 cycles over three symbols; ADMM ring peak 390 of its bound 891 | `make test` (admm_mmse_mix) |
| fixed-point MMSE symbol error against double precision, 2,000 i.i.d. Rayleigh 64x16 channels (bit-accurate model) | at least 38 dB below signal | 67.9 dB below signal | `make test-accuracy` |
| uncoded 64-QAM BER at 1e-3, fixed point against double precision, MMSE (bit-accurate model) | within 0.3 dB | 0.05 dB (5.86 dB against 5.81 dB) | `make test-accuracy` |
| the same for ADMM at K = 3 against double-precision ADMM | within 0.3 dB | 0.03 dB (5.85 dB against 5.82 dB); ADMM against MMSE +0.01 dB | `make test-accuracy` |
| fixed-point ZF precoder output against double precision, 2,000 channels | at least 38 dB below the output | 61.7 dB (worst point 55.0 dB); power within 0.001 dB of P | `make test-accuracy` |
| filter build, two carriers at 4-PRB bundles (138 groups), estimates back to back | ready within 64,000 cycles of the last estimate beat | 1,357 cycles after the last estimate beat, 39,597 after the first | `make test` (filter_build) |
| LDL throughput per group | at most 256 cycles | 236 cycles | `make test-mtr_ldl` |
| filter throughput per group, MMSE, ADMM and ZF | at most 300 cycles | 289 cycles | `make test-mtr_filt` |
| 16 layers, 256-QAM then 64-QAM, one vector per cycle | one vector per cycle | 2,304 vectors in 2,433 cycles | `make test` (throughput16) |
| smallest margin of a reserved batch to the wait bound, four tenants | no negative margin | 3,745 cycles against a bound of 3,803 after the batch is ready | `make test` (reserved_wait) |
| charge of a tenant at its reservation beside a tenant flooding short batches, three intervals | the model's job cost | 3,303 of 5,184 in every interval, equal to the model | `make test` (sched_flood) |
| 100 + 40 + 40 + 20 MHz at 256-QAM, ADMM on the 20 MHz tenant, 10% TREADY low, 3 symbols: ring peak of the 100 MHz tenant | within its bound of 778 | 131 entries | `make test` (mix4) |
| deliberate one-line RTL faults (mutants) caught by the tests | every row killed or proved equivalent, at most two waived | 39 rows (30 drawn first, 6 added for `mtr_admm` and `mtr_dlout`, M03, M14, M21 and M27 put back): 31 killed, 6 proved equivalent by eqy, 2 waived, 1 left the table because its line is gone | `make mutants` |
| full-size timing at 320 MHz, slow and fast corners (asap7, no placement) | no negative slack | `mtr_top` with the eleven unit abstracts of the earlier RTL: setup +106.0 ps WC and +942.8 ps BC, worst path between units +1,301.7 ps, hold +6.1 / +15.0 ps; every unit's register paths pass, also in `mtr_sched` (+916.1 ps), `mtr_csr` (+2,033.2 ps) and `mtr_io` (+1,002.3 ps) after the arbiter revision; port-to-port paths of five units fail only their half-period unit budgets, two macro holds miss at unit level; `mtr_top` not timed again (`syn/README.md`) | `make synth` |
| layout at 320 MHz, slow and fast corners (asap7, routed), units and sub-blocks at the layout size or 4 x 4, each corner with its own clock insertion at the ports | no negative setup or hold slack, every net routed, no router DRC violation | eight runs closed with the constraints of `871ce59`, each holding its unit's worst register path at the layout size (setup WC / BC, hold WC / BC, ps): `mtr_gram_zf_layout` (+1,148.3 / +1,376.9, +62.9 / +26.7), `mtr_apply_out_layout` (+27.5 / +862.4, +56.8 / +27.9), `mtr_demap_param_layout` (+1,136.1 / +1,385.8, +56.5 / +24.6), `mtr_ldl_scale_layout` (+10.3 / +868.1, +60.3 / +25.1), all four on the RTL of `2260ec2`, and `mtr_dlout_out_layout` (+843.4 / +1,218.9, +65.2 / +28.3) on the RTL of `7bc479a`, `mtr_csr_host_layout` (+801.1 / +1,168.1, +54.5 / +22.5) on the RTL of `a594157` with the port budgets of `6325460`, `mtr_dlout_lane_layout` (+1,147.6 / +1,371.4, +46.5 / +16.8) on the RTL of `a89af40`, 0 unrouted, 0 DRC; `mtr_admm_small` (+128.9 / +921.5, +47.2 / +18.9) on the RTL of `f15ef11`, and `mtr_filt_out_layout` (+203.2 / +953.7, +53.9 / +24.7) on the RTL of `fee3c2f`, which holds the earlier worst path of `mtr_filt` only; `mtr_cmem_layout` misses setup by 897.9 ps at WC (`19cd708`), `mtr_io_out_layout` and `mtr_sched_small` did not finish detailed routing in the memory of the machine, and `mtr_csr_host_layout` was not repeated after its file changed (`syn/README.md`) | `make pnr-report` |
| layout-size netlists of the units in six groups inside the RTL of the others, `mmse_layers` in every group, `admm_iters` and `dl_layers` beside `mtr_io`, `mtr_admm` and `mtr_dlout`, in Verilator | passes | all six groups pass (eleven units) on the current RTL (trees `f15ef11` and `4c5259e`) | `make test-gate` |
| the same groups from unknown state through reset in Icarus | every control output known from the first cycle after reset | all six groups pass, on the same trees | `make test-gate-x` |
| line and branch coverage of the RTL, layout-size top and five unit testbenches | 90% of lines and branches, every cover point of the test plan | 99.4% of lines, 98.8% of branches, every cover point (CI run on `444167a`) | `make coverage` |
| SymbiYosys proofs and covers at two tenants: scheduler completion order and ownership, arbitration and wait bound, coefficient-memory partition, bank starts and banks, FIFO | every proof passes | 18 of 18 (unbounded where stated, BMC depths in `doc/verification.rst`) | `make formal` |

The RTL is bit-matched against the same model by the unit tests of
`mtr_gram`, `mtr_ldl`, `mtr_filt`, `mtr_apply`, `mtr_admm`, `mtr_demap` and
`mtr_dlout` (seeded Rayleigh groups) and by every top-level test, which
compares each LLR, each DL antenna sample and each completion entry of its
seeded jobs with the model. The accuracy figures themselves come from the
model alone.

## Known issues

This is not release 1.0. A release also needs `make pnr` to close, which
it does not yet.

- With the drain term in the job cost two top-level mixes no longer fit a
  symbol interval: `four_tenants_admm` at the full size (the reservations
  that pass the share check sum to 11,703 against 11,400) and
  `isolation_admm_load` at the layout size (3,072 against 3,000). The host
  page refuses both mixes, and the tests keep their form.

- With two tile shadow sets an ADMM or AUTO batch still waits while the
  records of two other batches hold both sets, and the wait and
  reserved-share checks do not count such a cycle as offered. No bound
  covers the wait of an ADMM batch from its last matched-filter result to
  its first tile op behind another batch's iterations. One ADMM tenant
  alone gains nothing from the second set, because its next batch waits
  for the first tile op of its own batch before it, and its batch n + 2
  also for batch n's slot to drain: `admm_k1_gap` measures 96 cycles
  between first ops at K = 1 and at K = 2, against charges of 60 and 72
  (see `model-ring` below).
- The job cost does not count a tenant's own waits: its next ADMM batch
  waits for the first tile op of its previous batch and for the slot of the
  batch two before, and a batch of an AUTO bank waits for both of its slots
  to be idle. Admission can therefore admit a job that ends after its
  interval. The scheduling section gives the smallest `SYM_CYCLES` that
  keeps a tenant whose batches do not alternate with another tenant's
  inside its interval (`make model-lone`: 10,698 for ADMM and 25,774 for
  AUTO at the full size). At the rated 11,400 cycles the model ends 354 of
  1,741 admitted lone AUTO jobs with every group ADMM after the interval
  (at worst 4,746 cycles after it), 3 of 630 lone ADMM jobs at 8 antennas
  and 4 layers, and, beside an MMSE carrier of 273 PRBs, 8 of 32 ADMM and
  31 of 32 AUTO carriers. Three full-size tests show it at the top level:
  - `interval_admm_lone` passes: an ADMM carrier of 273 PRBs at K = 8
    (cost 10,023) ends 10,710 cycles after its strobe, 155.2 cycles a batch
    against 145.3 charged.
  - `interval_auto_lone` fails (known failure): the same carrier as AUTO at
    K = 2 with every group ADMM (cost 8,235) runs 180 cycles a batch
    against 119.3 charged and ends with DEADLINE after 63 of its 69
    batches.
  - `interval_admm_mmse` fails (known failure): an ADMM carrier of 264 PRBs
    at K = 6 with RSV 8,016, its cost, ends OK 8,769 cycles after its strobe
    alone, but beside an MMSE carrier of 273 PRBs with RSV 3,384 it ends
    with DEADLINE at 11,410, so the other tenant's load makes it miss its
    symbol. Its batch starts are 175 cycles apart on average against a
    charge of 120, because each batch also waits for the other tenant's
    batches at its turn.

  In both lone tests the tenant's antenna ring also fills at RATE 255, and
  the feeder holds the last vectors back (689 and 1,314 cycles). A stream
  that cannot be held back would overflow the ring, and the host page
  accepts the setting. This has not been checked against the ring-size
  rule of the host page. A mend of the cost needs
  a charge for these waits or other batch rules, and an independent review
  of the changed plan.
- Whether a tenant's packet is kept at its soft reset follows its close
  report, and close reports of all tenants leave one per cycle, so by the
  specification another tenant's report in the same cycle can push it into
  the reset cycle and the packet is then discarded with RESET.
  `reset_close_contention` (8 x 4) makes term closes of three tenants meet
  the vector close of the reset tenant, and the reverse, with the reset
  around the last cycle that keeps the packet. In 104 runs no outcome
  differed from the runs where the closes do not meet, and the entry and
  the packet agreed in every run. The test sees closes only at the ports,
  so it does not show that two reports fell in one cycle. The
  specification leaves open the cycle of an EST post at the reset.
- The existing reset tests state their reset outcomes themselves instead
  of taking them from the model's soft reset functions, which only the new
  reset tests use. No test drives a `csr_ten_rst` pulse without
  `csr_ten_in_rst`, which `mtr_csr` never does.
- The scheduler checker's `a_share_occupancy` fires when two `sym_stb`
  pulses come one or two cycles apart, because the interval is then too
  short for a tenant without requests to count as lapsed. Strobes are a
  symbol apart in use, and `admit_strobe_charge` leaves 20 cycles between
  the strobes it places.
- Most of the newest top-level tests take the same schedule at every seed,
  since the seed draws only their data, so a seed sweep adds no
  interleaving for them. Only `arb_disable_live`, `arb_drain_egress`,
  `arb_shift_ring`, `hold_order` and `isolation_drain` change their
  schedule with the seed. At full size `hold_order` shows the case it
  checks with little margin (one or two meeting drain turns at 123 of 200
  seeds), so a change of the scheduler can move its fixed seeds into later
  slots.

Not built or not run yet:

- Layout (`make pnr`) does not pass, so `make pnr-report` fails. At the layout size `mtr_top`
  has 1,632,440 cells, so every unit is laid out whole, at 4 antennas and 4 layers or as a
  sub-block that holds its worst register path at the layout size (`syn/README.md`, "What is
  laid out"). `PNR_RUNS` now names a run for every unit. Nine runs closed (table above); the
  misses, each with its best figure:
  - `mtr_cmem_layout` misses setup at WC by 897.9 ps on the combinational bind and claim answer
    (run on `19cd708`). A mend that keeps the bank table in `mtr_cmem`, exports its registers
    and evaluates the answer rule in `mtr_sched` too reached +26.7 ps after global routing and
    +598.7 ps in the full-size unit synthesis, but the testbench and the formal tasks of
    `mtr_sched` were not brought to its ports in time, so it is not on this tree.
  - `mtr_sched_small` (86,714 cells) and `mtr_io_out_layout` (floorplanned at 25% so that its
    96 egress macros fit) were killed by the kernel in detailed routing at 20.9 and 23.6 GB.
    Global routing met setup (+26.9 ps for `mtr_sched_small` on the RTL with its own soft reset
    copy) and hold. Neither has finished on this machine, and `mtr_sched` still has its soft
    reset port-to-port path (below).
  - In `mtr_filt` the unit synthesis of the current RTL puts the worst register path into
    `mtr_filt_inv` (`pipe_i` to `u_intf/tau_s0`, +965.2 ps), which no run holds;
    `mtr_filt_out_layout` closed and holds the worst path of the earlier RTL. The filter
    buffer macros are in no run.
  - `mtr_csr_host_layout` closed on `a594157`; `mtr_csr_host` has gained one output since and
    the run was not repeated.
- Two port contracts still make a path from an input port to an output port, which fails the
  half-period budgets of a unit run and is timed at `mtr_top` only: the bind and claim answers
  of `mtr_cmem` (-669.8 ps at WC in the full-size unit synthesis) and the soft reset gating of
  the op valids and push answer of `mtr_sched` (-246.9 ps). `make elab` reports both as known
  failures and fails on any other such path. The paths of `mtr_io`, `mtr_filt` and `mtr_gram`
  are gone: the soft reset reaches `mtr_io` and `mtr_filt` a cycle ahead and each registers its
  own copy, `mtr_filt` applies the write collision rule itself, and `mtr_top` gates the stream
  TREADYs with the synchronized reset. `mtr_io`, `mtr_filt` and `mtr_cmem` were not synthesized
  at full size again after these changes.
- `mtr_sched`, `mtr_csr` and `mtr_io` were synthesized again at full size
  after the arbiter revision, and every register path of each passes at
  both corners (`syn/README.md`). `mtr_apply` was not, and `mtr_top` has not
  been timed with the new abstracts. The job-start flag that the prefetch of
  `mtr_apply` now carries to the record header and to the first DL vector
  has been synthesized at the layout size only (`syn/README.md`, "What is
  laid out").
- `make synth` takes hours on a loaded machine (about 35 minutes of ABC for
  `mtr_ldl` and `mtr_gram` alone, and `mtr_filt` longer), so the whole run
  does not fit the 90 minutes we aimed at with `make -j2 synth`.
- ABC maps the same multiplier differently from run to run (724 or 794 um²
  for `mtr_cmul`, a 9% spread of `mtr_apply`'s area and 60 ps of its
  worst slack). The operand paths of `mtr_apply` keep 166 ps of margin
  before placement, and one `io_ap_lvec` bit reaches 64 multipliers.
- CI time: a fresh-clone `.ci/run` with an empty HOME on `444167a` (later
  commits touch only documents), on eight cores beside one formal job of
  other work, passed: 346 passed, 0 failed, 5 known failures, formal 18 of
  18, mutants as in their table, 99.4% of lines and 98.8% of branches
  covered and every cover point hit, in 26 minutes of wall time. An
  earlier run on `a416d94` with nothing beside it took 16.6 minutes and 92
  CPU minutes. Peak memory was not measured. It was not run on two cores. From the CPU
  time a two-core run should take about 50 minutes, within the 75 we aim
  at. The deepest BMC of `mtr_sched_issue` takes 6.5 minutes of it (9 to 11
  under load, time-out 20 minutes).
- Formal: the whole scheduler is proved only to a bound. With the full
  environment `mtr_sched/bmc` ends at depth 16 (admissions, aborts and
  activations, no array op). Array, tile and DL ops and UL and DL OK
  completions are reached only under the harness of the deep runs, which
  fixes the settings and the neighbours' answers and lets tenant 0 push at
  most two one-PRB jobs. There the BMC holds to depth 48 when the first
  job is an ADMM UL or a DL job (24 with both jobs, the strobes and the
  hard reset free), and the covers reach a UL and a DL op at step 32, an
  ADMM tile op at step 33 and UL and DL OK completions at step 47. Soft
  resets, receive reports, demapper output, prefetch faults and pushes of
  a second tenant stay out of those runs, so their effect on the
  completion order is proved only to depth 16. The arbiter's credit and
  wait properties are proved by BMC only (depths 36 and 28, at quanta of 1
  and 16), the no-idle rule and the round end in the choice cycle without a
  bound, and the wait bound in its full form, with the tile-op term, is
  checked only in simulation. The environments assume the
  neighbours' contracts (reset timing, prefetch within P_A, at most four
  bank references per tenant, held settings), and the binds use internal
  signal names. `make formal` takes 10 minutes of wall time at
  `FORMAL_JOBS=2` on a loaded machine (17.6 task minutes), most of it the
  arbiter's credit and wait runs.
- Coverage is measured at the layout size, so code that only the full
  size builds (the 32 cmem sub-banks, for example) is not measured except
  in `mtr_demap`.

Limitations:

- The bank start that `mtr_cmem` returns with a claim or bind follows the
  host partition one cycle late, and the admitted jobs of a disabled tenant
  still run. The host must let a tenant's jobs drain before it moves the
  tenant's partition. The partition check of every access is not affected.
- The ring check of the host page covers a tenant whose batches cost one
  array cycle per vector. A tenant at ADMM, AUTO or short groups needs more
  ring of its own (microarchitecture, ingress backlog), which the host must
  give it, and otherwise only that tenant's ring can overflow. The
  top-level tests check the ring peaks of ADMM and AUTO tenants against the
  model's bound with that own ring and the drain turns.
- At 8 antennas and 4 layers four tenants fit the 2,048 ring entries up to
  about 120 MHz in all, so the layout-size forms of `mix4`,
  `isolation_mix`, `isolation_admm` and the ADMM-load tests run half the
  carriers at half the rates.
- With 16 layers and 256-QAM on all four tenants the egress rule of the
  stream specification asks for more than the 4,096 beats of egress (4,416
  for 100 + 40 + 40 + 20 MHz, 4,632 for four 50 MHz), so a tenant's batches
  can then wait for egress room at its share of `llr_m`. The host page
  does not check the egress rule, because a tenant's beats per symbol come
  from its jobs, and an undersized partition delays only that tenant.
- Drain turns give an ADMM or AUTO tenant the demapper cycles that its
  drains need (interface specification, "Drain turns"). Before them an
  AUTO tenant's drain waited 8,900 cycles at full size (8,120 at 8
  antennas and 4 layers) behind an admitted MMSE backlog, against drain
  bounds of 2,365 and 4,203. `arb_auto_drain`, `arb_auto_late_mmse`,
  `arb_drain_job_end`, `arb_drain_reset`, `arb_drain_egress`,
  `arb_admm_cover` and the `isolation_drain` scenarios cover them.
- An AUTO UL job is costed with the largest ADMM budget of any bank it may
  bind (interface specification, "ADMM budgets of AUTO jobs"), so a lowered
  `CFG_ADMM_BUDGET` lowers the cost of the tenant's AUTO UL jobs only once
  its AUTO banks of the higher budget are claimed again or cancelled. An
  AUTO EST job does not start within seven cycles of an AUTO UL push of its
  tenant.
- A drain turn chosen after `sym_stb` is charged to the deficit of the
  next interval, although admission counted it in the interval of its
  job, so that interval's reserved share can fall short by up to two drain
  turns (96 cycles at the full size). No test measures it.
- The issue stage lets at most one drain turn wait behind the current item,
  and the specification states that current item and turn together hold
  at most `PF_LEAD` + 1 slots. The checkers assert the wait bound and the
  choice spacing, but no assertion checks that sum directly.
- `model-ring` fails (known failure). An ADMM K = 3 carrier (RSV 5,883)
  beside an MMSE tenant (RSV 3,776) that pushes without pause peaks at
  1,118 ring entries in the model's cycle simulation, against the model's
  bound of 891 from the own extra ring. Its next-but-one batch waits for
  the first tile op of its own older batch and for its older slot to drain
  on the next batch's tile ops, so it is never ready at its own choice
  point, and each of these waits lets a batch of the other tenant in. Its
  jobs then issue their last op up to 11,324 cycles after their strobe and
  send their last vector at 11,570. The own extra ring counts no such wait for ADMM
  tenants.
- The ring bound of the host page holds at every round-end shift for a
  tenant at one array cycle per vector: a quantum of 24 or more (RSV of
  768 or more) never has its raise cut, and a shorter quantum passes the
  share check only at twice its rate (microarchitecture, ingress backlog).
  The own extra ring of an ADMM or AUTO tenant whose quantum is below half
  its batch charge counts its turns at half a quantum, which is the worst
  case, so the 40 MHz ADMM and AUTO examples need more ring than before.
  The host page applies the doubled check, and `arb_shift_ring` passes at
  both sizes: the 20 MHz tenant at quantum 23 and RATE 21 is refused, and
  with full 50, 40, 30 and 20 MHz carriers at RSV 1,632, 1,312, 992 and 736
  every push is admitted, there is no overflow and no deadline miss, every
  LLR is as in the model and every ring peak is within its bound.
- The wait bound of the turn credits is looser than the round-robin bound
  it replaces: the first op of a ready batch follows within 1,287 cycles at
  the full size without ADMM load, where the round-robin bound gave 288.
  The latency allowances of the top-level tests use the new bound.
- AUTO batches wait until the tenant's earlier ADMM batches have drained,
  because the record kind is known only after the prefetch.
- The EST deadline of a ZF bank is L(t - 1), the same instant as for the
  other kinds, one symbol earlier than the slot strobe minus the lead.
- At 8 antennas and 4 layers the scheduler spaces prefetches and first ops
  by the demapper's parameter latency, so a 12-vector batch takes 14 array
  cycles there, which the batch cost (SPAN) charges. The spacing constants
  and SPAN must follow any change of the demapper latency.
- The DL FIFO accounting in the scheduler assumes the fixed latency from a
  DL op to the FIFO, and a DL packet opens only while the FIFO room exceeds
  the tenant count.
- ZF regularization alpha is rounded to a whole LSB^2, so a small noise
  variance against a large transmit power gives pure ZF. Both 32-bit
  registers limit alpha to 16 x 2^32 / P, so strong regularization needs a
  small P, which the DL gain (at most 2) cannot make up at the output.
- ADMM uses gamma = 1, and its penalty beta is the noise variance while the
  inverse includes any pivot-floor load, so on a floored group the
  iteration is not exactly the box-constrained problem. The final drain
  starts after the whole last iteration is written back.
- Two mutants survive every test and are waived (the table allows two):
  M24 clears bit 71 of the filter's Q.64 variance, which only a variance of
  128 or more in the x scale reaches, and M26 drops the top bit of an
  imaginary part in one LDL product, which no test input drives that high.
- Test gaps: at 8 antennas and 4 layers the four two-carrier latency
  tests do not run (their carriers do not fit the coefficient memory), and
  tests with layer steps check fewer layers; the model has no latency
  bound for ADMM and AUTO jobs, whose results drain without a fixed
  latency, and it does not guard its own arrays against a descriptor
  larger than the build; cfg_auto_count_reset accepts three or four
  written groups, because no port shows when a header word is accepted.
- A tenant whose consumer never returns credits keeps its egress range
  (and its `EGR_BASE`, `EGR_SIZE` and `RATE`) for good, because its kept
  packets or its owed RESET beat never leave. Only `rst_n` frees it. Its
  array share and its other partitions are free once it is disabled and
  its jobs have ended.
- A tenant can be chosen in the first cycle of its soft reset, and that
  batch is dropped like any batch chosen but not started.
- A `mtr_admm` tile op can still issue in the cycle of its tenant's soft
  reset pulse, which costs one array cycle (its result is dropped). Gating
  the issue with the pulse puts the reset on `adm_sch_tile_next` and on the
  state memory enables, a path that failed timing before.
- Area: the DL gains take about 16,000 flops in `mtr_csr` (shadow and
  committed), `mtr_dlout` about 24,000 for sums, reports and clip counters,
  and the ADMM side-slot buffers in `mtr_filt` about 12,000.
- Files past about 600 lines: `mtr_top.v` (1,185 non-blank lines) is
  port declarations and instance connections. The scheduler files
  `mtr_sched_jobs.v` (780), `mtr_sched_ten.v` (710), `mtr_sched.v` (680),
  `mtr_sched_ul.v` (644) and `mtr_sched_admit.v` (612) declare their ports
  after the include files, two lines per port. Without the port
  declarations every RTL file but `mtr_top.v` is under 540 lines.
- The six asap7 macro simulation models in `rtl/common/asap7/` repeat one
  shape, because each must carry the macro's own module and pin names.
