# Chamomile-EP

Chamomile-EP is an SR-IOV entropy endpoint that sits behind the 128-bit
transaction layer of a PCIe Gen4 x4 controller. It serves one PF and 32 VFs,
conditions four raw noise sources with SHA-256 and hands the digests to
per-function pools. Guests take entropy with held MMIO reads or from DMA
rings in I/O virtual space, translated through ATS. It is Verilog-2005 for
ASAP7 at 480 MHz on one clock.

```
 src_bit/valid[3:0] -> cm_sfe -> cm_cnd -> cm_pool <-> cm_hrt --------------------> cm_txa -> TX
                       health    SHA-256   33 SECDED   held reads,                  headers,
                       tests     2 ctx     pools, DRR  expired lane                 credits,
                                              ^                                     posted merge,
                                              +------> cm_dma: 32 rings ---------->  ordering
                                                         |   ^      \-> cm_msix -->     ^
                                                         v   |                          |
 RX -> cm_rxd -- translation cpl, invalidates ------> cm_atc: 64 entries --------------+
          |  \-- entropy-window reads --> cm_hrt           (requests, inval cpl)
          +-- register bus to every unit
          +-- cm_ctl: requester IDs, FLR, error queue -> err port, flr_done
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
- DMA ring engine: one ring per VF of 2^6 to 2^14 entries of 64 bytes,
  entries of 16 pool words staged whole and written as one MemWr, producer
  write-backs, threshold and shutdown messages, and ring statistics.
- Translation cache: 64 entries in flops, up to 8 ATS translation requests
  with {generation, slot} tags, next-page prefetch, one retry after a
  fault, and invalidations that are always accepted and drain the writes
  they cover before their completion.
- MSI-X: two vectors per function with table, PBA, masks and pending bits.
- TX arbiter with credit gating, a posted merge of ring writes, messages
  and invalidate completions, register reads that never pass the posted
  writes they report, and a lane of their own for expired held reads. A
  ring write, write-back or message whose first beat is not yet taken is
  withdrawn once ATS enable, bus mastering, an FLR or a mask forbids it.
- TLP prefixes answered as unsupported requests, with one completion per
  non-posted request.

The known-issues document lists what is still open, with every missed or
unmeasured target.

## Results

Figures from the make targets named beside them, on this design as it
stands.

| figure | value | make target |
|---|---|---|
| tests | 148 passed, 0 failed, 0 known failures | `make test` |
| delivered blocks matching SHA-256 of a logged window | every block of every test; 20 of 20 in the first proof (PF and VF 1, one source) | `make test-top_first_proof` |
| output rate, four healthy sources, 33 functions reading | 0.973 bits per cycle over 200,000 cycles (target 0.95) | `make test-top_throughput` |
| output rate, every VF ring-fed, ATS off | 0.973 bits per cycle | `make test-ring_throughput` |
| output rate, every VF ring-fed, ATS on, translation latency 2,000 cycles | 0.973 bits per cycle, 32 translation requests and 32 misses | `make test-ats_throughput` |
| fairness, 32 VFs at weights 1 to 8, read-fed | within 1.84% for every share above 33 blocks; smaller shares miss 3% at block granularity | `make test-top_fairness` |
| idle VF's share released | 755 cycles (target 2,000) | `make test-top_idle_release` |
| held read, arrival to first completion beat, 32 reads expiring together | 1,666 cycles (bound 2,000); 1,763 at the edge of the credit condition | `make test-top_read_bound`, `make test-top_read_bound_edge` |
| health failure to quarantine, seen through SRC_QUARS | 19 cycles at most (limit 64); no byte of a quarantined window delivered | `make test-hl_quarantine` |
| all sources failed | slowest read 1,560 cycles, every header FAILED, rings stop and resume after recover | `make test-hl_all_failed` |
| FLR of a VF with a ring, held reads and MSI-X | 518 cycles (bound 4,000) | `make test-rec_flr_steps` |
| FLR of the PF with 12 rings running | 2,058 cycles | `make test-rec_flr_steps_pf` |
| other VFs' loss after an FLR of a VF, over 1,105,920 cycles | none of 31 VFs lost bytes (limit 10%); FLR 534 cycles | `make test-rec_flr_share` |
| other VFs' loss after an FLR of the PF, same window | worst VF 2.2% (limit 10%); FLR 2,058 cycles | `make test-rec_flr_share_pf` |
| FLRs that catch a ring entry staged, numbered or on the TX port | 37 FLRs, 16 with an entry staged, 2 numbered, 5 on the port; every one done within 1,561 cycles | `make test-rec_flr_inflight`, `make test-rec_flr_inflight_ats` |
| random test, every traffic class at once | 6 seeds of 250,000 cycles, the three correctness properties checked throughout | `make test-rand_s1` to `make test-rand_s6` |
| whole design at the slow corner, 480 MHz | misses by 1.8 ps on one endpoint of the translation cache; the layout estimate meets it with 8 ps; 318,650 cells, 80,214 um^2 | `make synth` |
| unit netlists equal to their RTL | 10 of 10 units proved, the largest (`cm_dma`, 76,576 cells) in 29 s | `make equiv` |
| layout, unit by unit, WC and BC corners | 10 of 10 units routed with no DRC error; worst setup slack 232 ps (`cm_sfe`, WC), worst hold slack 11.1 ps (`cm_pool`, BC); every routed netlist proved equal to its RTL | `make pnr`, `make equiv-routed` |
| whole netlist from an unknown state in the simulator | control outputs low in reset and known after it; the first-proof test passes on the netlist, 21 blocks matched | `make gl` |
| formal proofs | 5 full proofs and 1 bounded at 15 cycles, each failing on its planted fault | `make formal`, `make formal-faults` |
| line and branch coverage of the RTL, without the recovery bench | 99.6% of lines, 98.9% of branches; 32 of 36 cover points hit in that run, the other 4 by two later tests run alone | `make coverage` |
| mutants, deliberate one-line faults | of the 25 rows in CI: 22 killed, 1 proved equivalent, 2 waived; of the 5 rows of the ring engine and MSI-X, 3 killed and 2 surviving (M27, M29), so those units are not in CI yet | `make mutants` |
| translation protocol models | three models, no error, largest 1.1 million states in 55 s | `make model` |

## Use

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs `make lint` (Verilator `-Wall`, slang and Verible formatting on the
whole design), `make elab` (the synthesis tool's structural check of the
whole design), `make mutants`, `make test` (every unit and top-level test,
with assertions on) and `make formal` (the SymbiYosys proofs). A single test runs with `make test-<name>`, and
`make list-tests` names them. Outside CI, `make model` runs the protocol
models, `make synth` synthesizes the whole design, and `make vl-<bench>` and
`make vl-run-<test>` build and run the benches under Verilator, and
`make coverage` runs every test there and reports line, branch and
cover-point coverage of the RTL. The release steps also run outside CI:
`make equiv` (each unit's netlist against its RTL), `make pnr` (layout unit
by unit, see `pnr/README.rst`), `make equiv-routed` and `make gl` (the whole
netlist from an unknown state, then the first-proof test on it).

The tools behind these targets, and their versions, are described in
`tools/README.rst`. The interface specification is `doc/interface.rst`, and
software includes `include/cm_regs.h`.
