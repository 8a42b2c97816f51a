=========
Test plan
=========

Every test is self-checking, runs on a fixed seed with a cycle watchdog and
with the bound assertions of ``dv/checkers`` on, and is started with
``make test-<name>``. Expected values come from the top-level reference
model, from SV models written from the specification, or from Python
(SHA-256 from the cryptography package, health-test figures from SciPy).

Unit testbenches
================

The conditioner, the pool manager and the translation cache are the units
with the hardest internal rules, so each has a testbench of its own. The
source front end, the tracker, RX decode with function control, and the TX
arbiter also have small benches that drive their ports directly.

.. list-table::
   :header-rows: 1

   * - unit
     - tests
     - checks
   * - conditioner
     - cnd_random, cnd_backlog, cnd_stall, cnd_quar, cnd_rate, cnd_kat,
       cnd_kat_fail, cnd_reset
     - digests against Python SHA-256, midstate order under a backlog,
       quarantine drops, capacity, known-answer test passing and failing,
       reset in traffic
   * - pool manager
     - pool_drr, pool_cap_b2b, pool_wait_refill, pool_zero_race, pool_ecc,
       pool_starve, pool_ring_cap, pool_flr_pair, pool_ring_race, pool_reset
     - refill shares against an SV model, caps, level after commit, zeroize
       races, single and double errors, the review cases R1, R3 and R5, a
       ring take racing a held read's claim at ten offsets
   * - source front end
     - sfe_basic, sfe_faults, sfe_recover, sfe_full, sfe_reset, sfe_cutoffs
     - packing against the noise log, detection within the SciPy bounds,
       quarantine, recover, drops, the cutoff table recomputed
   * - held-read tracker
     - hrt_random, hrt_order, hrt_deadline, hrt_burst, hrt_busy, hrt_flr,
       hrt_reset
     - one completion per read, oldest first, deadline, 32 reads at once,
       busy, FLR, expired reads on an empty pool leave by their own lane
   * - RX decode and function control
     - rxd_smoke, rxd_smoke_rinit
     - every row of the error table, prefixed TLPs alone and back to back
       with normal ones under backpressure, register bus, rx_np_ok,
       requester IDs, FLR sequences, error queue
   * - TX arbiter
     - txa_random, txa_tight, txa_expired, txa_stream, txa_reset
     - headers decoded independently, credits, posted order, register
       completions behind posted, expired priority

Top level
=========

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - top_first_proof
     - the PF and VF 1 read entropy from one source, every block matches
       SHA-256 of a logged window, one completion per read
   * - top_random_all_s1 to _s6
     - 33 functions, random held reads, register traffic and bad requests,
       TX and credit backpressure, random initial state
   * - top_reset_mid_traffic
     - rst_n in traffic and an access in the first cycle after it
   * - top_read_bound, top_read_bound_edge
     - 32 held reads expiring together with all sources failed, at the
       specification's credit condition
   * - top_credit_starved
     - everything but the read bound with completion credits outside the
       condition; prints the worst latency
   * - named_dr3_last_sample, named_health
     - last-sample failure, stuck, burst and biased sources; no byte of a
       quarantined window delivered
   * - named_dr12_poll, named_dr13_errq, named_dr14_ded
     - polling guest, full error queue, double errors in the pool and in
       the word a held read takes
   * - named_flr, named_flr_pf
     - FLR of a VF with sources failed, PF FLR and VF Enable falling
   * - named_zeroize, named_recover_reset
     - PF zeroize and source recover, each alone in traffic with an access
       right after it
   * - named_prefix_held
     - a prefixed window read among held reads of four VFs on empty pools
       gets one Cpl UR and one error record, and the held reads complete

DMA rings and MSI-X
===================

The ring bench (``dv/tb/ring``) puts a host memory behind the controller
model. It keeps every posted TLP in arrival order and sorts it into ring
entries, write-backs and MSI-X messages by address. Ring entries go into the
same delivered-block log as window completions, so the Python check follows
each function's words through both. Register reads of the ring, table, PBA
and FN_MSGS are judged against the host's counts at the read's arrival and
at its completion, so a read that passes the writes it reports fails.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ring_basic
     - one VF ring at sizes 2^6, 2^9 and 2^12, below and above 4 GiB, with
       thresholds of 8, 3 and 20 entries and register reads in traffic
   * - ring_full
     - a 64-entry ring filled three times: no write with the ring full, the
       last write-back reports all 63 entries, a partial doorbell resumes it
   * - ring_shutdown
     - doorbell index of 2^k or more and doorbell past the producer, base
       not aligned, sizes 5 and 15; status write-back, vector 1, RING_STATUS;
       base and size writes ignored while enabled, a moved write-back
       address, a doorbell while disabled, a disable in traffic
   * - ring_mixed_s1 to _s6
     - 32 VFs, about half ring-fed with random sizes, thresholds, addresses
       and doorbell timing, the rest reading; some ring VFs also read,
       bus mastering off and on, random credits, random initial state
   * - ring_throughput
     - every VF ring-fed from reset for 200,000 cycles, at least 0.95 bits
       per cycle in ring entries; shares against 3% listed
   * - msix_table
     - table and PBA reset values, byte enables and 2-DW accesses, pending
       while masked, function mask, MSI-X disabled, bus mastering off,
       threshold messages, FN_MSGS, FLR; PF vector 0 on a source failure and
       PF vector 1 on an error-queue overflow
   * - ring_ded
     - a double error in the first staged entry (DR7): entry discarded,
       RING_DISCARDS, FN_DED, POOL_DED, one corrected internal error
   * - ring_min_cap
     - rings on caps of 2 and 3 blocks keep running (DR11)
   * - ring_zeroize
     - zeroize of a ring VF's pool and of every pool, FLR of a ring VF and
       a PF FLR in traffic (DR6): no zero words, ring registers and table
       at reset, the ring runs again once programmed
   * - ring_stress
     - eight 64-entry rings on pools filled while bus mastering is off,
       2 posted header and 8 data credits, tx_ready at 45%, bus mastering
       dropped every 200 to 2,000 cycles and doorbells every 5 to 60
       cycles: every granted word is written or counted in RING_DISCARDS

Every ring test also checks: entries at RING_BASE + 64i in producer order,
16 DW with every byte enabled and no translated write while ATS is off,
write-back DW0 and DW1, at most 8 entries per write-back, each message
after an event of its vector and to its table entry, nothing from a
stopped ring after 400 cycles, and the counters once the sources are quiet.
PF vector 1 is not provoked by a known-answer failure, because the test
vectors are fixed inside the conditioner.

Translation cache
=================

The cache bench (``dv/tb/atc``) drives every port of ``cm_atc`` itself. A
ring engine model sends probes, final lookups and next-page prefetches for
the rings it runs and retires the numbered writes in order after a random
delay, which it reports on ``dma_atc_oldest``. A host agent model answers
each translation request after its own latency with a success (S ranges and
U included), W clear, UR, CA, no answer or a late answer, moves pages and
sends their invalidate requests, some of them ahead of completions it has
already sent. The expected results come from a transaction model of the
specification in ``dv/models/cm_atc_model.sv`` and the bench.

Every test checks the following:

- Each accepted lookup is answered exactly two cycles later. A hit gives a
  page the host gave for that function and page, and never a translation
  whose invalidation has completed or that predates an ATS enable fall or
  FLR. Write numbers start at 0 and move by one per final hit.
- Translation request descriptors are well formed, each outstanding request
  has its own slot, and a reused slot has a new generation. A timed-out
  slot is not reused before its late completion or a second interval. A
  page has one request at a time, every miss starts one, and none is sent
  while bus mastering is off.
- The first fault is retried and the second stops the ring with its cause
  and page. Every installed translation gives a fill pulse, and clear
  pulses come only from invalidations, ATS enable falls and FLR.
- Invalidate requests are taken within 16 cycles whatever TX does. Each
  invalidate completion goes to the right agent with count 1 and one ITag,
  exactly once per ITag and only after every write that used a cleared
  translation has retired. Queued invalidates complete in arrival order.
- Unexpected completions are reported with their header, and the
  statistics registers match once the bench is quiet.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - atc_regs
     - reset values, the ATC_TIMEOUT limits and byte enables, read-only
       counters, unmapped offsets, a read and a probe in the first cycle
       after reset
   * - atc_p1
     - an invalidate that passes the completion of an outstanding request,
       at gaps of 0 to 120 cycles, and the completion ahead of the
       invalidate at the same gaps: the old page is never used after the
       invalidate completion, the page is requested again and ATC_UNEXP
       counts each discard. A CA answer to a retry that the invalidate
       passes at gaps of 0 to 3 cycles stops nothing
   * - atc_p2
     - pages moved while final lookups run back to back and writes retire
       slowly, at every phase of the lookup pipeline
   * - atc_late
     - a late completion after a second interval while the slots are
       reused (DR2), one inside the quarantine, and completions with a
       wrong function, slot or generation, each reported once (S6)
   * - atc_fault
     - W clear, UR, CA and no answer twice in a row (causes 4 to 7), mixed
       kinds, and a success between two faults, with each retry within 32
       cycles
   * - atc_sweep
     - over 20 invalidates to three functions with TX held, among them a
       moved page and a new agent ID (R4): RX keeps taking them, a sweep
       runs, and every ITag gets one completion when TX returns
   * - atc_flr
     - FLR of a function with queued and pending invalidates, with and
       without ATS enable and bus mastering dropped
   * - atc_ats
     - ATS enable falling and rising while the host moves the ring's pages
       (R2), lookups while it is low, a request outstanding across the fall
   * - atc_dr10
     - 32 rings of 4 pages cycling for 60,000 cycles, with no final miss and
       at most one request per page crossing (DR10)
   * - atc_random_1 to _3
     - eight rings with random faults, timeouts, late and unexpected
       completions, moves, invalidates, ATS enable, bus mastering, FLR and
       backpressure on every port
   * - atc_random_reset_4, _5
     - the same with ``rst_n`` in traffic and a register read and a probe in
       the first cycle after it

Planned
=======

These cases wait for the DMA ring engine, the translation cache and MSI-X.

- Numbered writes dropped by FLR, ring shutdown and bus mastering off, each
  followed by an invalidate request (DR1).
- A late translation completion after a timeout, with its slot reused for
  another page (DR2).
- ATS enable cleared and set again with translations cached: no write uses
  an old translation (R2).
- Six or more invalidate requests while posted credits are withheld: RX
  keeps accepting and every invalidate gets exactly one completion (R4).
- An unexpected translation completion reported once (S6).
- A completion for a page handed over in the cycle after an invalidation's
  clear, and a final lookup in the cycle of the clear or held behind a full
  output queue: no write uses the old translation after the invalidate
  completion (P1, P2). The protocol models document lists these cases with
  their stimulus.
- A ring wrap whose next page faults, and an invalidation crossing an
  outstanding request for the same page.
- Throughput with four healthy sources and every function demanding, with
  long translation latency (DR9, DR10), and fairness with 32 VFs at mixed
  weights, each miss of 3% listed (DR15).
- An FLR with held reads and DMA in flight while another VF waits on the
  same refill.
