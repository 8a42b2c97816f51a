=========
Test plan
=========

Every test is self-checking, runs on a fixed seed with a cycle watchdog and
with the bound assertions of ``dv/checkers`` on, and is started with
``make test-<name>``. Expected values come from the top-level reference
model, from SV models written from the specification, or from Python
(SHA-256 and AES-256 from the cryptography package, health-test figures
from SciPy).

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
       pool_starve, pool_ring_cap, pool_flr_pair, pool_ring_race, pool_reset,
       pool_seed, pool_seed_refusal_wait, pool_seed_held_wait
     - refill shares against an SV model, caps, level after commit, zeroize
       races, single and double errors, the review cases R1, R3 and R5, a
       ring take racing a held read's claim at ten offsets; seeds against
       the word model (the first 12 of 16 words in beat order), a seed held
       back by a held-read claim, a second request, the deadline, the
       seed-wanted flag filling a pool to 16 words and no further, FLR,
       a double error, no healthy source, FN_SEEDS and FN_WORDS; requests
       offered back to back while a refusal of each status waits for
       ``seed_rsp_ready`` or behind an OK answer, with ``seed_req_ready``
       low until the refusal's beat is taken; requests offered while a held
       request's EMPTY or OK answer waits for the port, all refused, never
       more than two open, and the next request held once the last beat
       is taken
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
     - one completion per read, oldest first before the deadline, deadline,
       32 reads at once, busy, FLR, expired reads on an empty pool leave by
       their own lane
   * - RX decode and function control
     - rxd_smoke, rxd_smoke_rinit
     - every row of the error table, prefixed TLPs alone and back to back
       with normal ones under backpressure, register bus, rx_np_ok,
       requester IDs, FLR sequences, error queue, the FLR flag of every
       completion (set for requests taken while their function is in FLR)
   * - TX arbiter
     - txa_random, txa_tight, txa_expired, txa_stream, txa_reset,
       txa_withdraw, txa_kill, txa_flr_cpl, pmux_random, pmux_busy,
       pmux_withdraw
     - headers decoded independently, credits, posted order, register
       completions behind posted, expired priority, withdrawn first beats
       never sent and never leaving a producer waiting; in txa_kill, bus
       mastering, FLR and ATS enable of four functions dropped for 1 to 60
       cycles at random, with each taken request reported as sent exactly
       when the bench's model found its function never killed from its
       first beat on, dropped ones absent from TX and their credits given
       back. The arbiter's checker, bound in every bench with the arbiter,
       asserts that no memory request starts on TX unless its function had
       bus mastering on and no FLR in the cycle before. In txa_flr_cpl,
       40% of the register completions carry the FLR flag beside the kills
       of txa_kill, and ``txa_ctl_pending`` is checked every cycle against
       the bench's count, which leaves flagged completions out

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
   * - top_read_bound_edge_stall
     - as top_read_bound_edge with ``tx_ready`` otherwise high, a 300-cycle
       TX stall over the first deadlines and short stalls while the expired
       completions drain; prints the longest wait with ``tx_ready`` high
   * - top_read_bound_stall
     - every function keeps four window reads in flight while ``tx_ready``
       is low for 1,000 cycles in every 3,000, credits at the condition
   * - top_read_bound_cred1
     - 17 functions keep four window reads each in flight on 1 completion
       header and 4 data credits returned within 60 cycles; the bound's
       checker excuses the reads, and each still gets one right completion
   * - top_credit_starved
     - the random mix with completion credits outside the condition for
       the first half, whose reads the bound's checker excuses and counts,
       and a grant of 16 header and 64 data credits for the second half,
       whose reads it times; prints the worst latency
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
   * - named_kat_drain
     - a known-answer rerun written while finished windows wait in the
       conditioner, held for 2,000 cycles with no function active and then
       released by one VF's 2-DW reads: header bit 19 of 1-DW reads sent
       every 5 to 20 cycles reads 1 up to the release, falls once while the
       test runs and reads 1 once CND_STATUS shows the pass, and CND_DIGESTS
       shows drained digests reaching a pool before the pass

A VF's weighted share is the number of bytes delivered to all VFs in the
window, times the VF's weight, over the sum of the weights of the VFs that
demand entropy (every VF in top_fairness and ring_throughput). The pool
manager grants whole blocks, so one grant is the closest a VF can end to its
share. We therefore require every VF to end within one block (32 bytes) of
its share when read-fed, and within one ring entry (64 bytes, two blocks)
when ring-fed. Because 3% of a share must cover one grant, the 3% target is asserted
only for shares of 33.3 blocks or more (read-fed) and 66.7 blocks or more
(ring-fed). The smaller shares that miss it are printed.

Seed port
=========

The seed tests run in the top-level bench with an engine model on the seed
port (``dv/models/cm_seed_agent.sv``). It sends requests with the generation
bit flipped each time, as the engine does, and takes every answer beat. The
reference model judges each request by the rules of "Seeds" in the
interface specification in the cycle after it is taken, and the answer must
be one that the rules allow. For a request judged while the held request's
answer is already on the port the model accepts a hold or a refusal, which
is looser than the rules (the pool bench's ``pool_seed_held_wait`` checks
that such a request is refused EMPTY). A refusal goes to the oldest refused
request with its generation bit. The agent checks that an OK answer is three
beats and any other answer one beat without data, that
every answer comes within 2,000 cycles of its request while
``seed_rsp_ready`` stays high, and that a refusal comes within 16 cycles. It
writes every OK seed into the delivered-block log, so the Python check
follows seed words through the pool as it follows window and ring words. For a function whose pool gives only seeds and ring entries,
each seed must be the first 12 words of two whole digests. The 4 words a
seed discards are marked used, and a seed word that reaches another function,
or reaches its own twice, fails the test. FN_SEEDS and FN_WORDS (16 words per
seed) are read when nothing is in flight.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - top_seed_basic
     - eight seeds each for the PF, among its own window reads at a cap of 2
       blocks, and for VF 3, with ``seed_rsp_ready`` at 70%: every answer
       OK and its words from logged windows; RESET for a VF that does not
       exist and for instance 40
   * - top_seed_bound
     - a seed on an empty pool, then one request from every function at
       once on empty pools and again on pools that the seed-wanted flags
       filled to 16 words: every answer within 2,000 cycles, the second
       wave all OK
   * - top_seed_failed
     - a request held while the only source is healthy, whose source fails
       before a digest is made: EMPTY at the deadline; requests once no
       source is healthy: UNHEALTHY at once
   * - top_seed_wanted
     - a VF at weight 1 seeding while the other 31 VFs read at weight 4:
       its first request EMPTY at the deadline, its pool then filled to 16
       words by the seed-wanted flag, and its retry OK within 64 cycles
   * - top_seed_ring
     - a ring VF at a cap of 2 blocks asks for a seed every 1,000 to 3,000
       cycles for 60,000 cycles: at least 20 entries and 15 seeds, every
       seed OK, no gap of 8,000 cycles between entries
   * - top_seed_flr
     - a waiting request of a VF and of the PF meet an FLR of their
       function and of the PF: RESET within 64 cycles of ``flr_req``, RESET
       at once during the FLR, OK again afterwards
   * - top_seed_second
     - a second request of a function that holds one: EMPTY within 16
       cycles with its own generation bit, the held request answered later
   * - top_seed_overlap
     - with ``seed_rsp_ready`` high and the pools dry, a second request
       taken two cycles before the first one's EMPTY, refused while that
       answer leaves, and a third taken as the refusal leaves and held to
       its own deadline; then requests of one function back to back for
       2,600 cycles from a held request's take, exactly one of them held
   * - top_seed_ded
     - two flipped bits in a word of the two digests a seed takes: EMPTY
       before the deadline, no word of the two digests delivered, FN_DED 1
       and one corrected internal error record; the next seed OK
   * - top_seed_throughput
     - the PF and VFs 1 to 30 hold window reads from reset while VFs 31 and
       32 ask for seeds, for 200,000 cycles: at least 0.95 bits per cycle
       counting window bytes and 48 bytes per OK seed, and at least 10
       seeds delivered
   * - top_seed_refusal_wait
     - a VF holds a request on a pool that stopped sources leave below 16
       words, and three more of its requests, each with the generation bit
       the held one does not carry, are offered back to back. The first is
       refused while ``seed_rsp_ready`` is held low for 1 to 11 cycles,
       while another VF's OK answer waits on the port, or with the port
       free: each refused EMPTY, ``seed_req_ready`` low from the cycle after
       each take until the cycle in which the port takes its refusal's
       beat, and the held request EMPTY at its deadline

Seeds of a function whose own held reads keep its pool below 16 words wait
behind the reads, so the seeding functions of top_seed_throughput ask for
seeds only.

The pool checker (``dv/checkers/cm_pool_chk.sv``) adds assertions on the
port and the seed takes. Each request is timed from its own take to the last
beat of its own answer, not counting cycles with an answer beat stalled, and
must end within 2,000 such cycles. A request judged while its function holds
another whose answer has not begun must be refused within 16 of them, and a
one-beat refusal is matched to such a request before the held one when both
carry the same generation bit. No function has more than two requests open,
a seed take is 16 words or none, an OK answer is three beats that carry the
first 12 of the 16 words just taken, in order and none with a double error,
and a stalled beat stays unchanged.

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
       address, a doorbell while disabled, a disable in traffic; after each
       disable, and after a write of 0 to RING_CTRL of a disabled ring and
       of a ring never enabled, RING_STATUS bit 0 clear with the cause kept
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
   * - ring_reenable_taken
     - a 64-entry ring on 3 posted header credits held until its next
       entry waits in the TX arbiter, then disabled, given a new base and
       enabled again before the credits return: the held entry goes to its
       old slot ahead of the new ring, whose entries start at slot 0, and no
       write-back or RING_PROD read reports more entries than the new ring
       has written
   * - ring_doorbell_at_enable
     - a doorbell of 40 or 100 on a 64-entry ring in the second DW of the
       2-DW write that enables it, and as controls in the next TLP and 20
       cycles later: shutdown with cause 1, status write-back, vector 1 and
       RING_SHUTDOWNS 1 in every case

Every ring test also checks: entries at RING_BASE + 64i in producer order,
16 DW with every byte enabled and no translated write while ATS is off,
write-back DW0 and DW1, at most 8 entries per write-back, each message
after an event of its vector and to its table entry, nothing from a
stopped ring after 400 cycles, and the counters once the sources are quiet.
PF vector 1 after a known-answer failure is checked by hl_kat.

The DMA checker (``dv/checkers/cm_dma_chk.sv``) is bound to ``cm_dma`` in
every bench with the controller. Among its assertions on the engine's ports,
it checks in every cycle out of reset that no ring is running while its
enable is clear, and that a ring starts running only in the cycle after the
enable's size and base check, which is made in the cycle ``start`` is set.

Resets and recovery
===================

The recovery bench (``dv/tb/recovery``) runs the ring bench's host memory and
drivers with FLRs, resets, source recovers and zeroizes in traffic. It shares
its models, register access, FLR and drain tasks with the ring, ATS and
health benches (``dv/tb/common/bench_harness.svh``). Unlike theirs, its FLRs
keep no fence, so requests of the function may meet either edge. For every
FLR it checks that ``flr_done`` comes within 4,000 cycles, that every read of
the function that arrived 16 cycles or more before ``flr_req`` and is open
then is answered before ``flr_done`` (empty with the reset flag unless its
words were taken earlier), that the host receives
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
       one round with a write-back waiting on the TX arbiter at ``flr_req``
       (posted headers granted one at a time until the VF's entry ahead of
       it has gone), and the other rings writing on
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
       threshold of 40, waits in the ring engine behind two other VFs'
       entries, the second stopped part way onto the TX port, while bus
       mastering goes off, with the posted credits returned before or after
       bus mastering returns: no vector 0 message until the host model's
       count reaches the threshold, then exactly one, and the ring counters
       against the host
   * - rec_flr_queued_drop
     - nine FLRs of a VF whose only entry waits in the ring engine behind
       another VF's write, stopped part way onto the TX port with the posted
       credits spent behind a third VF's entry, with nothing of the reset VF
       in the TX arbiter at ``flr_req``: the checks above, no posted TLP of
       the reset VF from ``flr_req`` on, and the other rings draining. ``flr_req`` comes 0,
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
       enabled again as soon as its ``flr_done`` falls: every FLR within
       4,000 cycles, no posted TLP of the reset VF between ``flr_req`` and
       ``flr_done``, and nothing queued before the FLR reaches the host
       afterwards
   * - rec_flr_reads_vf
     - four reads of a VF kept outstanding through its FLR and after it, a
       new one sent as each completes but not within three cycles of the
       last (16-DW and 2-DW window reads, FN_ID and FN_LEVEL): ``flr_done``
       within 4,000 cycles, every read answered once, UR with its error
       record from 16 cycles after ``flr_req`` rises until 16 cycles before
       it falls, and the reads open at ``flr_req`` that arrived 16 cycles or
       more before it answered and the VF's pool zero at ``flr_done``. A late
       ``flr_done`` stops the reads, and the log shows whether it follows.
       Reads sent together stay two cycles apart on
       RX, and once in each UR round trip of about 12 cycles no completion
       of the VF is waiting to leave, so an FLR that wrongly waited for the
       UR completions of reads arriving during it would still end on time.
       Spacing only the first reads is not enough, because the window reads
       lose that spread before ``flr_req``
   * - rec_flr_reads_reg
     - the same for a VF with four FN_ID and FN_LEVEL reads
   * - rec_flr_reads_pf
     - the same for the PF alone, with VF Enable set and every VF present
       but not read. The VF resets run inside the PF FLR, and only the PF's
       pool is judged at ``flr_done``
   * - rec_flr_reads_pf_vfs
     - the PF with four 16-DW and 2-DW window reads, not spaced and sent
       ahead of the VF reads waiting in the host queue, and two reads of each
       odd VF also kept outstanding. The reset of each VF ends on its own,
       so a VF may answer reads before the PF's ``flr_done``, but it never
       refuses one after answering one. Only the PF's pool is judged at
       ``flr_done``. Once the VF resets have ended, the VF reads they answer
       delay the PF's reads, so a PF FLR that wrongly waited for those UR
       completions would still end within 4,000 cycles here. That fault is
       left to rec_flr_reads_pf
   * - rec_taken_held
     - posted and non-posted credits held for 10,000 cycles while a TLP
       taken by the TX arbiter waits: an FLR with a ring entry held ends
       within 4,000 cycles; bus mastering off with a vector 1 message and a
       ring entry held, and with a translated entry held behind which an
       invalidate waits; ATS enable falling with a translation request held.
       None of the held TLPs reaches the host after the credits return, the
       withdrawn message is pending and is sent once bus mastering returns,
       the invalidate completes, and the rings write on with their counters
       matching the host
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

The entropy post-check runs after each of them except rec_flr_reads_reg,
whose register reads deliver no entropy, so a zero word, a repeated word or
a word of a reset pool in any entry or read fails the test. The share,
reset and zeroize tests start from a random state. The four rec_flr_reads
tests run with infinite credits and ``tx_ready`` high, and because their
requests go on through the FLR they make no first register access after
``flr_done``. Each of them logs how many reads of the reset function were in
the block on average during the FLR and how long they waited in the host
queue. Every other test runs with limited posted credits returned after
random delays.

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

The bench stands in for the TX arbiter as well. It reports each request it
takes within 4 cycles, as sent or, when bus mastering or ATS enable of its
function fell or it entered FLR meanwhile, as dropped.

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
   * - atc_sweep_fault
     - a W-clear, a UR and a CA answer to a retry, each handed over in the
       cycle of a sweep's clear of its function with one fault already
       counted (the bench holds the last beat until the sweep starts and
       checks the cycle): each is discarded as stale and no ring stops
   * - atc_withdraw
     - 24 requests dropped by the TX arbiter as bus mastering or ATS enable
       falls, each then answered by the host with a good translation: every
       answer is reported as unexpected, nothing is installed, and the ring
       asks again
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
       credits, offered on the ring engine's port while invalidate
       completions of another VF fill the posted port: after the fall a
       translated write of that VF may appear only within the 9 beats the
       posted port had already taken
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
   * - ats_unexp_func
     - translation completions with tags of no request, sent with an
       ``rx_func`` of 33, 34, 45, 62 and 63 and twice for VF 2: one
       unexpected-completion record each with its own ``rx_func`` and
       header, and ATC_UNEXP 7
   * - ats_sweep_fault
     - a ring's retry answered with W clear, UR or CA while one fault is
       counted, and a sweep of its function held back by posted credits.
       Each round releases the answer a set time after the credits and
       moves that time by the distance measured between its handover and
       the sweep's clear. An answer handed over before the clear shuts the
       ring down with its cause, one in the clear's cycle or later does
       not, and at least one round lands in the clear's cycle
   * - ring_disable_race
     - a 2-DW write of RING_SIZE 6 and RING_CTRL 1 followed on RX by a
       1-DW write of RING_CTRL 0 with no idle cycle (VF 17), and with three
       idle cycles as a control (VF 18): RING_CTRL 0, RING_SIZE 6 and
       RING_STATUS 0 after 400 cycles. An enable with ATS on and a base not
       aligned to the ring size then gives RING_STATUS 0x4, the status
       write-back and vector 1, RING_SHUTDOWNS up by one, RING_ENTRIES and
       RING_DISCARDS unchanged, and no translation request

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
group that includes such a file. Nothing in the model or Verilator's runtime
throws, so these files compile without exception handling, which takes about
a quarter off their compile time. The rest of the model compiles at ``-O1``,
because a test runs more than twice as long at ``-O0`` (``ats_basic``). At
``-O2`` the recovery bench took about twice the CPU time to compile and ran no
faster. Verilator's runtime compiles the same way in every bench, so it is
compiled once a run through ccache in ``build/vl-ccache``.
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

CTR_DRBG engine
===============

The engine bench (``dv/tb/drbg``) drives every port of ``cm_drbg`` and
judges it against a transaction model written from the engine's interface
specification (``dv/models/cm_drbg_model.sv``). A port monitor samples each
transfer and hands it to the model in a fixed order within the cycle: FLR
edges, register writes, seed requests, seed beats, command beats, response
beats and error events. The monitor also logs every command with its string,
every response beat, every register write and every FLR edge, and the seed
source logs every request and every answer with its 48 bytes. After the run
``dv/scripts/drbg_check.py`` replays these logs through its own CTR_DRBG
(SP 800-90A Rev. 1, section 10.2.1, AES-256 from Python's cryptography
package, no derivation function) and recomputes every block of every
generate. A missing log, a log without its closing line or a line it cannot
parse fails the check, and so does a count of checked blocks below the
minimum each test sets.

Unit benches of the engine
--------------------------

The AES pipeline, the self-test, the sequencer, the state store and the seed
fetch have benches of their own, because each holds rules that the top-level
bench reaches only rarely. The intake and the response unit are tested at
the top level only.

.. list-table::
   :header-rows: 1

   * - unit
     - tests
     - checks
   * - AES pipeline
     - daes_fips, daes_random
     - the FIPS 197 appendix C.3 block, and 4,000 random key and block pairs
       with a new key every cycle and random gaps against Python's AES-256
   * - self-test
     - dkat_pass, dkat_raw, dkat_block, dkat_hang, dkat_seed
     - the sequence and its verdict against stand-ins for the neighbours: a
       wrong raw block, a wrong generate block, a missing response (the
       watchdog), an unexpected seed request, one error event per failed
       run and a rerun that clears the failure
   * - sequencer
     - dseq_basic, dseq_gen_a, dseq_random, dseq_flr, dseq_credit, dseq_raw,
       dseq_throughput, dseq_gen_end
     - block counters, keys, Update data, reseed decisions, status items,
       FIFO credits and FLR drops against a model of the command flow that
       uses an invertible stand-in for AES; counter saturation and the self-
       test instance's exemptions; the end of a generate within 4 cycles of
       its last output entry; 0.988 and 0.899 blocks per cycle with every
       instance and with one instance busy
   * - state store
     - dstate_init, dstate_random, dstate_ecc
     - zeroing at reset, reads exactly two cycles after they are taken,
       writes over reads, single errors corrected and double errors flagged
       against a model of the row with its own Hamming code
   * - seed fetch
     - dseed_basic, dseed_status, dseed_late, dseed_shape, dseed_flr,
       dseed_cancel, dseed_held_flr, dseed_kat, dseed_random
     - requests, buffers, generation bits, timeouts, answers of the wrong
       shape, late answers with the next request out, FLR of a request that
       was sent and of a seed held for the sequencer, and the self-test's
       requests, against a model of the answers

Model
-----

The model keeps each instance's state (uninstantiated, ready or failed),
its reseed counter, the commands it holds and the refusals still owed. At
the close of a command it applies the checks of the specification in their
order, and it runs the commands of an instance in the order taken as soon as
what each depends on is known: the state left by the one before, and the
answer to its seed request. From that it predicts the status, tag, instance
and beat count of every response, the order of responses per instance, the
statistics registers, INST_STATUS and the error events.

Some outcomes depend on timing that the ports do not show. The model then
accepts either outcome and settles it from what the port shows next:

- A command may stay held until 32 cycles after its last beat, and may end
  once 34 of its beats remain. A command that closes with two of its
  instance unanswered, or answered within the last 34 cycles, is refused
  BUSY for certain only while the first surely runs (it waits for its seed,
  or more than 34 of its blocks are undelivered). Otherwise it may be taken
  or refused, and its first response settles which.
- A command that closes within 16 cycles of an edge of ``flr_req`` may be
  refused ABORTED or taken. Commands held at the rise may still be answered
  if their first beat was presented within 16 cycles of it. After that only
  the two beats of the output stage and the ABORTED beat of a started
  response may follow.
- A seed answer that arrives within 16 cycles of the FLR of its instance
  may be taken or dropped, and a failure within 16 cycles before the FLR
  may go uncounted, so SEED_LATE, SEED_FAILS and SEEDS_USED are checked as
  ranges.

A reseed or generate of an uninstantiated instance, and every command of a
failed instance but uninstantiate, is answered without a seed request. A
command of five or six beats is BAD_COMMAND. The generation bit keeps
flipping across an FLR. The first pass of a reseed or generate reads the
state once its seed has come, so a double error fails it only after an OK
seed, counts ECC_DOUBLE once and releases the seed into SEEDS_USED.

The seed source (``dv/models/cm_drbg_seed_src.sv``) answers each request
after a latency drawn within bounds, with OK, EMPTY, UNHEALTHY or RESET, no
answer, an answer after the timeout, or an answer held until the instance's
next request is out, by probability or by a plan per instance. It keeps
``seed_req_ready`` low at random. An answer never ends within 4 cycles of
the timeout, where either reading is right. An answer is never sent while a
newer request of its instance carries the same generation bit, since that
bit cannot tell the two apart, nor after an answer to a newer request of
its instance.

The data check pairs each response with the latest command of its instance
field and tag, using a fresh tag per command. It replays each instance's
responses in order, and each command that needs a seed takes the next
request the instance sent after the command closed. The answer to that
request must be OK, in time and of the same generation bit. An FLR ends the
replay's state when ``flr_done`` falls and cancels every request sent
before. Refused commands and commands an FLR ended carry no data, but the
data beats delivered ahead of an ABORTED beat are checked.

Port assertions
---------------

``dv/checkers/cm_drbg_chk.sv`` is bound to ``cm_drbg`` and checks that
response and seed request beats stay stable until taken, that only the last
beat of a response has a status other than OK, that beats of two responses
never interleave, that ``reg_rvalid`` comes exactly one cycle after a read is
taken, that ``cmd_ready`` and ``seed_rsp_ready`` are low in reset, and that
``flr_done`` answers ``flr_req`` and falls in the cycle after it falls.
``dv/checkers/drbg.f`` lists it with the units' own checkers. The bench
itself checks that ``cmd_ready`` rises within 2,000 cycles and ``reg_ready``
within four of the release of ``rst_n``, and that ``cmd_ready`` is never low
for five cycles out of self-test while fewer than three refusals are owed.

Every test runs on a fixed seed with a cycle watchdog, ends with the
statistics, INST_STATUS of every instance and the settings read against the
model once the engine is idle, and runs the data check.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - drbg_commands
     - each command with and without its string, on uninstantiated and
       ready instances; OK, BUSY, NOT_INSTANTIATED, NO_ENTROPY, ABORTED,
       FAILED (a double error) and BAD_COMMAND; every malformed form (bad
       opcodes, instances 33 to 63, wrong beat counts, counts 0, 257 and
       511, uninstantiate with a string), BAD_COMMAND ahead of ABORTED and
       BUSY, dropped beats, ``cmd_sop`` on a later beat
   * - drbg_back_to_back
     - one instance with its next command always queued, generates with and
       without additional input and reseeds, then the same with response
       backpressure and gaps between command beats
   * - drbg_pred_res
     - prediction resistance with and without additional input; reseed
       intervals of 2, 1 and 0, where the generate reseeds with the
       additional input and goes on as if none was given; an interval in
       the upper register half
   * - drbg_busy
     - two commands held behind output that waits and behind a seed that
       does not come: every further command refused BUSY, INST_STATUS shows
       two held, and the command port keeps taking other instances'
       commands with three refusals queued
   * - drbg_seed_late
     - an answer after the timeout with the instance's next request out,
       which the generation bit drops; a late answer with nothing
       outstanding; both on instantiate, reseed and a prediction-resistance
       generate, with another instance's request out
   * - drbg_seed_fail
     - EMPTY, UNHEALTHY, RESET and the timeout on a reseed, on a
       prediction-resistance generate, on an instantiate over a ready
       instance and on an interval-forced reseed; a zero timeout; the next
       generate's data shows the state unchanged each time
   * - drbg_ded
     - two bits flipped in one code word of a row of the state store
       memory, 40 cycles after the row's last command answered: FAILED, error event cause 2, ECC_DOUBLE, INST_STATUS failed,
       FAILED to every command until uninstantiate or FLR; one bit flipped:
       the data unchanged and ECC_SINGLE counted
   * - drbg_flr
     - FLR in mid-output, with update blocks in the pipeline at five
       distances from the close, with a seed outstanding, with its answer
       arriving just after the rise, with a command waiting behind output
       that is held up (the ABORTED beat), with a command closing during
       the FLR, and of a failed instance; five other instances run
       generates throughout and their data is checked
   * - drbg_reset
     - ``rst_n`` in traffic with a command and a register read held through
       it: the command is taken in the first cycle ``cmd_ready`` is high and
       the read returns the reset value; reset values of every register;
       a second reset while idle and traffic after both
   * - drbg_kat
     - the self-test passes after reset (STATUS, ``kat_fail``, two seeds in
       SEEDS_USED); a rerun through CTRL.KAT_RUN when idle passes and keeps
       the instance states; a KAT_RUN write while a command is held is
       ignored; a rerun with a reseed interval of zero passes
   * - drbg_kat_fail
     - one bit of ``daes_dseq_block`` flipped for one cycle on the self-test's
       first AES block: ``kat_fail``, error event cause 1 on instance 33,
       every command refused FAILED and a malformed one BAD_COMMAND; a clean
       rerun passes and commands work again
   * - drbg_random_s1 to _s3
     - 150,000 cycles with every instance issuing random commands, strings,
       counts up to 256 and prediction resistance, malformed commands and
       dropped beats, an occasional third command, seed failures, late and
       held answers, two streams of FLRs, response and seed request
       backpressure and register reads; at quiet points every 20,000 cycles
       the registers are checked, the reseed interval and seed timeout
       change and the self-test may rerun
   * - drbg_throughput
     - every instance keeps two 256-block generates held, no prediction
       resistance or additional input, ``rsp_ready`` high: output bits per
       cycle over 200,000 cycles, at least 121.6
   * - drbg_single
     - one instance alone the same way over 60,000 cycles, at least 112
   * - drbg_latency
     - with the engine idle and no reseed due, generates of 1, 4, 16 and
       256 blocks without additional input: the last command beat to the
       first response beat, at most 64 cycles; the same with additional
       input is printed
   * - drbg_fair
     - every instance keeps two generates of 1 to 16 blocks held for 80,000
       cycles: the responses of other instances completed between two
       responses of one, at most 33
   * - drbg_flr_bound
     - 60 FLRs of idle instances, in mid-output, with a seed outstanding
       and with commands queued, with ``rsp_ready`` high: ``flr_req`` to
       ``flr_done``, at most 64 cycles

The bench checks the FLR bound in every test, from the rise of ``flr_req``
or from the ABORTED beat when one is taken, wherever ``rsp_ready`` stayed
high.

Fairness is measured from the port. For each response of an instance the
bench counts the responses of other instances whose last beat falls after
the last beat of the instance's previous response and before the first beat
of this one. The last beat of the previous response stands for the arrival
of the next command at the head of its instance, since with two commands
held the next one waits from then at the latest. Each response counted is
one command start of another instance, so the count bounds the starts that
went ahead of the waiting command, give or take the command already in the
pipeline when the window opens.

Settings change only at quiet points, so a reseed interval or seed timeout
never changes while a command that reads it is held.

Engine on the seed port
=======================

The integration bench (``dv/tb/integ``) joins ``cm_top`` and ``cm_drbg`` at
the seed port, wire to wire, with the engine's instance f seeded from the pool
of function f. The EP side reuses the shared top-level harness, guests, ring
drivers, noise sources and reference model. The seed agent runs in a passive
mode, in which it takes the engine's requests and the design's answers as
they cross the port, has the reference model judge them and writes every OK
seed into the delivered-block log. The engine side reuses the engine bench's
command driver, port monitor and transaction model, and a seed logger writes
the requests and answers in the form the engine bench's seed source uses.
Every test runs both Python checks after the simulation: the entropy check
(every seed is 12 words of its own function's pool, delivered once and seen
by no other function) and the CTR_DRBG check (every generate recomputed from
the seeds logged at the port). Each test has a fixed seed and a cycle
watchdog, and the engine's statistics and instance states are read against
its model once nothing is owed.

.. list-table::
   :header-rows: 1

   * - test
     - checks and measures
   * - integ_seed_owner
     - four full-rate sources, held window reads of 2 to 4 DW on 29
       functions and rings of 4 entries on VFs 3, 11, 19 and 27, at weights
       1 to 8, for 150,000 cycles, while every engine instance instantiates
       and generates with prediction resistance on 5% of generates: every
       instance instantiated and seeded at least once, both checks pass
   * - integ_low_weight
     - VF 5 at weight 1 uses only its engine instance while the other 31 VFs
       saturate with reads at weight 4: an instantiate gets NO_ENTROPY at
       least once, and once FN_LEVEL shows 16 words the retry is OK with its
       seed answered within 64 cycles of the request. The number of tries
       and that latency are reported.
   * - integ_ring_cap2
     - VF 5 at a cap of 2 blocks runs its ring while its engine instance
       reseeds every 1,000 to 3,000 cycles, for 60,000 cycles, beside light
       reads on VFs 1 to 4: in every 10,000-cycle slice both the ring
       entries and the delivered seeds grow, and every reseed is OK
   * - integ_throughput
     - four full-rate sources, every function reading from reset and every
       engine instance generating at the default reseed interval: window
       bytes plus 48 bytes per OK seed over 200,000 cycles give at least
       0.95 bits per cycle

Not covered yet
===============

- A final lookup aimed at the exact cycle of a clear (P2) from the top-level
  ports. The cache bench covers it cycle by cycle (atc_p2).

Formal proofs
=============

``make formal`` runs eleven SymbiYosys proofs from ``dv/formal``, one job per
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
and both the proof wrappers and the SVA include them. The error-queue proof
and its SVA also share the reference instance
(``dv/checkers/cm_formal_errq_ref.svh``), and the two cache proofs share the
cache instance (``dv/formal/atc_cache.svh``). The two proofs of the CTR_DRBG
engine have their SVA form in ``dv/checkers/cm_formal_sva_drbg.sv``, which
the engine bench binds through ``dv/checkers/drbg.f``.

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
       whose first beat was taken in an earlier cycle has started or been
       dropped, and TLPs never interleave on TX. Bus mastering, ATS enable
       and FLR of every function are free, so the arbiter may drop any
       request at any time
     - ``cm_txa``
     - abc bmc3
     - bounded, 15 cycles from reset
     - 59 s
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
   * - whole responses: the beats of one response never interleave on the
       port, an ABORTED beat only ends a started response of an instance in
       FLR, a beat stays unchanged until taken, and every FIFO entry leaves
       once, to the port, to the self-test or discarded because its instance
       entered FLR while it was queued, with one free pulse per push
     - ``cm_drsp``
     - smtbmc yices, k-induction, depth 2
     - full
     - 114 s
   * - seed requests: at most one request per instance and four in all are
       outstanding at the port, the generation bit flips with every request,
       no seed buffer is given out twice, a seed is reported only for a live
       request of its instance after three OK beats with its generation bit,
       and every request ends within the bounds below
     - ``cm_dseed`` (5 port instances, 3-bit timeout)
     - smtbmc yices, k-induction, depth 6
     - full
     - 38 s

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

- the read bound (2,000 cycles from arrival to the first beat on TX, not
  counting cycles with ``tx_ready`` low). The top-level checker times every
  window read from its header beat on RX to its completion's first beat on
  TX and excuses, and counts, the reads that meet a cycle without the
  completion credit margin. The ``top_read_bound`` tests measure the bound.
  The formal proof covers the tracker's identity properties only.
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

The response unit of the CTR_DRBG engine is proved at full size, with
its FIFO of 32 entries. The FIFO depth is tied to a 5-bit pointer in the
unit, so it cannot be reduced without editing the RTL. The proof follows one
entry, the only one pushed with bit 0 of its data set, so it can be told
apart on the port and on the self-test output. The unit never looks at the
data, so this marks the entry without changing what the unit does. Counting
the entries pushed ahead of it and not yet freed places it in the FIFO in
every cycle. The port properties also use a count of ABORTED refusals taken
and not yet shown, because a refusal can carry ABORTED at a response
boundary. Helper assertions tie every FIFO slot, the two-beat output stage
and the open response to the pushes and to the port, and with them the
properties are inductive at depth 2.

The seed fetch is proved on a copy of ``rtl`` with five port instances and
the self-test instance (``CM_DRBG_NFUNC`` 5, ``CM_DRBG_NINST`` 6,
``CM_DRBG_KAT_INST`` 5) and a 3-bit seed timeout. Six instances are still
more than the four buffers, and the unit treats every port instance alike.
At full size the induction step had not finished after 10 minutes, and with
five port instances and the 16-bit timeout it had not finished after 3
minutes. Helper assertions tie each buffer's state, generation bit, timer
and beat count to the requests seen at the ports. A request ends when its
end is reported to the sequencer or its instance enters FLR. A port request
that times out is reported SEED_TIMEOUT + 3 cycles after it was taken, and a
self-test request 2 cycles after ``dkat_busy`` falls, when no other end is
reported first. Ends are reported one per cycle, lowest buffer first, and a
buffer needs four cycles after its report before it can end again, so an end
waits at most three cycles. The proof therefore bounds the report at
SEED_TIMEOUT + 6 cycles after the take, and at 5 cycles after ``dkat_busy``
falls. A helper counts the cycles an ended request has waited, and depth 6
lets the induction see that the wait stays within three cycles.

The engine's proofs take these interface rules as given:

- the sequencer pushes an entry only with a credit (32 at reset, one back
  per free pulse), never for an instance in FLR and never with status
  ABORTED, gives every entry but the last status OK, and pushes the entries
  of one response one after another with one instance and tag, unless an
  FLR of the instance cuts the response short
- a refusal stays offered, unchanged, until it is taken
- the host lowers ``flr_req[f]`` only after the unit has reported f done
- the sequencer releases only a seed buffer that was reported to it and
  that it still holds, and holds no seed of f after the first cycle of an
  FLR of f, nor one reported in that cycle

The seed source and the self-test's answers are free, so late, stale,
malformed and missing answers are all covered. The proofs leave the seed
and block data to simulation (the data check). The SVA form of the
response unit follows every entry instead of one, so it also checks that
entries reach the port in push order. Both SVA modules also assert the
interface rules above, which the proofs assume.

The times are wall-clock times of one ``make formal`` run (9 minutes 38
seconds in all) with the project's simulations running beside it on a
loaded machine. The six proofs used about 3 minutes of CPU time together.
The engine's two rows come from single runs of their own targets, run side
by side with simulations on the same machine.

``make formal-faults`` copies ``rtl`` into the build folder, puts one fault
into the copy for each proof and passes only if every proof then fails.
The two cache faults lie deeper than the drain proof's induction depth, so
their runs are bounded checks of 16 cycles without the helper assertions,
and the failure comes from a property at the ports. Each took 3.5 to 5.5
minutes, most of it spent building the bit-level model. The faults of the
engine's proofs also lie deeper than their induction depth and run the same
way to 12 cycles, in under 30 seconds each.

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
   * - drsp_whole
     - an FLR leaves the queued entries of its instance unmarked
     - ``drsp_once_port``, cycle 8
   * - dseed_limits
     - an open request met by an FLR frees its buffer at once instead of
       draining
     - ``dseed_four``, cycle 9

Mutants
=======

The mutant table (``dv/mutants/mutants.tsv``) lists deliberate one-line
faults. ``make mutants`` applies each row to a copy of the RTL and runs the
row's tests on that copy. The row is killed only when the log of the test
that stopped shows a failed check, which is an error or fatal report of the
bench, its models or its checkers, a failed assertion, the cycle watchdog, or
a post-run check script that exits with status 1. A build error of the copy,
a crash or runtime error, a missing file or test, a tool error and a
wall-clock time-out are no kill, and the runner reports such a row as not
killed. A fault that no port can
show is proved equivalent to the design with ``dv/mutants/prove.sh``, which
runs the row's SymbiYosys miter in prove mode (a copy of the RTL with and
without the row, under shared inputs) and is listed in
``dv/mutants/proved.txt``, or it is waived with a written reason in
``dv/mutants/waivers.txt`` (two rows at most). ``make mutants`` runs the
proof of every listed row again, and a proof that fails or stays undecided
leaves its row unproved. A wrapper that joins units for a proof must connect
every port, or the read fails. The miters of M16, M25 and M29 share one top
(``prove_reset.v``: the mutated register agrees in every cycle out of reset
whose last edge was not in reset), those of M33, M34, M57 and M58 another
(``prove_guarded.v``: it agrees whenever a condition of the design holds),
each with the assertions ``ports_state`` and ``mutated``; M24, M37 and M48
have tops of their own.

Of the 32 rows of the main design (M01 to M31 and M62), 28 are killed, 4
are proved equivalent and none is waived. M62 leaves the running state of
a ring set when its enable is cleared; in ring_shutdown the DMA checker
then sees a ring running with its enable clear, and the test reads
RING_STATUS bit 0 still set after the disable. M24 changes the page of a whole-function
sweep, whose mask covers every page bit; its miter of the whole translation
cache closes by k-induction at depth 1. M16, M25 and M29 change reset values
that the first edge out of reset overwrites before any read (``s2_second``
of the RX decode register-bus stage, ``keep_q`` of the cache lookup, and
``msix_flr_done``); their miters leave reset free in every cycle and close by
k-induction at depth 2, M29's on function control and MSI-X joined.

Of the 30 rows of the CTR_DRBG engine (M32 to M61), 24 are killed, 6 are
proved equivalent and none is waived. M56 is killed by the seed unit bench,
which checks that the first request of each instance after reset carries
generation bit 0. M33, M34, M37, M57 and M58 change reset values that are
never used before the register is first loaded, and M48 adds a key step
whose output drives nothing. Their proofs take 6 s to 92 s each on one
core; of the main design's, M16 takes about 2 s, M24 about 93 s, M25 about
134 s and M29 about 200 s.

A passing proof can still be hollow, for example through an assumption that
rules out the traces that matter or an assertion on the wrong signal. Every
proved row therefore has a control (``dv/mutants/equiv/<id>.control``), one
more line edit of the copy with the mutant that an output or a compared
register can show. ``dv/mutants/prove.sh ID --control`` runs the row's miter
with both edits and passes only when SymbiYosys does not (FAIL or UNKNOWN)
and the assertion named at the start of the control's comment line is among
the failed ones. Most controls write the mutant's value into the assignment
that the proof relies on to overwrite it.

.. list-table::
   :header-rows: 1

   * - row
     - control
     - failed assertion
     - result
     - time
   * - M16
     - every access the stage takes sets ``s2_second``
     - ``mutated`` and ``ports_state``
     - UNKNOWN, induction
     - 3 s
   * - M24
     - a sweep clears with an empty mask, so it matches the mutant's page
       exactly
     - ``m24_ports_state``
     - UNKNOWN, induction
     - 28 s
   * - M25
     - ``keep_q`` marks every entry kept in every cycle out of reset
     - ``mutated``
     - UNKNOWN, induction
     - 43 s
   * - M29
     - ``msix_flr_done`` is set in every cycle out of reset
     - ``mutated``
     - UNKNOWN, induction
     - 45 s
   * - M33
     - every pick sets ``need_state_q``
     - ``mutated`` and ``ports_state``
     - UNKNOWN, induction
     - 6 s
   * - M34
     - every pick sets ``state_done_q``
     - ``mutated``
     - UNKNOWN, induction
     - 6 s
   * - M37
     - the output stage loads all ones in place of the item's instance
     - ``m37_item_instance``
     - UNKNOWN, induction
     - 51 s
   * - M48
     - the last round mixes columns as well
     - ``m48_block``
     - FAIL at step 16
     - 226 s
   * - M57
     - every registered beat takes status all ones
     - ``mutated``
     - UNKNOWN, induction
     - 10 s
   * - M58
     - every registered beat takes data all ones
     - ``mutated``
     - UNKNOWN, induction
     - 10 s

The k-induction controls fail in the induction step, because their faults
lie deeper than the base case, which covers only the first one or two
cycles. They show that each assertion is connected and can fail from a state
that meets the assumptions, but not that a trace from reset reaches the
fault. The M48 control fails on a trace from reset. Note that the start
assumption of the k-induction miters also holds the outputs alike in the
reset cycle, so a fault that shows on a port during reset makes the
assumptions unsatisfiable, which SymbiYosys reports as an error.

The times are wall-clock times of one run on one core of a loaded machine.
The ten controls use about 7 to 8 minutes of CPU time together (6.8, 7.1 and
7.7 minutes in three runs, M16 and M25 taken from one run), of which 217 s
to 262 s go to M48, mostly to building the bit-level model of the AES
pipeline. ``make mutants`` runs the control of every proved row after its
proof, and a control that is not caught leaves the row unproved.
