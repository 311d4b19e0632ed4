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
  stream with TDEST per tenant and a credit return per tenant.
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
  runs, deficit-weighted arbitration with reserved and slack classes and a
  stated wait bound, deadlines and aborts reported to the tenant only.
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
make test      # unit and top-level tests, prints "N passed, M failed"
make elab      # Yosys read_slang, no latch, loop, undriven or multi-driven net
make formal    # SymbiYosys proofs of the scheduler, the coefficient memory and the FIFO
make coverage  # line, branch and cover-point coverage at the layout size
make mutants   # deliberate one-line RTL faults, each on its own copy of rtl/
```

CI runs `.ci/run`, which installs what the flow needs and then calls
`make ci`. `make test` runs every top-level test at full size and again at
8 antennas and 4 layers (all but the four two-carrier latency tests, whose
carriers do not fit that size), with the formal checkers bound beside the
RTL ones. Longer runs are kept out of CI, which holds a shorter form of
each:

| target | runs | in CI |
|---|---|---|
| `make test-isolation` | all 200 isolation scenarios at 8 antennas, 4 layers, 4 tenants | 50 scenarios at that size and 2 at full size |
| `make test-throughput2-slot` | both two-carrier throughput cases over a whole slot of 14 symbols at full size | 4 symbols of each |
| `make coverage-full` | coverage with every unit testbench added | the top-level tests and four unit testbenches |
| `make synth` | every unit alone at full size, then `mtr_top` with the unit abstracts | not run |

## Measured results

Figures come from the make target named beside them, on the full build
(64 antennas, 16 layers, 4 tenants) unless stated.

| item | target | result | make target |
|---|---|---|---|
| last LLR after the first subcarrier, two 100 MHz MMSE carriers, 256-QAM, interleaved at the FFT rate, 10% TREADY low, 14 symbols | 11,400 cycles | 11,037 to 11,178 cycles | `make test-throughput2-slot` |
| the same, each symbol in one burst at one vector per cycle | 11,400 cycles | 10,964 to 11,128 cycles | `make test-throughput2-slot` |
| isolation: tenant B bit-identical to B alone, no deadline miss, every batch within the reserved-share bound (8 antennas, 4 layers) | 200 of 200 scenarios | 200 of 200, smallest margin to the bound 162 cycles | `make test-isolation` |
| one ADMM (K = 3) and one MMSE 100 MHz carrier, 10% TREADY low | 11,400 cycles | 11,151 to 11,230 cycles over three symbols | `make test` (admm_mmse_mix) |
| fixed-point MMSE symbol error against double precision, 2,000 i.i.d. Rayleigh 64x16 channels (bit-accurate model) | at least 38 dB below signal | 67.9 dB below signal | `make test-accuracy` |
| uncoded 64-QAM BER at 1e-3, fixed point against double precision, MMSE (bit-accurate model) | within 0.3 dB | 0.05 dB (5.86 dB against 5.81 dB) | `make test-accuracy` |
| the same for ADMM at K = 3 against double-precision ADMM | within 0.3 dB | 0.03 dB (5.85 dB against 5.82 dB); ADMM against MMSE +0.01 dB | `make test-accuracy` |
| fixed-point ZF precoder output against double precision, 2,000 channels | at least 38 dB below the output | 61.7 dB (worst point 55.0 dB); power within 0.001 dB of P | `make test-accuracy` |
| filter build, two carriers at 4-PRB bundles (138 groups), estimates back to back | ready within 64,000 cycles of the last estimate beat | 1,357 cycles after the last estimate beat, 39,590 after the first | `make test` (filter_build) |
| LDL throughput per group | at most 256 cycles | 236 cycles | `make test-mtr_ldl` |
| filter throughput per group, MMSE, ADMM and ZF | at most 300 cycles | 289 cycles | `make test-mtr_filt` |
| 16 layers, 256-QAM then 64-QAM, one vector per cycle | one vector per cycle | 2,304 vectors in 2,433 cycles | `make test` (throughput16) |
| smallest margin of a reserved batch to the wait bound, four tenants | no negative margin | 224 cycles | `make test` (reserved_wait) |
| deliberate one-line RTL faults (mutants) caught by the tests | every row killed or proved equivalent, at most two waived | 36 rows (30 drawn first, 6 added for `mtr_admm` and `mtr_dlout`): 28 killed, 5 proved equivalent by eqy, 2 waived, 1 left the table because its line is gone | `make mutants` |
| full-size timing at 320 MHz, slow and fast corners (asap7, no placement) | no negative slack | not complete: five of eleven units timed alone, `mtr_top` not timed; worst unit figure -775.3 ps (`mtr_sched`, port path) and -155.5 ps register to register; see known issues | `make synth` |

The RTL is bit-matched against the same model by the unit tests of
`mtr_gram`, `mtr_ldl`, `mtr_filt`, `mtr_apply`, `mtr_admm`, `mtr_demap` and
`mtr_dlout` (seeded Rayleigh groups) and by every top-level test, which
compares each LLR, each DL antenna sample and each completion entry of its
seeded jobs with the model. The accuracy figures themselves come from the
model alone.

## Known issues

Not built or not run yet:

- Full-size timing is incomplete. `make synth` times each unit alone and
  then `mtr_top` with the unit abstracts, but only five units have figures
  (`mtr_csr`, `mtr_sched`, `mtr_demap`, `mtr_io`, `mtr_cmem`), `mtr_top`
  has not been timed, and `mtr_gram`, `mtr_ldl`, `mtr_filt`, `mtr_apply`,
  `mtr_admm` and `mtr_dlout` have not been run on the current RTL (the
  `mtr_demap` figure predates the unmocked ADMM parameter array). The
  port paths found first (`mtr_io` ring write address -1,162.8 ps and
  egress room -355.9 ps at the fast corner, `mtr_sched` skip count
  -1,138.7 ps, `mtr_cmem` bank base -833.6 ps, `mtr_csr` DL readback
  -174.7 ps) are registered in the RTL now. Only `mtr_sched` has been
  re-timed: it still misses by 775.3 ps from `csr_ten_rst` to the DL skip
  count (19 levels) and by 155.5 ps on a 71-level register path between
  two tenants' DL job tables. The `mtr_cmem` bind answer stays a
  same-cycle port-to-port path by contract, which the half-period port
  budgets cannot hold at unit level. `syn/README.md` has the paths and
  their fixes. One flop in `mtr_io` misses the DL queue macro's hold by
  2.0 ps at the fast corner before clock-tree synthesis. `make pnr` has
  not been run.
- CI time is over its aim. `.ci/run` took 46.5 minutes on an 8-core
  machine (113 CPU minutes): lint, test and elab about 20 minutes against
  the ten-minute aim, and the mutant stage about 25, which on 2 cores comes
  to about 35 minutes against the 15-minute aim.
- Coverage, formal proofs and the SymbiYosys runs are not set up. The
  wait bound, the completion order and the reserved share are concurrent
  assertions in the bound checkers only.

Limitations:

- A batch shorter than about 33 vectors holds the array for REC_WORDS + 8
  cycles (33, or 39 with an ADMM side slot) but is charged the prefetch
  time P (26 or 32). The reserved share is therefore stated through the
  wait bound, not as a cycle count per symbol.
- The ingress backlog bound holds when each tenant's peak rate times a
  round of the other tenants fits in one batch. A 100 MHz tenant beside
  three others is outside it, and no closed bound is derived for that
  case.
- AUTO batches wait until the tenant's earlier ADMM batches have drained,
  because the record kind is known only after the prefetch.
- The EST deadline of a ZF bank is L(t - 1), the same instant as for the
  other kinds, one symbol earlier than the slot strobe minus the lead.
- At 8 antennas and 4 layers the scheduler spaces prefetches and first ops
  by the demapper's parameter latency, so a 12-vector batch takes 14 array
  cycles there. The spacing constants must follow any change of the
  demapper latency.
- The DL FIFO accounting in the scheduler assumes the fixed latency from a
  DL op to the FIFO, and a DL packet opens only while the FIFO room exceeds
  the tenant count.
- ZF regularization alpha is rounded to a whole LSB^2, so a small noise
  variance against a large transmit power gives pure ZF. Both 32-bit
  registers limit alpha to 16 x 2^32 / P, so strong regularization needs a
  small P, which the DL gain (at most 2) cannot make up at the output.
- The ZF transmit power is read by `mtr_gram` (for alpha) and by `mtr_filt`
  (for the normalization) at row 0 of each group. The two agree unless the
  register is committed between them.
- ADMM uses gamma = 1, and its penalty beta is the noise variance while the
  inverse includes any pivot-floor load, so on a floored group the
  iteration is not exactly the box-constrained problem. The final drain
  starts after the whole last iteration is written back.
- AUTO and ADMM counters also count groups that a soft reset later drops.
- Two mutants survive every test and are waived (the table allows two):
  M24 clears bit 71 of the filter's Q.64 variance, which only a variance of
  128 or more in the x scale reaches, and M26 drops the top bit of an
  imaginary part in one LDL product, which no test input drives that high.
- Test gaps: the new corner, ADMM and DL top-level tests run at full size
  only; reserved_wait does not observe the class of each batch directly;
  the scheduler unit test has no case for DL LENGTH and OVERFLOW errors or
  a DL soft reset (the top-level tests dl_soft_reset and dl_abort cover
  them); the `mtr_dlout` soft-reset window edge is not driven; the
  model's latency bound adds a 64-cycle pipeline allowance that the
  specification does not state.
- The host page's enable check (antenna and layer partition sizes) has no
  concurrent assertion.
- Area: the DL gains take about 16,000 flops in `mtr_csr` (shadow and
  committed), `mtr_dlout` about 24,000 for sums, reports and clip counters,
  and the ADMM side-slot buffers in `mtr_filt` about 12,000.
- Files past about 600 lines: `mtr_top.v` (1,267), `mtr_sched.v` (972) and
  `mtr_sched_ten.v` (884) are long mostly because of port declarations and
  instance connections; `mtr_ldl.v` (707), `mtr_csr.v` (681),
  `mtr_filt.v` (672) and `mtr_io.v` (646) are near the limit in logic.
- The six asap7 macro simulation models in `rtl/common/asap7/` repeat one
  shape, because each must carry the macro's own module and pin names.
