============
Known issues
============

This list holds every failing test, missed or unmeasured target, feature not
yet built and known weakness of the block as it stands.

Failing tests
=============

A test listed here may fail without failing ``make test``; the test runner
reads this list.

None.

Features not built
==================

- Line and branch coverage, formal proofs, layout (make pnr), equivalence
  checks of netlists and the gate-level test are not set up. Every bench
  builds under Verilator (see below), which coverage needs.
- There is no random top-level test that runs every traffic class at once
  (held reads, rings with ATS on and off, translation faults and
  invalidations, register traffic, malformed requests, FLRs, health faults,
  recovers and zeroizes) on six seeds. Each class has its own random or
  directed tests.

Targets not met or not measured
===============================

- Fairness (3% of the weighted share over 200,000 cycles): every VF whose
  share is above 33 blocks stays within 1.84% (``make test-top_fairness``),
  but 9 of the 32 VFs, whose shares are 5 to 16 blocks, miss it by 4.2% to
  5.3% at block granularity (design review, DR15). The test prints each of
  them.
- With every VF ring-fed, throughput is 0.973 bits per cycle
  (``make test-ring_throughput``). A ring takes two blocks at a time, so a
  share needs more than 67 blocks before one entry stays within 3%. Each
  VF's share over the 200,000 cycles is 23.8 blocks, and 4 of the 32 VFs
  miss it by 7.4% (22 blocks), one entry short when the window closes. The
  test lists them.
- The 2,000-cycle read bound holds only while the controller grants at least
  8 completion header and 32 data credits and returns each within 64
  cycles. With 3 header credits returned up to 118 cycles late, a read
  completed 2,788 cycles after arrival (``make test-top_credit_starved``).
- Whole-design synthesis at the slow corner misses 480 MHz by 6.5 ps on one
  endpoint of the translation cache (a request slot's function register
  through the slot-allocation choice into its generation counter), while
  the layout estimate meets the clock (``make synth``). Two rounds of
  pipelining took the miss from 170 ps and 187 endpoints to this one path.
- The FLR share test (``make test-rec_flr_share``) measures each other VF's
  loss over a window from ``flr_req`` to ``flr_done`` plus 4,096 cycles. At
  the rates of that test most VFs receive less than one block in such a
  window, so the 10% limit is met trivially for 18 of the 31 and the figure
  says little. No FLR in the recovery tests caught a ring entry staged or
  numbered in the engine.

Weaknesses
==========

- The pool manager accepts one held-read take every three cycles and one
  ring take every four, and in a cycle where a zeroize sweep takes its
  guaranteed access, all normal SRAM access waits, not only that bank's.
- A held read is served only from words that no earlier request of its
  function has claimed, and a request's words stay claimed until two cycles
  after its grant, which covers the present pool's level lag. A ring
  request lowers the level the tracker sees by 16 words for three cycles
  even when it is then refused, so a read arriving then may wait a few
  cycles instead of being served at once.
- A pool that stops accepting take requests stalls completions of every
  function, because the tracker completes reads through one ordered path.
- An HRT_CFG write also applies to up to four reads already queued inside
  the tracker.
- A window read already queued in RX decode when an FLR starts can reach the
  tracker after ``flr_done``. It still gets exactly one completion.
- After a one-beat TLP the TX arbiter waits a cycle before granting the same
  port or credit type again.
- Expired held-read completions have strict priority only once completion
  credits cover them, so a credit stall delays them like any completion.
- A health-test failure in the two cycles before a PF recover is counted in
  SRC_FAILS but never shows as DEGRADED.
- The source front end's fill stamps compare correctly only while a head
  block waits for fewer than 128 later blocks.
- The conditioner's rule that a source has one block 0 in a context at a
  time is not reached by any test (design review, S1).
- A ring write, write-back or MSI-X message already offered to the TX
  arbiter is sent whole even if an FLR, ring disable, shutdown, bus
  mastering off or ATS enable fall comes before its last beat is taken,
  because an offered beat cannot be withdrawn. The FLR waits for it. For a
  fall of ATS enable this can let one translated write leave after the
  fall, which the specification forbids.
- Ring entries staged untranslated are discarded, and counted in
  RING_DISCARDS, when ATS is enabled before they leave. An entry dropped
  after its grant still consumes its 16 words.
- A shutdown that comes while a normal write-back is already queued gives
  two write-backs, the second with the cause. When one write-back carries
  both messages, vector 0 is requested a cycle before vector 1.
- Simulation from a random start state gives no reset edge to flops whose
  synchronized reset starts low, so they clear at the first clock edge in
  reset. The checkers check reset from the second edge, and the top-level
  ports can show random values until that first edge.
- The ring bench sets its credit limits after boot, so its tests run with
  the default limits and the infinite flags, not the random limits of the
  other benches.
- The reference model expects ATC_TIMEOUT to read its reset value, so no
  top-level test reads it back after a write. Its minimum of 1,024 is
  checked through the retry timing (``make test-ats_wrap_fault``) and the
  register in the cache bench (``make test-atc_regs``).
- Mutants M16 and M25, reset values that no output can observe, are waived.
  M24, which changes the page of a whole-function sweep that matches on no
  page bit, was proved equivalent with ``dv/mutants/prove.sh M24``, which
  takes about 25 minutes and is not repeated in CI.
- The mutant rows of the DMA ring engine (M26, M27) and MSI-X (M29)
  survive their tests, so those two units are not yet in the CI mutant run.
  M26 (the write-back-queued flag never set) and M27 (a dropped write-back
  always carrying a threshold message forward) change behaviour only when a
  write-back is dropped inside the engine or an FLR meets a queued
  write-back, which the tests do not reach from the ports. M29 changes the
  reset value of ``msix_flr_done``, which function control reads only in an
  FLR. Each needs a test or an equivalence proof.

Verilator
=========

Every bench builds under Verilator with ``make vl-<bench>``, where a bench
is named by the prefix of its tests, and ``make vl-run-<test>`` runs one
test with its own arguments and seed. The tests pass there except the ones
below.

- ``sfe_reset`` fails under Verilator, and in the simulator with seeds 3, 4
  and 7 (it passes on its own seed). After the reset in mid-traffic every
  source delivers one healthy window fewer than the reference in the bench
  counts. Whether the bench or the source front end is wrong is not known.
- ``rec_flr_steps`` fails under Verilator, where a register read of VF 5
  gets no completion within 4,000 cycles, but passes in the simulator. It
  is not yet known whether the seed or Verilator is the cause.
- ``vl-run`` does not run a test's companion first as ``make test`` does,
  so ``rec_flr_share_nf`` must be run before ``rec_flr_share`` in the same
  build folder. Two ``vl-run`` calls of one bench started at once collide
  in its build folder.
- When one process makes two non-blocking writes to a variable in the same
  time step, Verilator keeps the first (Verilator issue 8346). A driver
  must not clear a signal at the end of one transfer and set it again for
  the next in the same step, which is why the review bench clears its RX
  bus on the falling edge.
- A random start state (``random_init``) reaches every 4-state variable
  under Verilator, testbench variables included, not only the unit under
  test.
