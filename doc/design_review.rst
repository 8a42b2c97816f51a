=============
Design review
=============

The architecture plan (Chamomile-EP architecture) was reviewed before design
work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second review of the plan followed, and writing the specification
and the units found more. Each finding below was fixed in the plan, the
specification or the RTL as stated, or is listed as open in the known-issues
document.

Severity is serious for corruption, lost or repeated entropy, a hang or a
missed target, and minor otherwise. A test named here is a make test
(``make test-<name>``).

Plan review
===========

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 30 15

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - A ring write numbered before TX takes it is dropped by FLR, ring
       shutdown or bus mastering off, and an invalidation waits for that
       number forever. Numbering at hand-off instead lets a write that read
       its translation before the invalidation leave after its completion.
     - serious
     - The final lookup numbers the write, the DMA engine reports the oldest
       number in flight, and a number retires when TX takes the write or it
       is dropped.
     - protocol models (``make model``), ats_dr1
   * - DR2
     - A translation request times out, its tag is reused for another page,
       and the late completion is installed for the new page.
     - serious
     - Tags carry a generation, a timed-out slot waits for its late
       completion or a second interval, and a mismatched completion is
       discarded and reported.
     - protocol models, atc_late, ats_dr2
   * - DR3
     - A window fails on its last sample while its digest waits in a
       context, and a PF recover clears the flag before the digest leaves.
     - serious
     - The flag is copied into the context when the last compression ends,
       a tag slot is not reused while its digest is live, and recover never
       touches a window already handed over.
     - named_dr3_last_sample, cnd_quar, sfe_recover
   * - DR4
     - With a backlog, a context takes block 1 of a window while its block 0
       is still in the other context and loads the previous midstate.
     - serious
     - Midstate valid flag per source, block 1 eligible only after its
       block 0 finished, oldest eligible block first.
     - cnd_backlog
   * - DR5
     - If the level rises at the grant, a woken read fetches words not yet
       written; if it rises per word, back-to-back picks overfill a pool.
     - serious
     - Pending refill counts, eligibility on level plus pending, and the
       level raised after the eighth write commits.
     - pool_cap_b2b, pool_wait_refill
   * - DR6
     - Zeroize starts while a grant streams or a refill lands, so zero words
       are delivered or a counted refill is swept.
     - serious
     - A pool being zeroized gets no grant or refill, issued grants finish
       and a refill already writing commits before the sweep.
     - pool_zero_race, named_zeroize, named_flr_pf
   * - DR7
     - A ring entry gets fewer than 16 words and is padded with stale data.
     - serious
     - Ring takes are 16 words or nothing, the entry is staged in full, and
       a double error discards the staged entry.
     - pool checker (grant of 16 or 0), ring_ded, pool_ring_race
   * - DR8
     - 32 held reads expire together and round robin pushes the last
       completion past 2,000 cycles.
     - serious
     - Deadline at 1,536 cycles, expired completions first in the tracker
       and at strict priority in the TX arbiter.
     - top_read_bound, hrt_burst
   * - DR9
     - Ring functions take 16-word entries from 8-word grants, so half
       entries strand in pools and output falls below 0.95.
     - serious
     - Ring functions are granted digests two at a time.
     - pool_flr_pair (paired grants), ring_throughput
   * - DR10
     - 96 live translation pages exceed the 64-entry cache and every ring
       access misses.
     - serious
     - Write-backs and MSI-X are untranslated, and the current and next
       pages of an enabled ring are never replaced.
     - atc_dr10, ats_dr10, ats_throughput
   * - DR11
     - A cap of one block never holds the 16 words a ring needs.
     - minor
     - Caps of 2 to 64 blocks.
     - pool_drr (clamping), pool_ring_cap, ring_min_cap
   * - DR12
     - Header-only polls keep an idle guest's function active, so its share
       flows into a pool nobody reads.
     - minor
     - Only reads of 2 DW or more mark a function active.
     - named_dr12_poll
   * - DR13
     - A full error queue drops later errors, so a function's AER status is
       never set.
     - minor
     - Pending bits per function and type, and header-less overflow records
       when space frees.
     - named_dr13_errq, rxd_smoke
   * - DR14
     - A contained double error reported as uncorrectable defaults to fatal
       and takes the link down for every function.
     - minor
     - Reported as a corrected internal error and counted per function.
     - named_dr14_ded, pool_ecc
   * - DR15
     - Fairness within 3% over 200,000 cycles needs shares of at least 33.3
       blocks (read-fed) or 66.7 (ring-fed), and a weight-1 VF gets about 5.
     - budget
     - None is possible without splitting a block. The target stays and
       each miss is listed. The tests assert the bound a block-granular
       scheduler can reach, one block (read-fed) or one entry (ring-fed).
     - top_fairness, ring_throughput

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 30 15

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - With 31 VFs saturating, rounds are about 4,600 cycles apart. A
       weight-1 VF that reads one window at a time goes inactive between
       reads, its deficit is cleared each time, and it never collects the
       32 bytes of a block, so every read returns empty.
     - serious
     - An ineligible function keeps its deficit, and only reset, FLR and
       zeroize clear it.
     - pool_starve
   * - R2
     - ATS enable is cleared and set again while the cache still holds a
       function's old translations, so a ring writes translated to a page
       that now belongs to another guest.
     - serious
     - When ATS enable falls, the function's entries are cleared, its
       outstanding requests marked stale and its unsent translated writes
       dropped, before any new lookup.
     - protocol models, atc_ats, ats_r2
   * - R3
     - A ring function with a cap of 2 or 3 blocks holds 9 to 15 words: the
       ring needs 16 and refill has no room, so the ring stops.
     - serious
     - A function with an enabled ring uses a cap of at least 4 blocks.
     - pool_ring_cap
   * - R4
     - A full invalidate queue stalls RX behind writes that wait for posted
       credits, which makes accepting a posted request depend on sending.
     - serious
     - Invalidate requests are always accepted. A full queue turns into
       pending bits per function and ITag and a flush of the function's
       entries.
     - protocol models, atc_sweep, ats_r4
   * - R5
     - A ring function's FLR waits for the second digest of a pair after
       every source failed, so it never finishes.
     - serious
     - FLR and zeroize cancel pending words whose digest has not reached the
       write stage and wait only for a write in progress.
     - pool_flr_pair, named_flr
   * - R6
     - A PF FLR or VF Enable falling leaves the VFs' rings, translations and
       pools alive, because the controller may report only the PF's FLR.
     - serious
     - VF Enable is on the sideband, and both events run the FLR of every VF
       with the PF's FLR waiting for them.
     - named_flr_pf, rxd_smoke

Specification and design
========================

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 30 15

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - Block 0 of the next window finishes before block 1 of the current one
       loads the midstate and overwrites it.
     - serious
     - A block 0 is eligible only when its source's midstate is free and no
       other block 0 of the source is in a context.
     - ``make formal-cnd_block0`` proves the rule on the conditioner with
       free source inputs, and its SVA runs in every bench; no test reaches
       the case
   * - S2
     - PF recover discards a window whose block 0 was already handed over,
       so its midstate waits forever for block 1.
     - serious
     - The front end hands over block 1 at once, quarantined, and the
       context drops the digest.
     - sfe_recover, cnd_quar
   * - S3
     - HRT_CFG of function 32 sat at the address of HRT_BUSY.
     - minor
     - HRT_BUSY and HRT_EXPIRED moved to 0x4900 and 0x4904.
     - hrt_busy
   * - S4
     - Completions right after reset carried completer ID 0 because the
       requester-ID table was still being built.
     - minor
     - RX opens after reset only once the table is built, within 40 cycles.
     - top_reset_mid_traffic
   * - S5
     - The read bound assumes the controller returns completion credits.
       With 3 CplH credits returned up to 118 cycles late, reads completed
       up to 2,553 cycles after arrival.
     - budget
     - The specification states the credit condition, which a Root Port
       meets with infinite completion credits.
     - top_read_bound_edge, top_credit_starved (figure only)
   * - P1
     - A translation completion answered before a remap is passed on the
       link by the invalidate and handed over in the cycle after the clear.
       It is installed before its request is marked stale, and a write uses
       it after the invalidate completion.
     - serious
     - Clearing and marking stale happen in one cycle, and the clear wins
       over a completion handed over in that cycle.
     - cycle model (``make model``), atc_p1, ats_cross
   * - P2
     - A final lookup samples the cache in the cycle of the clear, or holds
       its hit in the second stage behind a full output queue, and gets its
       number after the invalidation recorded the newest number.
     - serious
     - The clear reaches a first-stage lookup in the same cycle and cancels
       a hit held in the second stage.
     - cycle model, atc_p2
   * - S8
     - With the deficit of an ineligible function capped at one grant, a
       read-fed VF that drops out of the active set for a few cycles loses
       the part of a quantum it carries. Weights 5 to 7 lose up to three
       blocks in 200,000 cycles, which go to weight 8, and a weight-8 VF
       ends 4.2% over its share.
     - serious (fairness target)
     - No cap: the function earns nothing while ineligible, so its deficit
       stays below one grant plus one quantum.
     - pool_lapse, top_fairness
   * - S9
     - An FLR or a PF zeroize starting just after a window read was judged
       servable from a non-empty pool made the pool refuse the take, and the
       read completed empty with no flag.
     - minor
     - The pool marks a refused take, and the completion carries the reset
       flag.
     - review_flr_race, review_zero_race
   * - S10
     - A held read that expires while other completions are already inside
       the tracker or the TX arbiter's buffer of its port leaves behind them,
       up to nine completions.
     - minor
     - Expired reads that take no words leave the tracker by a lane of their
       own, with a registered stage, into an arbiter port that goes ahead of
       every TLP not yet started.
     - review_expired_order, txa_expired
   * - S11
     - A guest that sends more reads than its held-read limit to a full pool
       got busy completions, because an outstanding request claimed the
       whole pool.
     - minor
     - A request claims only the words it asks for, against the pool level
       that the pool manager exports, until two cycles after its grant.
     - review_burst
   * - S7
     - A read arriving while an earlier request of its function had already
       claimed the pool's words was served at once, got nothing, and
       completed empty with no flag.
     - serious
     - A new read is served at once only when no earlier request has
       claimed the words and no older read waits; otherwise it waits.
     - top_random_all_s1 to _s6, top_reset_mid_traffic, named_recover_reset
   * - S6
     - The translation cache had no way to report an unexpected completion.
     - minor
     - Function control takes a report from the translation cache.
     - atc_late, ats_dr2

Integration of the rings and the cache
======================================

Faults found by the tests while the DMA ring engine, MSI-X and the
translation cache were joined to the block.

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 30 15

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - I1
     - A translation completion handed over on RX right after an invalidate
       for its page, but before the invalidate reached the head of its
       queue, was taken as if it came first. A fault answer then counted
       toward the ring's shutdown.
     - minor
     - An invalidate clears and marks stale in the cycle it is handed over,
       and records its number in the next, before it queues.
     - atc_p1
   * - I2
     - With records taken at arrival, an invalidation waiting behind others
       whose completions TX holds can fall more than 128 write numbers
       behind, and its modulo-256 drain check never ends.
     - serious
     - The cache takes no lookup while the oldest waiting record is 96
       numbers behind.
     - atc_sweep (seed 2 reached it before the fix)
   * - I3
     - The posted merge offered an invalidate completion, and while credits
       held it, swapped it for a ring write that arrived later.
     - serious
     - A producer holds the merge from the cycle its first beat is offered.
     - ats_dr1, ats_r4, pmux_busy

   * - I4
     - A translated ring write offered to the TX arbiter when ATS enable
       fell, and held there by posted credits, was sent after the fall. A
       write-back or message offered when bus mastering went off was sent
       too.
     - serious
     - The ring engine and MSI-X withdraw an offered first beat in the
       cycle after it may no longer go, and the posted merge picks again.
     - ats_withdraw, ats_master_off, txa_withdraw, pmux_withdraw
   * - I5
     - With posted credits withheld, an FLR of a VF whose shutdown
       write-back waited in the ring engine finished, the ring was enabled
       again, and the old write-back then left with the new ring's producer
       and status. Other FLRs waited for credits they did not need, because
       a dropped write-back counted as queued until it reached the head.
     - serious
     - A write-back of a ring that is disabled or in FLR is cancelled at
       once, also in the pick register, and its later drop neither ends nor
       repeats a write-back of the next enable.
     - rec_msix_early_late
   * - I6
     - With posted credits held, the FLR of a VF whose only entry was
       dropped while it waited in the ring engine behind another VF's write
       ended only when the credits came back, up to 9,038 cycles after
       ``flr_req``.
     - serious
     - A dropped entry that is not being sent no longer holds the FLR. The
       ring stays in flight until the entry leaves, so a new entry cannot
       overlap it, and the late drop is not counted in RING_DISCARDS.
     - rec_flr_queued_drop_late
   * - I7
     - Unit constraints gave every unit input and output 30% of the period,
       so a path that left one unit late and entered the next late passed
       both unit layouts and missed the clock on the chip (cache completion
       tag into a request slot's function register, 1.8 ps short in
       whole-design synthesis).
     - serious
     - Port budgets by net name that add up to one period with 10% left for
       the wire, set once in the unit constraints. The cache registers the
       one-hot slot beside the completion tag. Source drop and quarantine
       counts and the sent-record counts of the error queue count one cycle
       after their event.
     - ``make synth``, ``make synth-unit`` for every unit, ``make pnr``

After the release
=================

Faults found in the released block, with the tests that showed them.

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 30 15

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - With posted credits held, a ring write, write-back or MSI-X message
       that the TX arbiter had taken was sent after bus mastering of its
       function fell or while the function was in FLR, and a translation
       request after ATS enable fell. The FLR waited for the credits (4,510
       cycles in rec_msix_early_late), and the completion of a translation
       request sent after bus mastering fell was installed.
     - serious
     - The arbiter withdraws such a memory request until it starts on TX
       and reports every taken TLP to its producer as started or withdrawn.
       The ring engine drops a withdrawn write or write-back as it drops its
       own, MSI-X keeps the vector pending and the cache frees the slot.
     - rec_taken_held, rec_msix_early_late, txa_kill, atc_withdraw, and the
       arbiter checker's start assertion
   * - A2
     - A W-clear, UR or CA completion handed over in the cycle of a sweep's
       clear counted as a fault, because its request was marked stale only
       from the next cycle. With one fault already counted, the ring shut
       down where a cycle later the completion would have been discarded.
     - minor
     - A clear in the completion's own cycle counts as already marked, so
       the completion is discarded as stale.
     - atc_sweep_fault, ats_sweep_fault
   * - A3
     - A known-answer rerun written while finished windows wait in the
       conditioner lets them deliver first, but bit 19 of the entropy-read
       header read 0 from the CND_CTRL write on. Completions built during
       the drain said the conditioner was not delivering while the drained
       digests still reached the pools.
     - minor
     - Bit 19 follows the last test's result until the drain ends and the
       new test starts. CND_STATUS bit 3 still falls at the write.
     - named_kat_drain, and the conditioner checker asserts the flag while
       a digest is offered
   * - A4
     - A guest that kept reads outstanding to its VF held the VF's FLR
       until 10 to 18 cycles after its last read, because the UR
       completions made for requests arriving during the FLR counted among
       the VF's pending TLPs and one of them was always in the TX arbiter.
       With posted credits held, such a completion queued behind posted
       TLPs also made the FLR wait for the credits. An FLR of the PF with
       its VFs, and VF Enable falling, were held the same way.
     - serious
     - RX decode flags the completion of a request taken while its function
       is in FLR, and the TX arbiter leaves flagged completions out of
       ``txa_ctl_pending``. An FLR no longer waits for the completions of
       requests that arrive during it.
     - rec_flr_reads_vf, rec_flr_reads_reg, rec_flr_reads_pf, txa_flr_cpl,
       rxd_smoke
   * - A5
     - A refusal freed the seed intake when it was loaded onto the answer
       port rather than when the port took it. With a request of the
       function held and the refusal waiting for ``seed_rsp_ready`` or
       behind the beats of an OK answer, a third request of the function was
       taken, and the pool checker saw three requests open. Every answer was
       still delivered.
     - minor
     - The intake stays closed until the refusal's beat has been taken, for
       every refusal status. A held request likewise stays held until the
       last beat of its answer is taken, so a request offered while that
       answer waits for the port is refused EMPTY.
     - pool_seed_refusal_wait, pool_seed_held_wait, top_seed_refusal_wait

CTR_DRBG companion
==================

The companion plan was reviewed before design work with the main plan beside
it (rows DD). Its interface specification, which adds the micro-architecture
of the seven units, had a second review before the units were joined (rows
DS). Rows DI are faults found while the units were joined and timed.

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 30 15

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DD1
     - A weight-4 VF uses only its DRBG while 31 VFs saturate. A round
       grants it 16 bytes in about 4,600 cycles, so its seed request ends
       EMPTY at the deadline, the function turns inactive, its deficit is
       reset, and every retry starts from zero. The instance never
       instantiates.
     - serious
     - An EMPTY answer leaves a seed-wanted flag that keeps the function
       active, with its deficit, until its pool holds a seed. FLR and
       zeroize clear it.
     - top_seed_wanted, integ_low_weight
   * - DD2
     - A ring VF at the minimum cap of 2 blocks gets a 16-word pair grant, a
       12-word seed takes 12 and leaves 4. The function is then ineligible,
       the ring needs 16 and the next seed 12, so ring and DRBG stop.
     - serious
     - A seed takes 16 words, all or nothing, and delivers the first 12.
       While a seed waits the cap is at least 4 blocks.
     - top_seed_ring, integ_ring_cap2
   * - DD3
     - A generate with additional input A and prediction resistance
       reseeded, then ran Update(A), output and Update(A). SP 800-90A
       reseeds with A and then treats A as absent.
     - serious
     - The reseed inside a generate uses A, and the generate then runs as
       if no additional input had been given.
     - drbg_pred_res, dseq_gen_a
   * - DD4
     - 1-block generates at the rate of the pipeline with a reseed interval
       of 4,096 take 2.3% of the pools' supply in seeds, which the EP
       throughput measure did not count.
     - serious
     - Default interval 65,536, and delivered seed words count as output.
     - top_seed_throughput, integ_throughput
   * - DD5
     - A seed request times out, the next goes out, and the late answer of
       the first is paired with the second.
     - serious
     - A generation bit per instance goes with each request and is echoed
       on every answer beat. A mismatch is dropped.
     - drbg_seed_late, dseed_late
   * - DS1
     - The sequencer read a string at slot {instance, which}, but the intake
       moves slots between instances, so an instance could be seeded with
       the additional input of another.
     - serious
     - The sequencer reads the whole slot of the descriptor.
     - drbg_back_to_back, drbg_random_s1 to _s3
   * - DS2
     - The FLR section owed an ABORTED beat for the running command, the
       response unit for any response begun in its output stage. A
       generate already finished with beats still queued was left without
       a last beat, or a one-beat response got an ABORTED beat after it.
     - serious
     - One rule at the port: an ABORTED beat ends a response whose first
       beat but not its last has entered the output stage.
     - drbg_flr, drbg_flr_bound
   * - DS3
     - A command closing in the cycle a KAT_RUN write takes effect was taken
       after the rerun had started and filled the FIFO ahead of the
       self-test's responses, which then failed.
     - serious
     - The intake is not idle in a cycle in which a port command's last beat
       is taken.
     - intake checker assertion in every engine test (no directed test)
   * - DS4
     - A double error in the self-test's row left instance 33 failed, and
       every rerun's instantiate was then refused FAILED.
     - serious
     - An instantiate of instance 33 is never refused FAILED.
     - dseq_basic
   * - DS5
     - A seed timeout below 3 cycles failed every self-test rerun.
     - minor
     - Requests of instance 33 never time out.
     - dseed_kat
   * - DS6
     - A request cancelled by an FLR freed its buffer at once, so the source
       could see five open requests, or two of one instance.
     - minor
     - A cancelled request keeps its buffer until its answer or its timeout.
     - dseed_cancel
   * - DS7
     - With a one-bit generation bit, an answer two requests old can match
       the current request.
     - minor
     - The duties of a seed source are stated (answer in order, never after
       a newer answer). Such a seed is still used once.
     - none, listed in the known issues
   * - DS8
     - A seed reported but not released when its instance's FLR came was
       held until ``flr_req`` fell, so four FLRs could hold every buffer.
     - minor
     - The buffer is zeroed and freed in the first FLR cycle.
     - dseed_held_flr
   * - DS9
     - Refusals leave only at response boundaries, so a stream of them holds
       the command port while long responses run.
     - minor
     - The bound is stated in the specification.
     - none
   * - DS10
     - Lane U's priority could delay the last Update of a generate by about
       100 cycles, outside the window in which a held command ends.
     - minor
     - Once the last output block of a generate is issued, its update blocks
       go ahead of lane U.
     - dseq_gen_end
   * - DS11
     - A reseed interval written LO then HI was zero in between, so
       generates starting then reseeded.
     - minor
     - LO is held in a shadow and both halves load with the HI write.
     - none committed, listed in the known issues
   * - DS12
     - With an interval of 2^48 - 1 the 48-bit counter wrapped and the
       instance never reseeded again.
     - minor
     - The counter saturates, and a saturated counter reseeds.
     - dseq_gen_a
   * - DS13
     - SEEDS_USED counted seeds released after a double error although the
       table said seeds taken by an Update.
     - minor
     - The register counts every release.
     - drbg_ded
   * - DI1
     - A FIFO entry did not say whether it carried an output block, so a
       one-block generate whose block was zero would not count in BLOCKS.
     - minor
     - Entries carry a block mark from the sequencer.
     - dseq_basic, drbg_commands
   * - DI2
     - ``reg_ready`` was tied high, so a register request in reset was lost.
     - minor
     - Ready rises in the first cycle out of reset.
     - drbg_reset
   * - DI3
     - A STATUS read in the cycle after a KAT_RUN write showed the self-test
       idle, so software saw a rerun end before it started.
     - minor
     - SELFTEST_BUSY includes a rerun that starts in that cycle.
     - drbg_kat_fail
   * - DI4
     - With RESEED_INTERVAL at zero a rerun reseeded instance 33 and failed.
     - serious
     - The interval never applies to instance 33.
     - drbg_kat
   * - DI5
     - Whole-engine synthesis missed 480 MHz by 283 ps from ``flr_req``
       through the loader's round robin into the shadow key enables, and
       refused the response FIFO as a 4,512-bit array.
     - serious
     - ``flr_req`` is registered once at the input for every unit, the
       shadow key of a pass without a state read is zeroed in the cycle
       after the pick, and the FIFO keeps data and fields in two arrays.
     - ``make synth-drbg``
