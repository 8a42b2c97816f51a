# Chamomile-EP

Chamomile-EP is an SR-IOV entropy endpoint that sits behind the 128-bit
transaction layer of a PCIe Gen4 x4 controller. It serves one PF and 32 VFs,
conditions four raw noise sources with SHA-256 and hands the digests to
per-function pools. Guests take entropy with held MMIO reads or from DMA
rings in I/O virtual space, translated through ATS. It is Verilog-2005 for
ASAP7 at 480 MHz on one clock.

This is release 1.0.3. Every feature below is built, and no hang is known.
Two ring faults are known, each shown by a failing test. A ring that is
disabled and enabled again while its last entry waits in the TX arbiter for
posted credits starts at slot 1 and reports slot 0 as written, so its guest
can take stale data from slot 0 for a new entry. A doorbell in the second
DW of the write that enables a ring is not range-checked. The targets the
block misses, and every weakness found so far, are in the known-issues
document (`doc/known_issues.rst`). Since 1.0 the
block has gained a seed port for its CTR_DRBG companion, the TX arbiter
withdraws taken memory requests of a function that loses bus mastering or
enters FLR, and a translation completion that meets a sweep's clear is
discarded as stale. Since 1.0.1 an FLR no longer waits for the completions
of requests that arrive during it, and the seed port takes no further request
while the refusal of a judged request waits for the port. A function's seed
request stays held until the port has taken its answer. The timing sign-off
now charges clock jitter, port drive and load and takes the fast corner from
the FF library alone. Since 1.0.2 a register write of a ring wins over the
ring's own events in the same cycle, so a disable right behind the enable
stops the ring. The companion is described below.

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
  memory request whose first beat has not started on the TX port is
  withdrawn once bus mastering falls or its function enters FLR, and a
  translation request also once ATS enable falls, so the FLR bound holds
  with credits held. The completions that RX decode makes for requests
  arriving during an FLR are not waited for, so a guest that keeps reading
  cannot hold the FLR of its function.
- A seed port that serves a CTR_DRBG engine from each function's own pool:
  16 words taken all or nothing, the first 12 delivered, after held reads
  and before ring entries, with a seed-wanted flag that keeps a starved
  function active.
- TLP prefixes answered as unsupported requests, with one completion per
  non-posted request.

## Results

Figures from the final runs of the make targets named beside them, on this
design as it stands. The first group comes from `make ci`, the second from
the release steps.

| figure | value | make target |
|---|---|---|
| tests, both top levels and the integration bench | 234 passed, 0 failed, 2 known failures (`ring_reenable_taken`, `ring_doorbell_at_enable`, see the known issues) | `make test` |
| delivered blocks matching SHA-256 of a logged window | every block of every test; 21 of 21 in the first proof (PF and VF 1, one source) | `make test-top_first_proof` |
| output rate, four healthy sources, 33 functions reading | 0.973 bits per cycle over 200,000 cycles (target 0.95) | `make test-top_throughput` |
| output rate, every VF ring-fed, ATS off | 0.973 bits per cycle | `make test-ring_throughput` |
| output rate, every VF ring-fed, ATS on, translation latency 2,000 cycles | 0.973 bits per cycle | `make test-ats_throughput` |
| fairness, 32 VFs at weights 1 to 8, read-fed, every VF reading from reset | every VF within 0.78 blocks of its weighted share (bound one block); within 1.84% for every share of 33.3 blocks or more; 8 smaller shares miss 3%; a window that starts mid-run carries each VF's deficit at its start, up to about one more grant | `make test-top_fairness` |
| fairness, every VF ring-fed | every VF within one entry of its share; 4 VFs miss 3% by 7.4% (shares of 23.8 blocks) | `make test-ring_throughput` |
| idle VF's share released | 755 cycles (target 2,000) | `make test-top_idle_release` |
| held read, arrival to first completion beat, not counting cycles with `tx_ready` low, 32 reads expiring together | 1,434 cycles (bound 2,000; 1,666 with stalls counted); 1,209 at the edge of the credit condition (1,763); 1,627 with TX stalls around the deadlines (2,095) | `make test-top_read_bound`, `make test-top_read_bound_edge`, `make test-top_read_bound_edge_stall` |
| held reads while `tx_ready` is low 1,000 cycles in every 3,000 | 2,093 reads timed, the longest 1,600 cycles with `tx_ready` high (2,554 with stalls counted) | `make test-top_read_bound_stall` |
| health failure to quarantine, seen through SRC_QUARS | 19 cycles at most (limit 64); no byte of a quarantined window delivered | `make test-hl_quarantine` |
| all sources failed | slowest read 1,559 cycles, every header FAILED, rings stop and resume after recover | `make test-hl_all_failed` |
| FLR of a VF with a ring, held reads and MSI-X | 518 cycles (bound 4,000) | `make test-rec_flr_steps` |
| FLR of the PF with 12 rings running | 2,058 cycles | `make test-rec_flr_steps_pf` |
| other VFs' loss after an FLR of a VF, over 1,105,920 cycles | none of 31 VFs lost bytes (limit 10%); FLR 518 cycles | `make test-rec_flr_share` |
| other VFs' loss after an FLR of the PF, same window | worst VF 3.3%, one block of 30 (limit 10%); FLR 2,058 cycles | `make test-rec_flr_share_pf` |
| FLRs that catch a ring entry staged, numbered or on the TX port | 37 FLRs, 15 with an entry staged, 2 numbered, 4 on the port; every one done within 1,548 cycles | `make test-rec_flr_inflight`, `make test-rec_flr_inflight_ats` |
| FLR of a VF whose dropped entry waits behind another VF's write, posted credits held up to 9,000 cycles | 548 cycles at most | `make test-rec_flr_queued_drop`, `make test-rec_flr_queued_drop_late` |
| FLR, bus mastering fall and ATS enable fall with a TLP taken and held, posted and non-posted credits held 10,000 cycles | FLR done in 518 cycles, no held TLP of the function on the wire | `make test-rec_taken_held` |
| early FLRs of VFs with MSI-X messages held by credits | 518 to 2,057 cycles (4,510 before the withdrawal) | `make test-rec_msix_early_late` |
| FLR while the host keeps four reads outstanding to the function throughout, every read answered once | VF with window and register reads 518 cycles, VF with register reads 518, PF alone 2,058 (each over 20,000 before an FLR stopped waiting for the completions of requests that arrive during it); PF beside VFs keeping two reads each 2,106 | `make test-rec_flr_reads_vf`, `make test-rec_flr_reads_reg`, `make test-rec_flr_reads_pf`, `make test-rec_flr_reads_pf_vfs` |
| seed port: slowest answer on empty pools, FLR with a seed waiting, retry after EMPTY with the seed-wanted flag | 1,538 cycles (bound 2,000); RESET 3 cycles after `flr_req`; retry answered in 31 cycles | `make test-top_seed_bound`, `make test-top_seed_flr`, `make test-top_seed_wanted` |
| seed requests offered back to back while a refusal or a held answer waits for the port | at most two requests of a function open, `seed_req_ready` low until the cycle after the refusal's beat is taken | `make test-top_seed_refusal_wait`, `make test-pool_seed_refusal_wait`, `make test-pool_seed_held_wait` |
| output rate with seeds asked for beside 31 reading functions | 0.956 bits per cycle (target 0.95) | `make test-top_seed_throughput` |
| random test, every traffic class at once | 6 seeds of 250,000 cycles, the three correctness properties checked throughout | `make test-rand_s1` to `make test-rand_s6` |
| formal proofs | 11 proofs in CI, 9 full (FIFO order, posted merge, arbiter fairness, pool takes, error queue, invalidation drain, one block 0 per source, and the engine's response unit and seed fetch) and 2 bounded (read ordering at 15 cycles, held-read identity at 9); the cache clear proof, bounded at 16 cycles, runs outside CI; each fails on its planted fault | `make formal`, `make formal-atc_clear`, `make formal-faults` |
| line and branch coverage of the RTL of both top levels, every test under Verilator | 99.7% of lines (5,212 of 5,230), 99.0% of branches (2,232 of 2,255), 46 of 46 cover points hit; the 8 tests of the sequencer bench are left out because that bench stops under Verilator (see the known issues), every other test but the two known failures passes there | `make coverage` |
| mutants, deliberate one-line faults | 62 rows over every unit of both top levels: 52 killed, 10 proved equivalent (M16, M24, M25, M29, M33, M34, M37, M48, M57, M58), none waived | `make mutants` |
| whole `make ci` on a clean clone | 1,817 s on 6 of the 8 cores while other jobs ran on the other two; 4,681 s restricted to 2 cores, measured before the mutant step reran its ten proofs and their controls (1,262 s more CPU time in the 6-core run), against an aim of 60 minutes on 2 cores (see the known issues) | `make ci` |
| whole design at the slow corner, 480 MHz, with the constraints' clock uncertainty, port drive and load | met with no negative slack (337,991 cells, 83,039 um^2), synthesis aimed at 92% of the period; worst slack per unit from 35.2 ps (`cm_atc`) to 360.0 ps (`cm_sfe`), layout estimate 169 ps to spare | `make synth` |
| unit netlists equal to their RTL | `cm_dma` proved on its present RTL (77,078 cells, proof 51 s); the other nine, whose RTL has not changed since, as proved before; every routed netlist below | `make equiv-unit UNIT=<unit>` |
| layout, unit by unit, WC and BC corners, 40 ps setup and 20 ps hold uncertainty, BC timed from the FF library alone | 10 of 10 units routed with no DRC error and no negative slack; worst setup slack 10.1 ps (`cm_dma`, WC), worst hold slack 4.5 ps (`cm_cnd`, BC); every routed netlist equal to its RTL | `make pnr-unit UNIT=<unit>` for each unit (as `make pnr` runs them), `make equiv-routed-unit UNIT=<unit>` |
| whole netlist from an unknown state in the simulator | control outputs known for 200 cycles after a reset from X; the first-proof test passes on the netlist, 20 blocks matched | `make gl` |
| translation protocol models | three models, no error, largest 1.1 million states in 55 s | `make model` |

## CTR_DRBG companion

`cm_drbg` is a second top level in this repository (`rtl/drbg/`, file list
`rtl/cm_drbg.f`): a CTR_DRBG expansion engine after NIST SP 800-90A Rev. 1
with AES-256, no derivation function and 384-bit seeds. It keeps one
instance per function, 33 in all, and reseeds each from a full-entropy
source through a seed port, which Chamomile-EP serves from the function's
own pool. It is usable alone: every port is a plain valid/ready stream. Its
interface specification is `doc/drbg_interface.rst`, and software includes
`include/cm_drbg_regs.h`.

```
 cmd -> cm_dcmd --> cm_dseq --> cm_daes (15 stages) --> cm_dseq --> cm_drsp -> rsp
 reg -> (checks,    (lanes U    AES-256, a key per      (collector)  (FIFO of 32,
         strings,    and O,     block                   |   |         refusals,
         registers)  loader)                            |   +-> state writes
                      |   ^                             +-> cm_dkat    ABORTED)
                      v   |
                   cm_dstate (SECDED rows)   cm_dseed (4 buffers) <-> seed port
```

- Commands instantiate, reseed, generate (1 to 256 blocks, prediction
  resistance, additional input) and uninstantiate, two held per instance,
  with BUSY and BAD_COMMAND refusals at once.
- Generates reseed inside the command when prediction resistance is asked
  or the counter passes the reseed interval, as SP 800-90A's generate
  function does.
- Instance state under a (72,64) SECDED code in two SRAM macros. A double
  error fails the instance until uninstantiate or FLR.
- Seed requests with a generation bit, a timeout and late-answer drops.
- FLR of one instance within 64 cycles, with an ABORTED beat for a response
  already started.
- A known-answer self-test of AES-256 and of a CTR_DRBG sequence at reset
  and on command, through the real datapath.

| figure | value | make target |
|---|---|---|
| engine tests | 19 top-level, 4 integration and 27 unit tests pass; every generate of every test recomputed by an independent CTR_DRBG in Python | `make test` |
| formal proofs of the engine | response unit (no interleaving, every entry out once) and seed fetch (request and buffer limits, every request ends), both full, each failing on its planted fault | `make formal-drsp_whole`, `make formal-dseed_limits` |
| output, every instance issuing 256-block generates | 126.5 bits per cycle over 200,000 cycles (target 121.6) | `make test-drbg_throughput` |
| output, one instance with its next command queued | 115.0 bits per cycle (target 112) | `make test-drbg_single` |
| first beat after the command, engine idle | 30 cycles at most (target 64) | `make test-drbg_latency` |
| starts of other instances before a waiting command | 32 at most (target 33) | `make test-drbg_fair` |
| `flr_req` to `flr_done` | 18 cycles at most (target 64) | `make test-drbg_flr_bound` |
| mutants | 30 rows over the seven units: 24 killed, 6 proved equivalent | `make mutants` |
| synthesis at the slow corner, 480 MHz, with the clock uncertainty, drive and load of the constraints | met, 185,609 cells, 27,761 um^2, worst unit slack 115.2 ps (`cm_dseq`) | `make synth-drbg` |
| Chamomile-EP and the engine joined at the seed port: every seed 12 words of its own function's pool, used once | 101 seeds followed to their pools, 11,508 blocks recomputed | `make test-integ_seed_owner` |
| weight-1 VF seeding beside 31 saturating VFs | first instantiate NO_ENTROPY, the retry answered 31 cycles after its request | `make test-integ_low_weight` |
| ring VF at cap 2 alternating ring entries and reseeds | both keep moving in every 10,000-cycle slice; a reseed may end NO_ENTROPY at the seed deadline | `make test-integ_ring_cap2` |
| EP output with all 33 instances instantiated and reseeding at the default interval | 1.001 bits per cycle over 200,000 cycles (target 0.95); the interval is not reached in the window, so no seed falls inside it | `make test-integ_throughput` |

Chamomile-EP's side of the seed port takes 16 words of the function's pool,
all or nothing, and delivers the first 12. With the seed port idle every
figure above is unchanged. With seeds asked for beside reading functions the
output is 0.956 bits per cycle (`make test-top_seed_throughput`).

## Use

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs `make lint` (Verilator `-Wall`, slang and Verible formatting on
both top levels), `make elab` (the synthesis tool's structural check of
both), `make mutants` (all 62 rows of `dv/mutants/mutants.tsv`, each row's
tests, or for a row listed as proved its equivalence proof and a planted
control that the proof must catch),
`make test` (every unit, top-level and integration test, with assertions
on), `make formal` (the SymbiYosys proofs) and `make coverage` (every test
again under Verilator, with line, branch and cover-point coverage of the
RTL, see the test plan). The six steps run side by side in one make, which
shares the job slots among them, and each runs to its verdict even when
another fails. A single test runs with `make test-<name>`, and
`make list-tests` names them. `make vl-<prefix>` and `make vl-run-<test>`
build and run a bench under Verilator.

The release steps run outside CI: `make synth` and `make synth-drbg` (each
top level at full size), `make equiv` (each unit's netlist against its RTL), `make pnr`
(layout unit by unit, see `pnr/README.rst`), `make equiv-routed`,
`make gl` (the whole netlist from an unknown state, then the first-proof
test on it), `make formal-atc_clear` (the bounded clear proof of the
translation cache, about ten minutes), `make formal-faults` (each proof
against its planted fault) and `make model` (the protocol models).

The tools behind these targets, and their versions, are described in
`tools/README.rst`. The interface specifications are `doc/interface.rst`
and `doc/drbg_interface.rst`, software includes `include/cm_regs.h` and
`include/cm_drbg_regs.h`, and `doc/test_plan.rst`,
`doc/known_issues.rst` and `doc/design_review.rst` hold the test plan,
the open issues and the design review.
