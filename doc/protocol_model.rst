Translation and invalidation protocol models
============================================

We check the translation cache and the DMA ring engine in rumur before their RTL is written. There are two models in ``dv/model``. ``atc_msg.m`` is a message model of the cache, the ring engine and the host translation agent. ``atc_pipe.m`` is a cycle model of the pipeline that reads the cache, stages an entry, numbers the write at the final lookup and hands it to the TX arbiter while invalidations drain. ``make model`` runs both outside CI (see Results).

Message model
-------------

The message model has two functions, two pages per function, two tag slots and a one-bit generation. Each rule is one message or one event taken whole. It contains:

- translation requests with tags {generation, slot}, merged per page, successful completions, and timeouts as faults with one retry before the ring shuts down;
- a timed-out slot held in quarantine until its late completion arrives or a second interval passes, and discard of completions whose slot, generation or function do not match;
- DMA writes that copy the translation, wait as numbered writes and are dropped by ring shutdown, bus master enable falling or an ATS enable fall;
- invalidate requests through a queue of one entry, with the pending-bit overflow described below, and the drain before each completion;
- the ATS enable sideband per function;
- a host that remaps a page and sends the invalidate in the same step, answers requests, and may never answer a request that timed out.

RX hands translation completions and invalidates over in arrival order. A completion the device does not expect is checked against the ghost ``late`` flag, so a valid answer that gets discarded is an error, and so is a late answer that matches a live request.

Every translation copy carries ghost flags: ``old`` once the host has remapped its page, ``dead`` once the invalidation of that remap has reached the host, and ``prefall`` if it was answered before an ATS enable fall of its function.

Cycle model
-----------

One firing of the ``clock`` rule is one cycle. Registers take their new value at the end of the cycle, and stages are updated from the last to the first. The pipeline is:

#. staging (the first lookup and the 16-word fetch, of nondeterministic length);
#. the final lookup, two stages, whose second stage gives the sequence number;
#. the output queue of numbered writes and write-backs;
#. TX acceptance, round robin between the ring engine, the invalidate completion and MSI-X;
#. the posted queue, which leaves in enqueue order at the rate the host takes it.

The engine reports the oldest number in flight through a register, one cycle late. The invalidation runs the five steps of the plan, with steps 1 and 2 in one cycle (see Findings). A write-back is queued behind its ring's data, and MSI-X is requested when TX accepts the write-back.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
   * - No write uses a translation after its invalidation completes
     - assertion when the host takes a write whose translation is ``dead`` (both models)
   * - No write to another page's frame
     - assertion on the ghost page of the translation (message model)
   * - No write uses a translation from before an ATS enable fall
     - assertion when TX accepts a write whose translation is ``prefall`` (message model)
   * - Ring data precede the write-back, which precedes MSI-X
     - ghost ``ahead`` flags set when the later TLP is created, checked when it reaches the host (cycle model)
   * - Every number retires
     - liveness, the output queue can always empty (cycle model), and the numbered writes can always empty (message model)
   * - Exactly one completion per invalidation
     - assertion on an unexpected completion, and liveness that every invalidation can complete (both models)
   * - An invalidate is accepted without waiting on TX
     - invariant that the RX handover is enabled whenever a message waits (both models)
   * - No deadlock
     - rumur deadlock detection (default, stuttering) and the two liveness properties

Rumur liveness means that from every reachable state a state with the property is reachable. A ring stop also retires numbers, so "every number retires" is weak in this form.

Decisions
---------

We had to settle these points, which the plan leaves open:

- Steps 1 and 2 of an invalidation take one cycle, and the clear is applied after a translation completion handed over in the same cycle.
- A clear reaches a final lookup in its first stage in the same cycle, and cancels a hit held in the second stage while the output queue is full. The staged entry is then discarded as for any invalidated page.
- MSI-X is requested only after TX accepts the write-back.
- The host either answers a request before its slot comes round to the same generation again or never answers it. Nothing in the device enforces this, so the generation width and the second interval must cover the slowest translation agent supported.
- An FLR does not remove queued invalidates. Their completions are still sent.

Review cases
------------

ATS enable falling then rising. PCIe requires cached translations be invalidated when ATS enable goes from clear to set. We settle the rule as follows:

   When a function's ATS enable falls, the translation cache clears every entry of that function, marks its outstanding translation requests stale, and the DMA engine drops its numbered writes not yet accepted by the TX arbiter, which retires them. No lookup for that function is made until this is done. A translated write accepted by the TX arbiter before the fall is still sent.

A full invalidate queue. With the plan's stall, RX waits for posted credits through the step-4 drain. We settle the rule as follows:

   Invalidate requests are always accepted. The cache keeps one pending bit per function and ITag (33 by 32). When the address queue is full, the request sets its pending bit instead. A function with pending bits is served by invalidating all of its entries and marking all of its outstanding requests stale, then recording the newest number, draining, and enqueuing one completion for each ITag that was pending when the sweep started. An ITag that becomes pending during the sweep is served by a later sweep.

Findings
--------

The cycle model found two faults in the plan as written. Each is a test case for the translation cache.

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

Results
-------

The figures below are from one run of ``make model`` on an 8-core machine. It installs rumur from the Debian packages if it is missing and compiles the generated C with ``-O2 -mcx16``. A model that runs past 300 s is stopped and reported as failed.

.. list-table::
   :header-rows: 1

   * - Model
     - Result
     - States
     - Rules fired
     - Time
   * - ``atc_pipe``
     - no error
     - 150,596
     - 2,148,032
     - 6 s
   * - ``atc_msg``
     - stopped at 300 s, no error found before
     - over 66,600,000 explored
     - over 46,000,000
     - 300 s

The message model does not finish within five minutes even at its current cut, so its result is a partial search and not a proof.

Cut-downs
---------

Both models use undefined values for idle fields, and a free slot with no answer in flight returns to generation 0.

The message model leaves out:

- a second posted TLP in flight and a second RX message in flight (one of each);
- more than one numbered write at a time;
- more than two invalidates outstanding at the host, and one ITag per function;
- fault completions (a fault comes only from a timeout);
- the FLR as one step (it is covered as an ATS enable fall followed by a ring stop);
- an ATS enable fall or ring stop while the other function is stopped;
- prefetch, replacement, write-backs and MSI-X.

The cycle model leaves out:

- the second function (one function with one page, so the round-robin scheduler is not exercised);
- more than one entry in the output queue and one entry per write-back;
- tags, timeouts, faults and the invalidate overflow, which are in the message model;
- the distinction between FLR, bus master enable falling and ring shutdown, which are one drop event here.

Failure runs
------------

Each check was shown to fail on a copy in ``build/model`` with one line changed.

.. list-table::
   :header-rows: 1

   * - Change
     - Property that failed
   * - steps 1 and 2 in separate cycles (the plan)
     - no use after completion, first counterexample above
   * - final lookup does not see a clear in the same cycle
     - no use after completion, second counterexample above
   * - no cancel of a hit held in the second stage
     - no use after completion
   * - step 4 condition replaced by ``true``
     - no use after completion
   * - invalidate queue never popped
     - exactly one completion per invalidation
   * - step 4 condition replaced by ``false``
     - liveness, every invalidation completes
   * - host takes the last posted TLP instead of the first
     - exactly one completion per invalidation
   * - ATS enable fall keeps the numbered writes (message model)
     - no write uses a translation from before an ATS enable fall
   * - RX accepts an invalidate only while the queue has room (message model)
     - invalidate accepted without waiting on TX
   * - completion matched on slot and function only (message model)
     - late completion matched a live request

No one-line change was found in the time available that makes the ordering checks (write-back after data, MSI-X after write-back) or "every number retires" fail, so these are not yet shown to be able to fail. The ordering check marks only TLPs already queued when the later TLP is created, so it would miss a write-back counted ahead of its data.
