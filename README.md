# Monterosso-MIMO

Monterosso-MIMO is a massive-MIMO uplink detector and downlink precoder for a
64-antenna TDD radio unit shared by up to four operators (tenants). It is
written in Verilog-2005, with SystemVerilog only in the bound assertion
checkers, and targets one 320 MHz clock on ASAP7.

```
 est_s ──> mtr_gram ──> mtr_ldl ──> mtr_filt ──write──> mtr_cmem
  (H rows)  (Gram, H buffer, (LDL^H, pivot  (A^-1, W, gain     (partitions,
             norms, ranking)  floor, L^-1)    and variance)     slot-tagged banks)
                                                                   │ prefetch
 ul_ant_s[4] ─> mtr_io ingress rings ──> mtr_apply (1,024 CMACs) <─┘
 lay_s ──────>         ^                      │ x (Q3.12)
                       │ pops, batches        v
                   mtr_sched               mtr_demap ──> mtr_io egress ──> llr_m
             (queues, admission,          (max-log LLRs)   (packer, 2 beats/cycle,
              banks, deadlines)                              per-tenant credits)
 APB ──> mtr_csr (host page, one page per tenant, error logs, counters, irq)
```

## Features

- Four 512-bit antenna lanes in lockstep, a 512-bit channel-estimate stream,
  a 512-bit layer stream and a 512-bit LLR stream with TDEST per tenant and a
  credit return per tenant.
- Filter build per group: Gram matrix of the Hermitian upper triangle,
  block exponent, LDL^H with a pivot floor, triangular inversion, MMSE filter
  with 12-bit mantissas and a shared exponent, and the real gain and error
  variance of every layer in the record header.
- Coefficient memory of 8,192 x 1,024 bits in 32 sub-banks, per-tenant
  partitions checked on every access, two slot-tagged banks per tenant.
- Apply array of four 16x16 complex MAC tiles in 16x64 mode, one vector per
  cycle, with prefetch into a shadow coefficient set.
- Max-log demapping for QPSK to 256-QAM with TS 38.211 bit labels, a
  variance floor and 6-bit saturation.
- Per-tenant descriptor and completion queues, validation at push, admission
  against reserved array cycles, deadlines and aborts reported to the tenant
  only.
- APB host page and one page per tenant with shadow configuration committed
  at slot strobes, error logs, counters and interrupts. The software view is
  `sw/mtr_regs.h`.

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the review record `doc/design_review.rst` and the
test plan `doc/verification.rst`.

## Building and testing

```
make ci        # lint, test and elab, as CI runs them
make lint      # Verilator -Wall and slang at both shipped sizes
make test      # unit and top-level tests, prints "N passed, M failed"
make elab      # Yosys read_slang, no latch, loop, undriven or multi-driven net
```

CI runs `.ci/run`, which installs what the flow needs and then calls
`make ci`.

## Measured results

Figures come from the make target named beside them, on the full build
(64 antennas, 16 layers, 4 tenants) unless stated.

| item | target | result | make target |
|---|---|---|---|
| fixed-point MMSE symbol error against double precision, 2,000 i.i.d. Rayleigh 64x16 channels (bit-accurate model) | at least 38 dB below signal | 67.9 dB below signal | `make test-accuracy` |
| uncoded 64-QAM BER at 1e-3, fixed point against double precision (bit-accurate model) | within 0.3 dB | 0.05 dB (5.86 dB against 5.81 dB) | `make test-accuracy` |
| filter build, two carriers at 4-PRB bundles (138 groups), estimates offered back to back | ready within 64,000 cycles of the last estimate beat | 1,339 cycles after the last estimate beat, 39,440 after the first | `make test-top` (filter_build) |
| LDL throughput per group | at most 256 cycles | 236 cycles | `make test-mtr_ldl` |
| filter throughput per group | at most 300 cycles | 280 cycles | `make test-mtr_filt` |
| last LLR after the first subcarrier, one carrier, 16 layers, 256-QAM, FFT rate, 10% TREADY low | reported (the two-carrier target of 11,400 cycles needs the deficit scheduler) | 8,499 to 8,747 cycles over three symbols | `make test-top` (latency) |
| 16 layers, 256-QAM then 64-QAM, one vector per cycle | one vector per cycle | 2,304 vectors in 2,433 cycles, completion 109 cycles after the last vector | `make test-top` (throughput16) |

| deliberate one-line RTL faults (mutants) caught by the tests | every row killed or proved equivalent, at most two waived | 24 of 30 killed, 4 proved equivalent by eqy, 2 waived | `make mutants` |
| full-size `mtr_apply` timed after synthesis at 320 MHz, slow corner (asap7, no placement) | no negative slack | register-to-register paths pass (worst +36.5 ps); port-to-port feed-throughs fail by up to 218.4 ps under the half-period port budgets | `make synth` |

The RTL is bit-matched against the same model by the unit tests of
`mtr_gram`, `mtr_ldl`, `mtr_filt`, `mtr_apply` and `mtr_demap` (seeded
Rayleigh groups) and by every top-level test, which compares each LLR and
completion entry of its seeded jobs with the model. The accuracy figures
themselves come from the model alone.

## Known issues

Features not built yet:

- ADMM detection (`mtr_admm`), the AUTO detector choice, ZF precoding, the
  downlink data path and `mtr_dlout`. EST jobs of kind ADMM, AUTO and ZF
  build MMSE records. DL jobs are admitted but stay at the head of their
  queue until their deadline aborts them. Every `lay_s` beat is dropped and
  counted, and `dl_ant_m` never raises TVALID.
- Deficit-class arbitration. Tenants are served in plain round robin over
  ready batches. The per-tenant deficit counters are kept but not used, so
  the reserved-share wait bound is not enforced and the isolation scenarios
  (200 seeded runs) and the two-carrier throughput test are not written.
- The ingress backlog under full admitted load from other tenants (second
  review, ingress sizing) is not bounded by the arbiter yet. The memories
  are sized for it and the host page checks each partition against a
  configured backlog window.
- Coverage, formal proofs and the SymbiYosys runs are not set up.

Limitations and open points:

- Two mutants survive every test and are waived (the table allows two):
  M24 clears bit 71 of the filter's Q.64 variance, which only a variance of
  128 or more in the x scale reaches, and M26 drops the top bit of an
  imaginary part in one LDL product, which no test input drives that high.
  A test that reaches either value is still to be written.

- Timing: in the full-size `mtr_apply` synthesis, 1,025 endpoints miss 320 MHz.
  All are combinational paths from an input port straight to an output
  port (the record header forwarded from `cm_ap_rd_*` to `ap_dm_hdr*`, worst
  -218.4 ps), which the unit-level constraints give only half a period on
  each side. Registering the forwarded header is the planned fix. The
  enable of the multipliers fans out to about 175,000 flops with no
  buffering yet. `mtr_top` has not been synthesized or timed at either size,
  and `make pnr` has not been run.
- Memories are not mapped to asap7 macros in synthesis. Arrays over 4,096
  bits are reduced to one row, so their port logic is timed but not the
  arrays.

- `mtr_ldl` ignores a tenant soft reset. Groups already handed to it finish
  and are written into the cancelled bank, which stays not ready.
- `mtr_filt_inv.v` has 841 lines and should be split. `mtr_sched.v` (742)
  and `mtr_top.v` (964) are long mostly because of port declarations and
  instance connections.
