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

- DMA ring engine: the ring registers (0x0100 to 0x012C) answer UR, and the
  pool's ring port is tied off, so no function ever has an enabled ring.
- Translation cache: translation completions and invalidate requests are
  taken and discarded at the top level. An invalidate request gets no
  invalidate completion. ATC_TIMEOUT answers UR.
- MSI-X: the table and PBA answer UR after their access-rule check, and the
  health-change event of the source front end goes nowhere.
- ``bus_master_en``, ``msix_en``, ``msix_fmask`` and ``ats_en`` are not used
  yet, because only the missing units read them.
- Line and branch coverage, formal proofs, layout (make pnr), equivalence
  checks and the gate-level test are not set up.

Targets not met or not measured
===============================

- Fairness (3% of the weighted share over 200,000 cycles): every VF whose
  share is above 33 blocks stays within 1.84% (``make test-top_fairness``),
  but 9 of the 32 VFs, whose shares are 5 to 16 blocks, miss it by 4.2% to
  5.3% at block granularity (design review, DR15). The test prints each of
  them. Throughput (0.973 bits per cycle,
  ``make test-top_throughput``) and idle release (756 cycles,
  ``make test-top_idle_release``) meet their targets with read-fed
  functions only, because the DMA ring engine is not built.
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
- Mutant M16, a reset value that no output can observe, is waived.

Verilator
=========

Every bench but the health bench builds under Verilator with
``make vl-<bench>``, where a bench is named by the prefix of its tests,
and ``make vl-run-<test>`` runs one test with its own arguments and seed.
Every test of the other benches passes there except the four below.

- The health bench (``hl_*``) does not build, because ``poll_quars`` and
  ``keep_reads`` are forked with a queue passed by ``ref``, which Verilator
  refuses. Their queues can become bench variables, as ``flip_cycle`` did
  in the named bench.
- ``sfe_reset`` fails under Verilator, and in the simulator with seeds 3, 4
  and 7. After the reset in mid-traffic every source delivers one healthy
  window fewer than the reference in the bench counts. The cause is not
  known yet.
- ``atc_sweep`` fails under Verilator, and in the simulator with seed 2.
  Once TX stops holding the invalidate completions, 22 invalidates stay
  open and none completes before the bench gives up.
- ``rec_flr_steps`` fails under Verilator, where a register read of VF 5
  gets no completion within 4,000 cycles, but passes in the simulator. It
  is not yet known whether the seed or Verilator is the cause.
- ``rec_flr_share`` compares against the deliveries of
  ``rec_flr_share_nf``, so that run must come first in the same build
  folder.
- When one process makes two non-blocking writes to a variable in the same
  time step, Verilator keeps the first (Verilator issue 8346). A driver
  must not clear a signal at the end of one transfer and set it again for
  the next in the same step, which is why the review bench clears its RX
  bus on the falling edge.
- A random start state (``random_init``) reaches every 4-state variable
  under Verilator, testbench variables included, not only the unit under
  test.
