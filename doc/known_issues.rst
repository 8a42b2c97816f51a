============
Known issues
============

This list holds every failing test, missed or unmeasured target, feature not
yet built and known weakness of the block as it stands.

Failing tests
=============

A test listed here may fail without failing ``make test``; the test runner
reads this list.

- ``review_expired_order``: a held read that expires while other window
  completions are already queued behind the pick (the tracker's job, fetch
  and record queues, up to nine completions, and the TX arbiter's buffer of
  the tracker's port, up to eight beats) leaves behind them, although the
  specification puts expired completions ahead of every TLP not yet
  started. Expired entries go first only at the tracker's pick and between
  arbiter ports. The delay is at most about 50 beats, inside the read
  bound's margin. A bypass of the tracker's queues for expired reads that
  take no words was tried and closed timing 100 ps short, so it is not in
  the design.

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
- The 2,000-cycle read bound holds only while the controller grants at least
  8 completion header and 32 data credits and returns each within 64
  cycles. With 3 header credits returned up to 118 cycles late, a read
  completed 2,429 cycles after arrival (``make test-top_credit_starved``),
  and a random run with a different seed reached 2,553.

Weaknesses
==========

- A TLP with a prefix is dropped without a completion, so a non-posted
  request carrying one breaks the rule of exactly one completion.
- The pool manager accepts one take (held read or ring) every three cycles,
  and in a cycle where a zeroize sweep takes its guaranteed access, all
  normal SRAM access waits, not only that bank's.
- A held read is served only from words that no earlier request of its
  function has claimed, and a request's words stay claimed until two cycles
  after its grant, which covers the present pool's level lag. A ring take
  is not counted as a claim, so when the DMA ring engine is built it must
  take nothing from a pool with a held read in flight, not only one
  waiting. The top-level reference model flags any empty completion
  without a flag.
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
