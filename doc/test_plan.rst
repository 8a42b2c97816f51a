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
     - sfe_basic, sfe_faults, sfe_recover, sfe_fail_recover, sfe_full,
       sfe_reset, sfe_reset_s3, sfe_cutoffs
     - packing against the noise log, detection within the SciPy bounds,
       quarantine, recover, drops, the cutoff table recomputed, a reset that
       loses a healthy window inside the conditioner, failures one and two
       cycles before a recover shown ahead of STARTUP and counted in
       SRC_FAILS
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
     - txa_random, txa_tight, txa_expired, txa_stream, txa_reset,
       txa_withdraw, pmux_random, pmux_busy, pmux_withdraw
     - headers decoded independently, credits, posted order, register
       completions behind posted, expired priority, withdrawn first beats
       never sent and never leaving a producer waiting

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
   * - top_fairness
     - 32 VFs at weights 1 to 8 hold window reads from reset with the PF
       idle, for 200,000 cycles: every VF within one block of its weighted
       share, and within 3% where the share is 33.3 blocks or more; the
       other shares are printed against 3%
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
   * - named_split_write
     - 2-DW writes on the PF and a VF with one DW unmapped, in either
       position, write the owned DW under its own byte enables and give one
       unsupported-request record each, and 2-DW reads across the same
       boundaries get Cpl UR
   * - named_zeroize_take
     - a window read of 2, 9 or 16 DW on the PF and on a VF sent from 20
       cycles before to 20 cycles after a POOL_ZERO go of its pool or of all
       pools, with the sources stopped until the sweep ends: a read ahead of
       the write on RX takes its words at once or gets the reset flag, a
       read behind it gets no word the zeroize destroyed, and at least one
       read gets the reset flag

A VF's weighted share is the number of bytes delivered to all VFs in the
window, times the VF's weight, over the sum of the weights of the VFs that
demand entropy (every VF in top_fairness and ring_throughput). The pool
manager grants whole blocks, so one grant is the closest a VF can end to its
share. We therefore require every VF to end within one block (32 bytes) of
its share when read-fed, and within one ring entry (64 bytes, two blocks)
when ring-fed. Because 3% of a share must cover one grant, the 3% target is asserted
only for shares of 33.3 blocks or more (read-fed) and 66.7 blocks or more
(ring-fed). The smaller shares that miss it are printed.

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
       per cycle in ring entries, every VF within one ring entry of its
       weighted share, and within 3% where the share is 66.7 blocks or
       more; the other shares are printed against 3%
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
   * - ring_wb_drop
     - two 128-entry rings, TX stalled for 20 to 8,000 cycles behind an
       entry of one ring, then its bus mastering off and on before TX
       resumes, at RING_THRESH 0 and at 1,000 with at most 900 entries: no
       vector 0 message, each write-back reports new entries that have all
       arrived, RING_MSGS 0, RING_WBS equal to the write-backs received
   * - ring_wb_count
     - one 64-entry ring returned a few entries at a time with random TX
       backpressure, quiet periods and bursts after a stall: an entry
       between every two write-backs that are not shutdowns, at most 8
       entries between them, and the last write-back and RING_PROD report
       the final producer index when quiet

Every ring test also checks: entries at RING_BASE + 64i in producer order,
16 DW with every byte enabled and no translated write while ATS is off,
write-back DW0 and DW1, at most 8 entries per write-back, each message
after an event of its vector and to its table entry, nothing from a
stopped ring after 400 cycles, and the counters once the sources are quiet.
PF vector 1 after a known-answer failure is checked by hl_kat.

Resets and recovery
===================

The recovery bench (``dv/tb/recovery``) runs the ring bench's host memory and
drivers with FLRs, resets, source recovers and zeroizes in traffic. It shares
its models, register access, FLR and drain tasks with the ring, ATS and
health benches (``dv/tb/common/bench_harness.svh``). Unlike theirs, its FLRs
keep no fence, so requests of the function may meet either edge. For every
FLR it checks that ``flr_done`` comes within 4,000 cycles, that every read of
the function open at ``flr_req`` is answered before ``flr_done`` (empty with
the reset flag unless its words were taken earlier), that the host receives
no posted TLP of the function from the cycle ``flr_done`` is seen, and that
all 512 words of the function's pool are zero words in that cycle. Requests
sent during the FLR must get UR, and the first register access after
``flr_done`` must find FN_LEVEL at 0.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - rec_flr_steps
     - FLR of a VF whose ring runs behind held-back posted credits, with
       four held reads waiting and its threshold vector pending while
       masked: the checks above, then every function register, ring
       register, table entry and PBA DW at its reset value, and the ring
       runs again once programmed
   * - rec_flr_steps_pf
     - PF FLR with twelve rings and four readers running: the checks above
       for every function, POOL_CFG and HRT_CFG back at reset; then VF
       Enable falling with the rings running again: GLB_VF bit 9 clear
       within 4,000 cycles, every VF pool zero, no VF TLP after that
   * - rec_flr_refill
     - six rounds in which a ring VF and a reading VF wait on the first
       refills after the sources resume, with the ring VF reset at a later
       offset each round: a read of the other VF waiting at ``flr_req`` with
       600 cycles or more to its deadline is served with words
   * - rec_flr_wb
     - six FLRs of a ring VF started once the posted credits are spent,
       with its entries or its write-back waiting, and the credits returned
       1,000 to 2,900 cycles after ``flr_req`` while four other rings run:
       the checks above, every write-back consistent with the entries that
       arrived before it, every entry and write-back counted by RING_ENTRIES
       and RING_WBS before ``flr_req`` arriving before ``flr_done``, at least
       one round with a write-back queued at ``flr_req``, and the other
       rings writing on
   * - rec_flr_share
     - 32 VFs saturating, four at each weight from 1 to 8, even VFs
       ring-fed and odd VFs reading, FLR of VF 6 after 60,000 cycles;
       compared with the same seed without the FLR (``rec_flr_share_nf``,
       run first): both runs must agree up to ``flr_req``, and over
       1,105,920 cycles from ``flr_req``, in which a weight-1 VF expects 30
       blocks, no other VF may lose 10% or more of the bytes it gets without
       the FLR. The loss from ``flr_req`` to ``flr_done`` is printed
   * - rec_flr_share_pf
     - the same traffic with a PF FLR instead, the weights, rings and
       readers set up again after ``flr_done``: FLR time within 4,000 cycles
       and every VF served again before the run ends
   * - rec_flr_inflight
     - 22 FLRs of a ring VF, each started at a set offset from the event
       that makes an entry ready (bus mastering returning over a full pool,
       or a doorbell), some with the posted credits spent and returned
       later, while two other rings and two readers run: the checks above,
       every ring and MSI-X register at reset, and cover points showing
       entries caught staged and on the TX port
   * - rec_flr_inflight_ats
     - the same sweep with ATS on and the host translation agent: entries
       also caught numbered, and an invalidate sent after each FLR
       completes, so the dropped writes' numbers retired
   * - rec_flr_mission
     - six FLRs of a VF with two held reads waiting and a ring entry staged
       while another VF's two reads wait on the same refill: the reset VF's
       reads end with the reset flag before ``flr_done`` and the other VF's
       reads get refill words
   * - rec_wb_queued
     - shutdown, disable, bus mastering off and FLR with a write-back
       waiting for credits, at thresholds 0, 3, 5 and 1,000: write-backs
       and threshold messages against the host model
   * - rec_wb_stuck
     - bus mastering off with write-backs queued behind other rings
   * - rec_wb_master_off
     - four rounds in which a write-back reporting one entry, against a
       threshold of 40, waits on the TX port or behind another VF's entry
       in the ring engine while bus mastering goes off, with the posted
       credits returned before or after bus mastering returns: no vector 0
       message until the host model's count reaches the threshold, then
       exactly one, and the ring counters against the host
   * - rec_flr_queued_drop
     - nine FLRs of a VF whose only entry waits in the ring engine behind
       another VF's write, stopped part way onto the TX port with the posted
       credits spent, with nothing of the reset VF in the TX arbiter at
       ``flr_req``: the checks above, no posted TLP of the reset VF from
       ``flr_req`` on, and the other ring draining. ``flr_req`` comes 0,
       100 or 400 cycles after the entry's grant, and the credits return
       300, 1,500 or 3,500 cycles after ``flr_req``
   * - rec_flr_queued_drop_late
     - the same with the credits returned 6,000 or 9,000 cycles after
       ``flr_req``, so the reset VF's FLR must not wait for them
   * - rec_msix_early
     - FLRs about 470 cycles after RX opens, with vector 1 messages and
       write-backs of shut-down rings waiting for credits returned 1,500
       cycles after ``flr_req``
   * - rec_msix_early_late
     - the same with the credits returned after 4,500 cycles and each ring
       enabled again as soon as its ``flr_done`` falls: nothing queued
       before the FLR reaches the host afterwards
   * - rec_reset_traffic
     - ``rst_n`` with held reads, ring writes, MSI-X messages and register
       reads in flight: no port active while it is low, reads outstanding
       at reset never completed, reads presented during reset taken in the
       first cycle ``rx_ready`` is high and reading reset values, then rings,
       messages and reads running again
   * - rec_recover_rings
     - recover of each source in turn with eight rings and four readers
       running: SRC_STATE in the access after the command, a window read
       right behind it, and every ring writing on
   * - rec_zeroize_rings
     - zeroize of one ring VF's pool and of every pool, twice each, polled
       with a FN_LEVEL read of a ring VF behind each poll and a window read
       after the last: no reset or busy flag on that read, every ring
       writing on

The entropy post-check runs after each of them, so a zero word, a repeated
word or a word of a reset pool in any entry or read fails the test. The
share, reset and zeroize tests start from a random state, and every test
runs with limited posted credits returned after random delays.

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

Translated rings
================

The ATS bench (``dv/tb/ats``) runs the rings of the ring bench with ATS on
and a host translation agent in place of the page tables. The agent maps
each function's IOVA space in blocks of 16 pages to host blocks that are
never reused. It answers every translation request after a latency chosen
per request, with success (W set, U once in a while, S ranges up to 64 KiB),
W clear, UR, CA, no answer or a late answer, and sends invalidate requests
at random or on the test's command. A page is moved by changing the map
first and then invalidating its whole block, as an IOMMU does, and the old
host pages die when the invalidate completion arrives. An invalidate may be
queued ahead of completions that are still waiting at the host.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ats_basic
     - one ring of 8 pages for 200,000 cycles with latencies up to 400
       cycles, a plain and a moving invalidate and then random ones. The
       next page is requested once the producer is in the second half of
       its page, and requests per crossing, ATC_REQS and ATC_INVALS match
   * - ats_cross
     - six rounds in which the host builds an answer from the old map,
       moves the block and invalidates it, with the invalidate ahead of the
       completion in four rounds and behind it in two. No write reaches an
       old page after the invalidate completion, and the page is requested
       again
   * - ats_wrap_fault
     - five rings of two pages lose their base page while in the second
       page, and the prefetch at the wrap gets W clear, UR, CA or no answer
       twice, or W clear then CA, with ATC_TIMEOUT written as 100 (so it
       holds 1,024). Each is retried once, within 64 cycles of a fault
       answer or 1,024 cycles after an unanswered request, and shuts down
       with cause 4, 5, 6, 7 and 7, RING_FAULT at the base, the status
       write-back after the ring's data and vector 1 (ATC_FAULTS 10)
   * - ats_dr1
     - posted header credits held until a ring write waits behind them and
       an invalidate drains, then FLR, ring disable or bus mastering off.
       The invalidate completion comes once credits return, and at least
       one write was dropped (DR1)
   * - ats_dr2
     - four late answers after a 1,024-cycle timeout while four other rings
       keep the slots busy. A slot is reused before a late answer, each
       late answer gets one unexpected-completion record, and its page is
       never written (DR2, S6)
   * - ats_dr10
     - 32 rings of 4 pages for 2,100,000 cycles, each past the prefetch of
       its third page with the cache exactly full, and no page requested
       twice (DR10)
   * - ats_r2
     - ATS enable cleared three times while the host moves the ring's block
       and set again 500 cycles later. Writes are untranslated while it is
       low, and after it returns the page is requested again and no write
       reaches the old pages (R2)
   * - ats_r4
     - two bursts of 13 invalidates to two functions, some moving pages,
       with posted header credits held. RX never stalls over 8 cycles, every
       ITag completes once after the release, and ATC_SWEEPS reaches 2 (R4).
       In the second burst the swept function has a request open, whose
       answer from the old map arrives after the sweep began. It is
       discarded and the page is requested again
   * - ats_throughput
     - every VF ring-fed with ATS on and a translation latency of 2,000
       cycles gives at least 0.95 bits per cycle over 200,000 cycles from
       reset (DR9), and ATC_REQS and ATC_MISSES are printed
   * - ats_random_s1 to _s3
     - six rings with ATS on or off, random sizes and addresses, every
       answer kind, latencies up to 3,000 cycles, a timeout of 4,096, random
       and moving invalidates, ATS enable and bus mastering toggled, FLR,
       unmatched completions, rings restarted after a fault shutdown, held
       readers and register reads, random initial state
   * - ats_withdraw
     - ATS enable falls while a translated write waits behind held posted
       credits: after the fall a translated write of that VF may appear only
       within the 9 beats the posted port had already taken
   * - ats_credits_zero
     - posted data, non-posted header and non-posted data credits start
       finite at zero: no translation request and no ring entry appear,
       requests leave once header credits return, ring writes wait for
       posted data credits, then 200 entries match the reference
   * - ats_master_off
     - an unmasked vector's message waits behind held posted credits when
       bus mastering goes off: no message within the same 9-beat bound, the
       pending bit reads 1, and the message arrives once bus mastering
       returns

Every ATS test also checks, beside the ring bench's checks:

- A translated write goes to a host page that the agent granted to that
  function, that has not died, and whose IOVA is the ring's next entry.
- No translated write arrives more than 400 cycles after ATS enable falls,
  and no untranslated ring entry arrives while ATS is on, except for a page
  answered with U.
- A translation request is a 4-DW MemRd of 2 DW with every byte enabled,
  for a page of the function's ring. It reuses no slot that still waits for
  its answer, nor the tag of a request that was never answered.
- An invalidate completion goes to the agent's ID with a count of 1 and one
  ITag bit, for an ITag open on that function, once. Every invalidate
  completes within 40,000 cycles.
- Every late or unmatched completion gets one unexpected-completion record,
  and no other completion gets one.

Health, errors and statistics
=============================

The health bench (``dv/tb/health``) uses the ring bench's host memory, and
every test runs with rings, held reads and random posted and completion
credits. Source failures come from the noise model, and the entropy
post-check runs after each test.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - hl_quarantine
     - ten repetition-count and adaptive-proportion failures at random
       window positions (two on the last sample) with two rings and two
       readers running. SRC_QUARS counts each within 64 cycles, the source
       goes DEGRADED with one more SRC_FAILS, CND_QDROPS lies between the
       last-sample failures and SRC_QUARS, and no byte of a failing window
       is delivered.
   * - hl_all_failed
     - the four sources stuck one after another. Each of the ten state
       changes sends one PF vector 0 message, reads with every source
       failed complete within 2,000 cycles and carry FFh as source states,
       and the rings take nothing for 12,000 cycles once the pools are
       spent and resume after SRC_CTRL recovers one source.
   * - hl_kat
     - known-answer failures at reset, on a rerun that stays broken and on
       a rerun with words in the pools. CND_STATUS shows the failure,
       reads are empty without the delivering flag once the pools are
       drained, rings and CND_DIGESTS stay still, and each failure gives
       one uncorrectable internal record of the PF and one PF vector 1
       message (pending in the PBA until MSI-X is enabled). A passing
       rerun brings delivery back.
   * - hl_errors
     - with err_ready low, double errors in a held read and a ring entry
       and a malformed and a poisoned request fill the queue. Malformed and
       poisoned translation completions and invalidate requests, an
       unexpected translation completion and two more requests then set
       pending bits, each with one PF vector 1 message. After release the
       four records come in order, followed by one overflow record per
       pending bit, lowest function first. A ring shutdown reaches the
       VF's vector 1 and never the error port. GLB_ERR_SENT and GLB_ERR_OVF
       match the records.
   * - hl_master_off
     - a failed known-answer rerun and a source going to DEGRADED and FAILED
       while PF bus mastering is off: no PF message, PBA bits 1:0 read 1,
       and once bus mastering returns each vector sends exactly one message
       and its pending bit clears
   * - hl_stats
     - held, busy and expired reads, rings with threshold messages, a
       double error, a quarantine, bad requests and an unexpected
       completion. With the sources quiet, FN_*, RING_*, HRT_*, GLB_ERR_*,
       POOL_DED, POOL_SEC, ATC_* and SRC_SAMPLES, SRC_FAILS and SRC_QUARS
       equal the models' counts, and 8 x CND_DIGESTS equals the words
       granted or left in the pools, or one digest more.

The quarantine itself is not visible at the ports, so we take the SRC_QUARS
count as its observable. A PF read of SRC_QUARS is started every 2 to 6
cycles around each failure, and a read accepted on RX more than 64 cycles
after the failing sample's input cycle must return the new count. The input
cycle is the cycle in which the failing sample is on ``src_bit`` with
``src_valid`` high. With seed 61 the last read that still saw the old count
was accepted no later than the input cycle, and the new count was returned
within 19 cycles of it.

CND_QDROPS is only checked over the whole test, because a quarantined
digest can wait behind one that the pool manager holds and be dropped late.

hl_kat breaks the known-answer test with a force on bit 0 of the round
logic's ``e_low_s1`` in the conditioner, as cnd_kat_fail does in the unit
bench. The path is kept in ``dv/tb/health/health_paths.svh``. The force
would also corrupt windows that finish while it is held, so the sources
pause before the rerun that fails with words in the pools. We read "reported
once" as once per failed test run, so each of the three failures must give
its own record and message.

Cover points
============

``make coverage`` builds every bench under Verilator with line and user
coverage, runs every test of ``make list-tests`` on it and merges the counts
of all tests. Tests whose benches have the same top module and file lists
share one build (``msix_table`` runs on the ring bench). In ``make ci`` the
coverage step runs beside the others, and the builds and runs of every step
share the ``JOBS`` slots of one ``make``. The Python post checks are left to
``make test``. Only the files under ``rtl`` are judged. The target fails when:

- line or branch coverage of the RTL is below 90%;
- a cover point of the checkers or of the table below is not hit;
- a test fails under Verilator, unless it is listed under "Failing tests" in
  the known issues;
- a bench does not build, a test writes no coverage data, a line of the data
  cannot be read, or the report lacks a figure;
- an exclusion has no reason, names no existing file, lines or test, or
  excludes a line that a test reached.

Verilator counts a point for each procedural block, each ``if`` and
``else`` arm, each case item and each side of a ``?:``. We take all but the
blocks as branches. A continuous assignment without ``?:`` has no point of
its own, so it is judged only through the logic that reads it. Each
exclusion in ``dv/coverage/exclusions.txt`` names a file and its lines, or a
test left out of the run, with the reason. The present exclusions are the
SRAM macro's behavioural model, the SECDED constant functions (evaluated
only at elaboration) and the unreachable default arm of the FLR state
machine. No test is left out.

The files under ``dv`` are built without line and branch points
(``dv/coverage/rtl_only.vlt``), which leaves their cover properties in
place, and Verilator writes each model as six groups of files
(``--output-groups``). With both, a top-level bench compiles in about half
the CPU time it took with bench points and one file per class. Under Verilator the test
sequence of a top-level bench, with its tasks inlined, becomes one C++
coroutine of 25,000 to 100,000 lines. Output splitting cannot divide it, and
the compiler needs many minutes for it at any optimisation level, so a file
holding a coroutine longer than 10,000 lines compiles at ``-O0``, as does a
group that includes such a file. The rest of the model compiles at ``-O1``,
because a test runs more than twice as long at ``-O0`` (``ats_basic``).
Each test runs under a one-hour limit, and the longest runs start first.

Seven tests run shorter in the coverage run than in ``make test``.
Their plusargs for the coverage run are set in ``dv/coverage/coverage.mk``
(or as ``<test>.cov_args`` in a bench's ``test.mk``) and go ahead of the
test's own, because a bench reads the first of two equal plusargs.
``make test`` still runs them in full, with every check. The coverage
figures are those of the shorter runs:

.. list-table::
   :header-rows: 1

   * - tests
     - in ``make test``
     - in the coverage run
   * - ring_mixed_s1 to ring_mixed_s6
     - 150,000 cycles of mixed ring traffic (``RUN_CYCLES``)
     - 60,000 cycles
   * - ring_throughput
     - a window of 200,000 cycles (``WINDOW``)
     - 100,000 cycles

The other tests run in full. Shorter runs of rand_s1 to rand_s6 (100,000
cycles) left a traffic class without a count, shorter runs of ats_random_s1
to ats_random_s3 crossed no page, and a window of 100,000 cycles failed the
throughput and fairness bounds of top_throughput and top_fairness, so these
keep their full length.

The cover points are ``cover property`` statements in
``dv/checkers/cm_cover.sv`` and ``dv/checkers/cm_flr_cover.sv``, bound into
the units of ``cm_top``, so only the top-level benches count them. A point
that no test hits stays in the file and fails the target. The last column
names the tests that hit each point, or the tests we expect to hit it where
none does yet.

.. list-table::
   :header-rows: 1

   * - cover point
     - what it shows
     - tests
   * - c_inval_crosses_request
     - an invalidate clears a page while a translation request for that page
       is waiting to be sent or answered
     - ats_cross, ats_dr2, ats_r4, ats_random_s1 to _s3
   * - c_stale_completion
     - the answer to such a request arrives after the invalidate
     - ats_cross, ats_dr2, ats_r4, ats_random_s1 to _s3
   * - c_flr_held_dma_refill
     - a VF enters FLR with held reads waiting and ring entries in flight
       while another VF waits for words from the pool refills
     - rec_flr_mission
   * - c_fail_last_sample_compressing
     - a health failure on the last sample of a window whose first block the
       conditioner has already taken
     - named_dr3_last_sample, hl_quarantine
   * - c_ded_held_read
     - a double error in a word that a held read takes
     - named_dr14_ded, hl_errors, hl_stats, rand_s1
   * - c_ring_wrap_fault
     - a ring stops on a translation fault of its first page, after its
       prefetch at the wrap asked for that page
     - ats_wrap_fault
   * - c_hrt_full
     - all 32 tracker entries in use
     - top_read_bound, top_random_all_s1 to _s6, rand_s1 to _s6
   * - c_atc_slots_full, c_atc_misses_full
     - all 8 request slots busy, and all 4 held misses waiting for a slot
     - ats_dr10, ats_throughput
   * - c_errq_spill, c_errq_overflow_record
     - an error record goes to a pending bit because the queue is full, and
       an overflow record leaves on the error port
     - named_dr13_errq, hl_errors, msix_table
   * - c_ph_zero, c_pd_zero, c_nph_zero, c_npd_zero, c_cplh_zero,
       c_cpld_zero
     - a finite credit type has nothing left while a TLP of its class waits
       at the head of its port
     - PH: ats_dr1, ats_r4, rec_flr_wb. CPLH and CPLD: top_credit_starved,
       top_read_bound. PD, NPH and NPD: ats_credits_zero (NPD only with a
       finite limit of zero, because no request of the block carries data)
   * - c_inval_full_pending
     - the invalidate queue is full while ITags wait in pending bits
     - ats_r4
   * - c_inval_sweep
     - a sweep starts
     - ats_r4
   * - c_shutdown_doorbell, c_shutdown_base, c_shutdown_size
     - a ring shuts down on a bad doorbell, an unaligned base or a bad size
     - ring_shutdown, hl_errors, msix_table
   * - c_shutdown_xlat_w, c_shutdown_xlat_ur, c_shutdown_xlat_ca,
       c_shutdown_xlat_timeout
     - a ring shuts down on a second translation fault, with causes 4 to 7
     - ats_wrap_fault
   * - c_msix_vector_masked, c_msix_function_masked, c_msix_disabled
     - a message event for a vector that is masked, whose function is
       masked, or whose function has MSI-X disabled
     - msix_table, ring_mixed_s1, ats_master_off
   * - c_msix_bus_master_off
     - a message event for a function with bus mastering off
     - hl_master_off
   * - c_msix_pending_sent
     - a message is sent for a pending bit that had waited on a mask, a
       disable or bus mastering
     - msix_table, hl_kat, ats_master_off
   * - c_msix_withdrawn
     - a message descriptor offered to the TX arbiter is withdrawn because
       its vector may no longer be sent
     - ats_master_off, ring_stress
   * - c_flr_staged
     - a VF FLR starts while one of its ring entries is staged in the ring
       engine
     - rec_flr_inflight, rec_flr_inflight_ats, rec_flr_mission,
       rec_wb_queued
   * - c_flr_numbered
     - a VF FLR starts while one of its ring entries holds a translation
       number
     - ats_dr1, rec_flr_inflight_ats
   * - c_flr_on_port
     - a VF FLR starts while one of its ring entries is on the TX port
     - rec_flr_inflight, rec_flr_inflight_ats, rec_wb_queued
   * - c_flr_ring_work
     - ring work of the function is left in the third cycle of its FLR
     - ats_dr1, rec_flr_inflight, rec_flr_inflight_ats, rec_flr_mission

Random top-level test
=====================

The random bench (``dv/tb/random``) runs every traffic class at once for
250,000 cycles from a random initial state, on six seeds (rand_s1 to
rand_s6): held reads of every length from 1 to 16 DW with busy and expired
reads, rings with ATS toggled on and off, translation answers W clear, UR,
CA and none with random latencies, invalidates and remapped pages, register
writes and reads checked against the reference model with about 170
statistics compared, malformed, poisoned and unsupported requests, VF and PF
FLRs with reads sent across their edges, VF Enable cycled, health faults,
recovers inside a window, zeroizes, known-answer reruns that pass and fail,
single and double errors in pool words (one in the word a held read is
about to take), a double error in a staged ring entry, a full error queue,
PF MSI-X vectors 0 and 1, and posted-credit holds. It checks the three
properties throughout:

- every block reaches at most one function, once (the entropy post-check);
- every non-posted request gets exactly one completion with its requester
  ID and tag (the controller model's scoreboard, drained at the end);
- no write uses a page after its invalidation completes (the translation
  agent), and ring data come before their write-back, which comes before
  MSI-X (the host memory model).

The run prints a count for each class and fails if a class it was meant to
run has a count of zero.

Two classes are set up so that their outcome is known exactly:

- Ring entry double error. A ring VF's pool is zeroized with bus mastering
  off, so that the next grant is words 0 to 15. Once the pool holds them, one
  word gets two bit errors through the pool SRAM model and bus mastering
  returns. The entry must be discarded and a fresh one written, with
  RING_DISCARDS, FN_DED and POOL_DED each one higher and one corrected
  internal error record for the VF. RING_DISCARDS is checked exactly on a
  VF with ATS off, and as rising otherwise.
- Full error queue. Traffic pauses, no late translation answer is left, and
  the error port is drained. With ``err_ready`` low, four bad requests fill
  the queue and two to five more follow, sometimes two of the same function
  and type. Each of these must raise exactly one PF vector 1 message before
  the next is sent. On release the port must carry the four queued records
  with their headers, then one overflow record per pending bit, lowest
  function first and then lowest type, with an error of a function above 32
  in the PF's bit. GLB_ERR_SENT and GLB_ERR_OVF must rise by the same counts.
  The reference model gives each request's error type.

Not covered yet
===============

- A final lookup aimed at the exact cycle of a clear (P2) from the top-level
  ports. The cache bench covers it cycle by cycle (atc_p2).

Formal proofs
=============

``make formal`` runs nine SymbiYosys proofs from ``dv/formal``, one job per
``.sby`` file, and ``make ci`` runs it too. Each job wraps one unit as it is
in ``rtl`` in a module that holds the properties and the assumptions. A
proof passes only when sby reports PASS, so a failed, undecided or timed-out
proof fails the target. Yosys takes no SVA implications or sequences, so the
wrappers state each property as an immediate assertion over registered
history. The same properties are written as concurrent SVA in
``dv/checkers/cm_formal_sva.sv`` and ``dv/checkers/cm_formal_hrt_sva.sv``,
which every bench that reads ``units.f`` binds. The held-read bench binds
the second file too, so the held-read, top-level, named, ring and recovery
tests check them as well. The reference models of the error queue and
of the round robin are written once, in ``dv/checkers/cm_formal_ref.svh``,
and both the proof wrappers and the SVA include them.

Most units are proved at the size the design uses. The FIFO is proved at
8 bits and 4 entries. The held-read tracker is proved on a copy of ``rtl``
in the build folder with 4 entries and a deadline of 16 cycles (the sizes
are set in ``dv/formal/formal.mk``). Its proof follows one requester ID and
tag, chosen freely and held constant, and limits reads to two tags of one
requester and to functions 0 and 1. The tracker only stores and moves IDs
and tags, so two tags are enough to tell the followed read from the others,
and two functions cover reads of the same and of another function.

Inputs are free except for these interface rules:

- valid, once high, stays high until the transfer, except that the ring
  engine and MSI-X may withdraw a first beat, and a TLP starts with its
  descriptor beat (top-level ports, TX arbiter ports)
- RX decode never sends a completion flagged expired, because its port
  carries register completions only, and raises error types 0 to 3 only
- a refill commits only into free words of the 512, and a zeroize clears a
  pool only after the grants already issued have finished (pool manager)
- a requester reuses a tag only after the first beat of its completion is
  taken, and reads are 1 to 16 DW long (held-read tracker)

The held-read proof also leaves the pool, the claims, the room checks, the
deadlines, the word credits and word collection free (``cutpoint``), so it
covers every order in which they can let reads go, the pool's grants and
words included.

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - engine
     - result
     - time
   * - FIFO order: every entry leaves once, in push order and unchanged
     - ``cm_fifo`` (8 bits, 4 entries)
     - abc pdr
     - full
     - 6 s
   * - posted merge: a TLP passes whole, a producer's beats pass in order and
       unchanged, and only a withdrawn first beat leaves the port untaken
     - ``cm_txa_pmux``
     - abc pdr
     - full
     - 21 s
   * - round robin: a port that stays ready sees at most 3 ordinary grants to
       other ports before its own, and the expired lane and then the expired
       completions go first
     - ``cm_txa_arb``
     - abc pdr
     - full
     - 3 s
   * - pool words: each job of a pool starts where the last one ended and
       holds only committed words not yet handed out, and a held read gets
       min(wanted, level)
     - ``cm_pool_take``
     - smtbmc yices, k-induction, depth 6
     - full
     - 27 s
   * - error queue: the error port follows a reference queue written from
       the error-report rules, so every error is sent once or folded into
       one overflow record
     - ``cm_ctl_errq``
     - smtbmc bitwuzla, k-induction, depth 6
     - full
     - 104 s
   * - ordering: a register completion starts on TX after every posted TLP
       whose first beat was taken in an earlier cycle, and TLPs never
       interleave on TX
     - ``cm_txa``
     - abc bmc3
     - bounded, 15 cycles from reset
     - 238 s
   * - held reads: a completion whose first beat is taken, on either lane,
       carries the ID and tag of a read taken from RX decode and not yet
       answered, so no read gets two completions and none leaves without
       its read
     - ``cm_hrt`` (4 entries, deadline 16)
     - smtbmc yices
     - bounded, 9 cycles from reset
     - 185 s
   * - invalidation drain: an invalidate completion leaves only after
       every write answered up to the cycle after its clear has retired,
       write numbers are given in order from 0, and each invalidation gets
       exactly one completion
     - ``cm_atc``
     - smtbmc bitwuzla, k-induction, depth 4
     - full
     - 176 s
   * - clear: after an invalidation's clear, a lookup of a page in its range
       misses until a translation request for the page is sent again, and
       the completion of a request sent before the clear installs nothing
     - ``cm_atc``, sweep state and timeouts cut free
     - smtbmc bitwuzla
     - bounded, 16 cycles from reset, not in ``make formal``
     - 644 s
   * - block 0 (design review S1): a source has at most one block 0 in a
       context, and none while its midstate waits for block 1
     - ``cm_cnd``, known-answer state and result cut free
     - abc pdr
     - full
     - 100 s

The arbiter bound is 3 rather than 4 because the expired lane never gets an
ordinary grant. The pool proof watches one pool, chosen freely and held
constant. It and the error-queue proof also assert that the unit's state
matches their model (level and read pointer, queue slots and pending bits),
which makes the properties inductive.

The held-read proof also asserts, in every cycle, that the reads held with
the followed ID number at most one while the read is open and none
otherwise, counted over the arrival queue, the entries, the job, in-flight
and record queues and the expired lane, with a completion stream counted
until its first beat is taken.

The held-read proof is bounded. The count is the strengthening that a full
proof needs, but k-induction with it (smtbmc at depths 2 and 4, stopped
after 5 to 10 minutes) and pdr (stopped after 7 to 15 minutes) did not
finish, and each further cycle of bounded depth costs about twice the one
before. Nine cycles are enough for a read to pass from RX decode through
the queues to a first beat taken on either lane (six cycles at the least),
and the fault below is found at cycle 5. A formal
form of the read bound was also tried, at the same sizes with the pool and
the TX arbiter each holding a step for at most 2 cycles, and pdr did not
close it in 15 minutes.

The ordering proof is bounded. With pdr it did not close in 10 minutes, and
it did not close either with the credit checks and the expired flags cut
free, which removes the credit counters from the problem. A reachability
argument does not close the gap, because the posted counts and the
snapshots kept with each register completion are 8-bit counters that reach
values no 15-cycle run from reset can reach. A full proof needs invariants
that tie the snapshot of every register completion in the port buffer to
the posted TLPs still in the posted port and the one granted but not yet
started, and these are not written yet. Fifteen cycles are enough for a
posted TLP and a register completion to be taken, granted and started, and
the fault below is found at cycle 8. The design also holds a completion
behind posted TLPs taken in its own cycle, which is stricter than the
property.

These properties of the requirements stay with simulation:

- the read bound (2,000 cycles from arrival to the first beat on TX). The
  held-read SVA asserts that the first beat of every completion is taken
  by the TX arbiter within 2,000 cycles of its read's arrival, and
  ``top_read_bound`` and ``top_read_bound_edge`` measure the bound at the
  top level. The formal proof covers the tracker's identity properties
  only.
- the SHA-256 match of every delivered block and the exactly-once delivery
  of conditioned blocks (the entropy post-check)
- translation, invalidation and the order of ring data, write-back and
  MSI-X (the translation agent and the host memory model, and the rumur
  model for the handshake)

The times are wall-clock times of each proof run once through its make
target, one after another (about 10 minutes in all), with other proofs and
simulations running beside them on a loaded machine.

The two cache proofs run on the whole unit at its own size (64 entries, 8
request slots, 33 functions, an invalidate queue of 4). Each follows one
item chosen freely and held: one function and ITag together with one
numbered write for the drain, and one function and page together with one
translation request for the clear. The drain proof covers the
requirements' rule that an invalidation drains before its completion is
sent, and the two together give the cache's share of "no write uses a
translation after its invalidation completes". The clear cycle and the
completion hand-over are taken at the RX decode outputs inside the unit,
and an install at the interface between the request slots and the
entries. A completion reaches
the entries in its own cycle or the next, so the clear proof checks both
cycles. Helper assertions on the invalidate queue, the engine and the
lookup numbering make the drain proof inductive. A change of internal
timing on those paths may need them updated, while the properties
themselves stay at the ports.

The clear proof did not close by induction. With its helpers on the slots
and the entries, the step at depth 2 was still running after 20 minutes,
so it is a bounded check of 16 cycles. We count about 13 cycles from
reset for the shortest path to a stale hit (a lookup miss, its request, the
completion and install, then the invalidate and a lookup after it), and the
planted fault below gives a stale install at cycle 10. The sweep state,
the lookup pause and the slot deadlines are cut into free values, so sweep
clears and timeouts can happen at any cycle inside the bound, which only
adds behaviour. Its helper assertions are checked within the bound as
well. It takes about ten minutes, so it runs on its own
(``make formal-atc_clear``) and not in CI. The times of the three new rows
come from single runs of their own targets on the same loaded machine. The
drain proof used 133 s of CPU time, the clear proof 435 s and the
conditioner proof 57 s.

The cache proofs make these assumptions beyond free inputs:

- the ring engine retires write numbers in order, at most one per cycle and
  never one not yet given, and holds fewer than 128 numbered writes
- the host does not reuse an ITag of a function before its completion
- RX decode passes functions 0 to 32, and for the clear proof each TLP
  starts with its header beat

The conditioner proof leaves the source front end, the pool and the
register bus free. The known-answer test's state and result are cut into
free values, which removes the SHA-256 datapath from the proof and lets the
conditioner start taking blocks at any cycle. This only adds behaviour, so
the proof still holds for the real test.

Simulation alone checks the rest of the drain and clear rules: the sweep's
completions going to the latest requester ID, the clears on an ATS enable
fall and FLR, and the end-to-end rule that no write uses a page after its
invalidation completes, which needs the ring engine and the host (the
protocol models and the random bench's translation agent). The simulated
form of the cache properties checks every invalidation, page and request
rather than one chosen item. It is in ``dv/checkers/cm_formal_sva_atc.sv``
and ``cm_formal_sva_cnd.sv``, bound in the cache and conditioner benches
and, through ``units.f``, in every bench of the whole block.

The times are wall-clock times of one ``make formal`` run (9 minutes 38
seconds in all) with the project's simulations running beside it on a
loaded machine. The six proofs used about 3 minutes of CPU time together.

``make formal-faults`` copies ``rtl`` into the build folder, puts one fault
into the copy for each proof and passes only if every proof then fails.
The two cache faults lie deeper than the drain proof's induction depth, so
their runs are bounded checks of 16 cycles without the helper assertions,
and the failure comes from a property at the ports. Each took 3.5 to 5.5
minutes, most of it spent building the bit-level model.

.. list-table::
   :header-rows: 1

   * - proof
     - fault
     - failed assertion
   * - fifo_order
     - a push while full is taken
     - ``fifo_order``, cycle 8
   * - pmux_whole
     - the lock is ignored, every beat picks afresh
     - ``pmux_whole``, cycle 7
   * - arb_fair
     - the rotation pointer never moves
     - ``arb_fair``, cycle 9
   * - pool_take
     - a held read is granted the words it wants whatever the level
     - ``take_held`` and ``take_level``, cycle 5
   * - errq_kept
     - an error that finds the queue full sets no pending bit
     - ``errq_kept``, cycle 4
   * - txa_order
     - a register completion never waits for posted TLPs
     - ``txa_posted_first``, cycle 8
   * - hrt_once
     - a tracker entry stays valid after its read is picked
     - ``hrt_held``, cycle 5
   * - atc_drain
     - the drain finishes one write number early
     - ``atc_drain_done``, cycle 14
   * - atc_clear
     - a clear marks only requests not yet sent as stale
     - ``atc_stale_drop``, cycle 10
   * - cnd_block0
     - a block 0 is eligible while another block 0 of its source is in a
       context
     - ``cnd_block0_once``, cycle 8
