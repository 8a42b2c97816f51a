Translation and invalidation protocol models
============================================

We check the translation cache and the DMA ring engine in rumur before their RTL is written. There are three models in ``dv/model``. ``atc_xlat.m`` and ``atc_inval.m`` are message models of the cache, the ring engine and the host translation agent, split so that each finishes within five minutes. ``atc_pipe.m`` is a cycle model of the pipeline that reads the cache, stages an entry, numbers the write at the final lookup and hands it to the TX arbiter while invalidations drain. ``make model`` runs all three outside CI (see Results).

Translation model
-----------------

``atc_xlat.m`` has two functions, two pages per function, two tag slots and a one-bit generation. Each rule is one message or one event taken whole. It contains:

- translation requests with tags {generation, slot}, merged per page;
- completions with success, W clear, UR or CA, handed over in the step the host sends them;
- timeouts as faults, one retry after a fault, and ring shutdown on the second fault in a row;
- a timed-out slot held in quarantine until its late completion arrives or a second interval passes, and discard of completions whose slot, generation or function do not match;
- a host that may never answer a request that timed out;
- replacement of cache entries, so that pages are requested again;
- DMA writes that copy the translation and are dropped by ring shutdown, by the driver or by faults.

A completion the device does not expect is checked against the ghost ``late`` flag, so a valid answer that gets discarded is an error, and so is a late answer that matches a live request. A translation copy carries the page the host answered for and whether the answer was a success.

Invalidation model
------------------

``atc_inval.m`` has two functions, two pages, two tag slots and one ITag per function. It contains:

- translation requests and successful answers, where an answer already sent can be passed by a later invalidate (posted requests may pass completions on the link);
- invalidate requests through an address queue of one entry, the pending bits and the sweep, and the drain before each completion;
- ATS enable falling and rising, FLR (which clears ATS enable and stops the ring), bus mastering off and the driver restarting the ring;
- DMA writes in flight across all of these;
- a host that remaps a page and sends the invalidate in the same step, with at most two invalidates outstanding.

Every translation copy carries ghost flags: ``old`` once the host has remapped its page, ``dead`` once the invalidation of that remap has reached the host, and ``prefall`` if it was asked for before an ATS enable fall of its function.

Cycle model
-----------

One firing of the ``clock`` rule is one cycle. Registers take their new value at the end of the cycle, and stages are updated from the last to the first. The pipeline is:

#. staging (the first lookup and the 16-word fetch, of nondeterministic length);
#. the final lookup, two stages, whose second stage gives the sequence number;
#. the output queue of numbered writes and write-backs;
#. TX acceptance, round robin between the ring engine, the invalidate completion and MSI-X;
#. the posted queue, which leaves in enqueue order at the rate the host takes it.

The engine reports the oldest number in flight through a register, one cycle late. The invalidation runs the five steps of the architecture plan (Chamomile-EP architecture, Translation cache), with steps 1 and 2 in one cycle (see Findings). A write-back is queued behind its ring's data, and MSI-X is requested when TX accepts the write-back.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
     - Models
   * - No write uses a translation after its invalidation completes
     - assertion when the host takes a write whose translation is ``dead``
     - inval, pipe
   * - No write to another page's frame
     - assertion on the ghost page of the translation
     - xlat, inval
   * - No write uses a faulted translation
     - assertion when TX takes a write whose answer was not a success
     - xlat
   * - No write uses a translation from before an ATS enable fall
     - assertion when TX takes a write whose translation is ``prefall``
     - inval
   * - A late completion never matches a live request, and an answer to a live request is never discarded
     - assertions on the ghost ``late`` flag at the handover
     - xlat
   * - Ring data precede the write-back, which precedes MSI-X
     - ghost ``ahead`` flags set when the later TLP is created, checked when it reaches the host
     - pipe
   * - Every number retires
     - liveness, the numbered writes (xlat, inval) and the output queue (pipe) can always empty
     - all
   * - Every tag slot is freed
     - liveness, all slots can return to free
     - xlat
   * - Exactly one completion per invalidation
     - assertion on an unexpected completion, and liveness that every invalidation can complete
     - inval, pipe
   * - An invalidate is accepted without waiting on TX
     - assertion at arrival (inval), invariant on the RX handover (pipe)
     - inval, pipe
   * - No deadlock
     - rumur deadlock detection (default, stuttering) and the liveness properties
     - all

Rumur liveness means that from every reachable state a state with the property is reachable. A ring stop also retires numbers, so "every number retires" is weak in this form. It still fails when TX holds ring writes behind a drain (see Failure runs).

Decisions
---------

We had to settle these points, which the plan leaves open:

- Steps 1 and 2 of an invalidation take one cycle, and the clear is applied after a translation completion handed over in the same cycle.
- A clear reaches a final lookup in its first stage in the same cycle, and cancels a hit held in the second stage while the output queue is full. The staged entry is then discarded as for any invalidated page.
- MSI-X is requested only after TX accepts the write-back.
- The host either answers a request before its slot comes round to the same generation again or never answers it. Nothing in the device enforces this, so the generation width and the second interval must cover the slowest translation agent supported.
- An FLR does not remove queued invalidates or pending bits. Their completions are still sent.
- W clear, UR and CA completions are handled alike, as one fault.

Review cases
------------

ATS enable falling then rising. PCIe requires cached translations be invalidated when ATS enable goes from clear to set. We settle the rule as follows:

   When a function's ATS enable falls, the translation cache clears every entry of that function, marks its outstanding translation requests stale, and the DMA engine drops its numbered writes not yet accepted by the TX arbiter, which retires them. No lookup for that function is made until this is done. A translated write accepted by the TX arbiter before the fall is still sent.

A full invalidate queue. With the plan's stall, RX waits for posted credits through the step-4 drain. We settle the rule as follows:

   Invalidate requests are always accepted. The cache keeps one pending bit per function and ITag (33 by 32). When the address queue is full, the request sets its pending bit instead. A function with pending bits is served by invalidating all of its entries and marking all of its outstanding requests stale, then recording the newest number, draining, and enqueuing one completion for each ITag that was pending when the sweep started. An ITag that becomes pending during the sweep is served by a later sweep.


Findings
--------

Each finding is a test case for the translation cache. The cycle model found the first two in the plan as written. The others are shown by the failure runs below and confirm rules already in the specification.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
     - Without the fix
   * - Completion lands between clear and stale
     - a translation request is outstanding and the host answers it, then remaps the page and sends an invalidate that passes the completion. The completion is handed over in the cycle after step 1
     - the completion is discarded as stale and the page is requested again
     - the old translation is installed after the clear and a ring write uses it after the invalidate completion
   * - Final lookup reads before the clear
     - a staged entry enters the final lookup in the cycle of step 1, and the output queue is full or step 3 comes one cycle later
     - the entry is discarded, or its number is at most the one recorded in step 3
     - the write is numbered after step 3 records and leaves after the invalidate completion
   * - Invalidate passes a translation completion
     - the host answers a request, remaps the page and sends the invalidate, which arrives first. The completion arrives after the clear
     - the completion is discarded because its request was marked stale
     - the old translation is installed and used after the invalidate completion (atc_inval)
   * - Late completion after slot reuse
     - a request times out, its slot is reused for the same function after the second interval, and the host then answers the first request
     - the completion is discarded by its generation and reported as unexpected
     - the late answer is taken for the new request (atc_xlat)
   * - Fault completion
     - the host answers with W clear, UR or CA, then again after the retry
     - nothing is installed, the retry is sent at once, and the second fault shuts the ring down
     - a ring write uses a translation that was never granted (atc_xlat)
   * - Sweep on a full queue
     - two invalidates arrive while the queue of one holds the first, and the second function has an outstanding request
     - the sweep clears every entry of the function and marks its requests stale
     - a write uses a translation after its invalidate completion (atc_inval)
   * - FLR with a pending invalidate
     - an FLR of a function whose invalidate is pending or queued
     - the completion is still sent
     - the host waits for the completion forever (atc_inval)

Results
-------

The figures below are from one run of ``make model`` on an 8-core machine. It installs rumur from the Debian packages if it is missing and compiles the generated C with ``-O2 -mcx16``. A model that runs past 300 s is stopped and reported as failed. Most of the time of the two message models goes to the liveness proof that follows the search.

.. list-table::
   :header-rows: 1

   * - Model
     - Result
     - States
     - Rules fired
     - Time
   * - ``atc_xlat``
     - no error
     - 1,102,021
     - 21,798,192
     - 54 s
   * - ``atc_inval``
     - no error
     - 1,095,779
     - 8,857,707
     - 46 s
   * - ``atc_pipe``
     - no error
     - 150,596
     - 2,148,032
     - 8 s

Cut-downs
---------

All models use undefined values for idle fields. Functions, pages, slots and ITags are scalarsets in the message models, so rumur reduces by symmetry. In ``atc_xlat`` a free slot with no answer in flight returns to generation 0.

``atc_xlat`` leaves out:

- invalidations, ATS enable and FLR, which are in ``atc_inval``;
- the RX path, since completions are its only messages (the host answer and the handover are one step);
- the posted queue, since TX takes a write in the step that checks it;
- more than one numbered write at a time.

``atc_inval`` leaves out:

- timeouts, faults and generations, which are in ``atc_xlat`` (a slot is freed only by its completion);
- the RX hold, because an invalidate is handed over in the step it arrives and the model asserts that it could be;
- the posted queue, because TX and the host take a write or a completion in one step. Posted TLPs keep their order, so nothing can happen to a TLP between the two;
- more than one numbered write at a time, more than two invalidates outstanding at the host, and one ITag per function;
- an ATS enable fall, FLR or bus mastering off while the other function is stopped;
- prefetch, replacement, write-backs and MSI-X.

A single message model with both parts, an RX queue and a posted queue stopped at 300 s after 66.6 million states with no error found. The first cut of ``atc_inval`` with the RX hold and the posted queue explored 10.2 million states in 101 s and then did not finish the liveness proof.

``atc_pipe`` leaves out:

- the second function (one function with one page, so the round-robin scheduler is not exercised);
- more than one entry in the output queue and one entry per write-back;
- tags, timeouts, faults and the invalidate overflow, which are in the message models;
- the distinction between FLR, bus mastering off and ring shutdown, which are one drop event here.

Failure runs
------------

``make model-failures`` makes a copy of a model in ``build/model/fail`` with one line changed, runs it and checks that the named property fails. Each run below was made this way.

.. list-table::
   :header-rows: 1

   * - Model
     - Change
     - Property that failed
   * - ``atc_xlat``
     - completion matched on slot and function only
     - late completion matched a live request
   * - ``atc_xlat``
     - timeout does not mark the host request late (ghost)
     - quarantined slot answered on time
   * - ``atc_xlat``
     - issue does not advance the generation
     - completion for a live request discarded
   * - ``atc_xlat``
     - every completion installed as a success
     - no write uses a faulted translation
   * - ``atc_xlat``
     - timeout frees the slot at once (no quarantine)
     - none, see below
   * - ``atc_xlat``
     - second timeout interval never ends
     - every tag slot is freed
   * - ``atc_inval``
     - invalidate clears the entry without marking requests stale
     - no use after completion (invalidate passes a completion)
   * - ``atc_inval``
     - sweep clears entries without marking requests stale
     - no use after completion
   * - ``atc_inval``
     - drain condition removed
     - no use after completion
   * - ``atc_inval``
     - drain condition replaced by ``false``
     - every invalidation completes
   * - ``atc_inval``
     - invalidate queue never popped
     - invalidate completion not expected
   * - ``atc_inval``
     - RX accepts an invalidate only while the queue has room
     - invalidate accepted without waiting on TX
   * - ``atc_inval``
     - ATS enable fall keeps the numbered writes
     - no write uses a translation from before an ATS enable fall
   * - ``atc_inval``
     - FLR clears the pending bits of its function
     - every invalidation completes
   * - ``atc_inval``
     - TX holds ring writes while an invalidation runs
     - none, see below
   * - ``atc_pipe``
     - no same-cycle clear at the final lookup
     - no use after completion
   * - ``atc_pipe``
     - no cancel of a hit held in the second stage
     - no use after completion
   * - ``atc_pipe``
     - step 4 condition replaced by ``true``
     - no use after completion
   * - ``atc_pipe``
     - step 4 condition replaced by ``false``
     - every invalidation completes
   * - ``atc_pipe``
     - invalidate queue never popped
     - invalidate completion not expected
   * - ``atc_pipe``
     - host takes the last posted TLP instead of the first
     - invalidate completion not expected (see below)
   * - ``atc_pipe``
     - MSI-X requested when the write-back is queued
     - MSI-X passed its write-back
   * - ``atc_pipe``
     - TX holds ring writes while step 4 waits
     - none, see below

Three changes leave their model passing, and ``make model-failures`` expects that:

- Without the quarantine, the host assumption on generations (see Decisions) already keeps a late tag from being reissued, so the quarantine matters only for a host slower than that assumption.
- "Every number retires" cannot fail in its rumur form. An FLR, ATS enable fall, bus mastering off or ring stop is enabled in every state and retires all numbered writes of its function, so a write held forever can always be dropped. The two runs that hold ring writes behind a drain show this. The hang is caught only when it also stops an invalidation, as in the run with the drain condition replaced by ``false``.
- Reordering the posted queue is caught first by the completion check in all 20 errors reported, so the write-back order check has not been seen to fail. It marks only TLPs already queued when the write-back is created, so it would also miss a write-back counted ahead of its data.
