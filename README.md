# Chamomile-EP

Chamomile-EP is an SR-IOV entropy endpoint that sits behind the 128-bit
transaction layer of a PCIe Gen4 x4 controller. It serves one PF and 32 VFs,
conditions four raw noise sources with SHA-256 and hands the digests to
per-function pools, from which guests read entropy with held MMIO reads. It
is Verilog-2005 for ASAP7 at 480 MHz on one clock.

```
 src_bit/valid[3:0] --> cm_sfe --> cm_cnd --> cm_pool <--> cm_hrt ----> cm_txa --> TX
                        health     SHA-256    33 SECDED    held          headers,
                        tests,     2 contexts pools, DRR   reads         credits,
                        windows                refill                    ordering
                                                 ^            ^            ^
 RX --> cm_rxd ------- register bus ------------+------------+------------+
          |  \---- entropy-window reads ------------------> cm_hrt
          +--> cm_ctl: requester IDs, FLR, error reports --> err port, flr_done
```

## Features

- RX decode at one beat per cycle with per-function BAR routing (PF BAR0
  64 KiB, VF BAR0 16 KiB), the register bus, and UR or CA answers with error
  reports for malformed, poisoned, unsupported and unmapped requests.
- Requester IDs of all 33 functions from the SR-IOV routing fields, FLR of
  one function and of every VF on a PF FLR or VF Enable falling, and an
  error-report queue of 4 with overflow records.
- Health tests per source (repetition count and adaptive proportion, cutoffs
  from SciPy for a false-alarm rate of 2^-30), startup, degraded and failed
  states, and quarantine of a window within a few cycles of a failing sample.
- SHA-256 conditioning on a two-stage delayed-carry round shared by two
  contexts, with per-source midstates and a known-answer test at reset.
- 33 pools of 2 KiB in nine SECDED-protected SRAM banks, weighted deficit
  round-robin refill with caps, zeroize, and double-error words dropped and
  reported as corrected internal errors.
- Held reads: 32 entries, per-function limits, a deadline of 1,536 cycles,
  and a header with the valid byte count and health status on every
  completion.
- TX arbiter with credit gating, posted ordering and strict priority for
  expired held reads.

The DMA ring engine, translation cache and MSI-X are not built yet. The
known-issues document lists what that leaves out, with every other open
item.

## Results

Figures from the make targets named beside them, on this design as it
stands. The DMA ring engine is not built, so every function is read-fed.

| figure | value | make target |
|---|---|---|
| tests | 66 passed, 0 failed, 1 known failure (listed in the known-issues document) | `make test` |
| delivered blocks matching SHA-256 of a logged window | 20 of 20 (PF and VF 1, one source) | `make test-top_first_proof` |
| output rate, four healthy sources, 33 functions reading | 0.973 bits per cycle over 200,000 cycles (target 0.95) | `make test-top_throughput` |
| fairness, 32 VFs at weights 1 to 8 | within 1.84% for every share above 33 blocks; 9 smaller shares miss 3% at block granularity | `make test-top_fairness` |
| idle VF's share released | 756 cycles (target 2,000) | `make test-top_idle_release` |
| held read, arrival to first completion beat, 32 reads expiring together | 1,780 cycles at the edge of the credit condition (bound 2,000) | `make test-top_read_bound_edge` |
| FLR of a VF, all sources failed | 518 cycles (bound 4,000) | `make test-named_flr` |
| conditioner capacity, four saturated sources | 200 cycles per window (need 256) | `make test-cnd_rate` |
| whole block at the slow corner, 480 MHz | met, worst slack +42 ps (+6 ps in the layout estimate), 50,338 um^2 of cells | `make synth-unit UNIT=cm_top` |
| conditioner alone at the slow corner, 480 MHz | met, worst slack +205 ps from its block input, +18 ps on the round-constant path in the layout estimate | `make synth-unit UNIT=cm_cnd` |
| mutants | 21 killed and 1 waived, of 22 | `make mutants` |
| translation protocol models | three models, no error, largest 1.1 million states in 55 s | `make model` |

## Use

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs `make lint` (Verilator `-Wall`, slang and Verible formatting on the
whole design), `make elab` (the synthesis tool's structural check of the
whole design), `make mutants` and `make test` (every unit and top-level
test, with assertions on). A single test runs with `make test-<name>`, and
`make list-tests` names them. The protocol models run with `make model`,
outside CI.

The tools behind these targets, and their versions, are described in
`tools/README.rst`. The interface specification is `doc/interface.rst`, and
software includes `include/cm_regs.h`.
