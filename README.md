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
make ci        # lint, test, elab and mutants, as CI runs them
make lint      # Verilator -Wall and slang at both shipped sizes
make test      # unit and top-level tests, prints "N passed, M failed"
make elab      # Yosys read_slang, no latch, loop, undriven or multi-driven net
make mutants   # deliberate one-line RTL faults, each on its own copy of rtl/
```

CI runs `.ci/run`, which installs what the flow needs and then calls
`make ci`. Two longer runs are kept out of `make test`, which holds a
shorter form of each:

| target | runs | in `make test` |
|---|---|---|
| `make test-isolation` | all 200 isolation scenarios at 8 antennas, 4 layers, 4 tenants | 50 scenarios at that size and 2 at full size |
| `make test-throughput2-slot` | both two-carrier throughput cases over a whole slot of 14 symbols at full size | 4 symbols of each |
| `make synth` | every unit alone at full size, then `mtr_top` with the unit abstracts | not run in CI |

## Measured results

Figures come from the make target named beside them, on the full build
(64 antennas, 16 layers, 4 tenants) unless stated.

| item | target | result | make target |
|---|---|---|---|
| last LLR after the first subcarrier, two 100 MHz MMSE carriers, 256-QAM, interleaved at the FFT rate, 10% TREADY low, 14 symbols | 11,400 cycles | RESULT_TP2 | `make test-throughput2-slot` |
| the same, each symbol in one burst at one vector per cycle | 11,400 cycles | RESULT_TP2B | `make test-throughput2-slot` |
| isolation: tenant B bit-identical to B alone, no deadline miss, every batch within the reserved-share bound (8 antennas, 4 layers) | 200 of 200 scenarios | RESULT_ISO | `make test-isolation` |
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
| deliberate one-line RTL faults (mutants) caught by the tests | every row killed or proved equivalent, at most two waived | RESULT_MUT | `make mutants` |
| full-size timing at 320 MHz, slow and fast corners (asap7, no placement) | no negative slack | RESULT_SYN | `make synth` |

The RTL is bit-matched against the same model by the unit tests of
`mtr_gram`, `mtr_ldl`, `mtr_filt`, `mtr_apply`, `mtr_admm`, `mtr_demap` and
`mtr_dlout` (seeded Rayleigh groups) and by every top-level test, which
compares each LLR, each DL antenna sample and each completion entry of its
seeded jobs with the model. The accuracy figures themselves come from the
model alone.

## Known issues

KNOWN_ISSUES
