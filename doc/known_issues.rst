============
Known issues
============

This list holds every failing test, missed or unmeasured target, feature not
yet built and known weakness of the block as it stands.

Failing tests
=============

A test listed here may fail without failing ``make test`` or
``make coverage``; both runners read this list.

- ``ring_reenable_taken`` fails because an entry held in the TX arbiter
  across a disable and a new enable advances the new ring's producer when
  it starts, so the new ring begins at slot 1.
- ``ring_doorbell_at_enable`` fails because a doorbell in the second DW of
  the 2-DW write that enables a ring is stored without its range check, so
  the ring keeps running.

Features not built
==================

- The error-containing multi-host PCIe fan-out companion that the
  requirements ask for is not built. It has no RTL and no specification yet.
- ``make pnr``, ``make equiv``, ``make equiv-routed`` and ``make gl`` run
  outside CI, as a release step. The layout goes unit by unit (see the
  layout notes in ``pnr/``).

Targets not met or not measured
===============================

- Fairness (3% of the weighted share over 200,000 cycles): the pool manager
  grants whole blocks, so over a window that starts when every VF starts
  demanding, a VF can end up to one grant from its share. A window that
  starts mid-run also carries each VF's deficit at its start, which can add
  up to about one more grant. One grant is within 3% only for shares of 33.3
  blocks or more (1/0.03) when read-fed, and 66.7 blocks or more (one ring
  entry of two blocks, 2/0.03) when ring-fed. ``make test-top_fairness`` and
  ``make test-ring_throughput`` start every VF at reset. In
  ``make test-top_fairness`` (760 blocks, weights 1 to 8) the VFs of weights
  7 and 8 (shares of 36.9 and 42.2 blocks) stay within 1.84%. 8 of the 24
  VFs of weights 1 to 6, whose shares are 5.3 and 10.6 blocks, miss 3% by
  4.2% to 5.3% (design review, DR15). Every VF ends within 0.78 blocks of
  its share, and the test asserts one block.
- With every VF ring-fed (``make test-ring_throughput``) each share is 23.8
  blocks, so 3% is 0.7 blocks, less than one entry. 4 of the 32 VFs end 1.75
  blocks (7.4%) short, and every VF ends within one entry, which the test
  asserts. Both tests print each miss.
- The 2,000-cycle read bound is promised only while the completion credits
  keep the margin that the interface specification gives under "Entropy
  reads", and it does not count cycles with ``tx_ready`` low. In
  ``make test-top_credit_starved`` the first half runs on 3 header credits
  returned up to 118 cycles late. A read then completed 2,650 cycles after
  arrival (2,339 with ``tx_ready`` high), and the checker excused the 481
  reads of that half. Once a grant restores the margin, it timed 3,039
  reads, the longest at 1,544 cycles.
- The 4,000-cycle FLR bound holds with posted and non-posted credits held
  for the function's memory requests, which the TX arbiter withdraws
  (``rec_taken_held`` ends its FLR in 518 cycles with credits held for
  10,000, and ``rec_msix_early_late`` in at most 2,057). An FLR that
  meets a completion or invalidate completion of the function already taken
  by the arbiter waits for the completion or posted credits to send it.
  Traffic to the function during the FLR does not hold it
  (``rec_flr_reads_vf``, ``rec_flr_reads_reg`` and ``rec_flr_reads_pf`` end
  in 518 to 2,058 cycles). A dropped ring
  write of the function queued in the ring engine behind another
  function's TLP does not hold the FLR (``rec_flr_queued_drop_late``), but
  until it leaves the engine the ring takes no new entry.
- The FLR share tests judge each VF over 1,105,920 cycles from ``flr_req``,
  in which a weight-1 VF expects 30 blocks. The loss from ``flr_req`` to
  ``flr_done`` alone is printed but not judged, because most VFs get no
  block in so short a window even without the FLR. In the PF FLR run seven
  VFs lost their only block of that short window.

- ``make ci`` on a clean clone took 4,681 s (78 minutes) restricted to 2 of
  the 8 cores with taskset, on a machine where other jobs ran on the other
  six, against an aim of 60 minutes on two cores. The coverage step is the
  longest: its Verilator builds run beside the other steps for about the
  first 42 minutes, and its 225 runs take the rest (the longest are
  ``rec_flr_share`` at 484 s, ``rec_flr_share_pf`` at 465 s and ``ats_dr10``
  at 398 s, which have no shorter form for the coverage run). The coverage
  step used 6,497 s of CPU time, about 4,000 s of it in the runs and 2,500 s
  in the builds. The simulator's 233 tests had all finished about 34 minutes
  into the run. That run came before the mutant step reran its ten
  equivalence proofs and their controls, which took 1,262 s of CPU time in a
  later clean-clone run on 6 cores (1,817 s in all); the two-core time with
  them was not measured.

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
- The recovery bench requires every read of the function that arrived 16
  cycles or more before ``flr_req`` and was still open then to be answered
  before ``flr_done``. That is stricter than the interface specification,
  which lets a read still queued in RX decode when the FLR starts be
  answered later, for example a register read behind completions that wait
  for posted credits. The recovery tests pass with it, but a test that
  holds posted credits across an FLR with register reads open could fail
  on a correct block.
- Inside a PF FLR the reference model accepts either answer, UR or a normal
  completion, for a request to a VF until ``flr_req[0]`` falls, while the
  block answers a VF normally as soon as its own reset ends. The model
  therefore does not check when each VF's reset ends.
- The reference model and the pool checker accept a hold or a refusal for a
  seed request judged while its function's held answer is on the port,
  where the interface specification requires a refusal. Only the pool
  bench's ``pool_seed_held_wait`` checks that refusal.
- After a one-beat TLP the TX arbiter waits a cycle before granting the same
  port or credit type again.
- The source front end's fill stamps compare correctly only while a head
  block waits for fewer than 128 later blocks.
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
- Tests that set credit limits after boot (``ring_stress`` and the health
  tests) run with the limits drawn at reset, because the controller model
  takes limits only at reset.
- The host memory model accepts the translation-wait bit in a write-back
  status only while ATS enable is high when the write-back arrives. A
  write-back taken before ATS enable falls can arrive after it, so
  ``ats_withdraw`` lets translations settle after each ring restart.
- A ring has at most one entry or write-back on the TX arbiter that has not
  started, because the ring engine learns the fate of a taken TLP only when
  it starts or is withdrawn. A ring whose entry waits for posted credits
  therefore stages no further entry meanwhile.
- Three proofs are bounded: the read ordering of the TX arbiter at 15
  cycles, the held-read tracker at 9 cycles and the cache's clear at 16
  cycles. The clear proof takes three to ten minutes on the loaded machine
  (204 s in its last run) and runs outside CI (``make formal-atc_clear``). The read bound has no
  proof and is checked by SVA and the top-level tests in simulation.
- Synthesis stops improving a path once it meets its budget, so slack moves
  by up to about 100 ps between runs on nearly the same RTL. With the
  clock uncertainty of the constraints, three whole-design runs aimed at
  95% of the period reported -79.9, -9.4 and -47.6 ps in ``cm_atc``.
  ``make synth`` now aims at 92% and meets 480 MHz with 35.2 ps in the
  worst unit (``cm_atc``). Some unit ports keep less than the 120 ps of
  synthesis slack that the layout notes ask for (listed there, the worst
  ``ats_en`` into ``cm_atc``, whose unit synthesis reports -204.2 ps before
  the layout buffers the net), and the tightest unit layouts meet WC setup
  by 10.1 ps (``cm_dma``) and BC hold by 4.5 ps (``cm_cnd``).
- The layout flow repairs hold with both corners loaded, so it sees BC
  without the unconditional XOR2 and XNOR2 arcs of the FF library and can
  stop short on a path through them. Only the sign-off run from the FF
  library alone judges BC, and it found no negative hold in any unit.
- A path between two units is charged the 40 ps setup uncertainty in each
  unit's half, which is pessimistic by 40 ps on those paths.
- The gate-level run binds no checkers, because the flat netlist keeps no
  internal nets. The reference model and the entropy check judge it.
- A seed waits behind the held reads of its function. A function whose
  guest always keeps a held read waiting holds its pool below 16 words, and
  its seeds are answered EMPTY at the deadline. ``top_seed_throughput``
  therefore asks for seeds only on VFs that do not read.
- Every seed discards 4 of the 16 words it takes. With two VFs asking for
  seeds beside 31 reading functions the output is 0.956 bits per cycle
  (``make test-top_seed_throughput``), against 0.973 without seeds, and more
  seed traffic takes it below 0.95.
- Seeds are served one at a time. Once the words are in the pools, 33 seeds
  asked for at once were all answered within 951 cycles
  (``make test-top_seed_bound``).
- The gate-level runs compile the top-level bench with ``CM_NETLIST``
  defined, which leaves out the pool SRAM fault of ``top_seed_ded``, so that
  test cannot run on a netlist.
- An entry that the TX arbiter has taken but not started when its ring is
  disabled is still written to its slot of the old ring once posted credits
  allow, but its start also advances the producer of a ring enabled again
  in the meantime. The new ring then writes its first entry to slot 1 and
  never writes slot 0, and RING_PROD and every write-back report one entry
  more than the new ring has written, so a driver takes whatever slot 0
  held before for a new entry. The "DMA rings" section of the interface
  specification rules this out. ``ring_reenable_taken`` shows it with
  3 posted header credits held across the disable and the enable. The host
  memory model recognizes the held entry only when it is untranslated and
  its slot differs from slot 0 of the new ring.
- A doorbell that reaches the ring registers in the cycle right after the
  write that enabled the ring (the second DW of a 2-DW write at RING_CTRL)
  is stored in RING_CONS without the range check. A consumer index outside
  the occupied range, or of 2^k or more, then leaves the ring running where
  the "DMA rings" section requires a shutdown with cause 1. A doorbell sent
  in a later TLP is checked (``ring_doorbell_at_enable``).
- Three more cases at the ring registers were found by reading the RTL and
  have no test. A disable and an enable in consecutive cycles (back-to-back
  TLPs) can let a write-back picked in the enable's cycle through, giving a
  write-back with producer 0 for a new ring that has written nothing. The
  same pattern can let a translation probe for the old ring's page set the
  new ring's translation state, so RING_STATUS bit 4 may read wrong until
  the next page change. Whether an entry write can then leave with the old
  page's translation was not worked out. A write-back accepted between the two DWs of a 2-DW write to
  RING_WB goes to the new low half with the old high half, an address that
  software never wrote, where the "DMA rings" section allows only the old
  or the new address.
- The reference model does not judge RING_STATUS between a disable and the
  next enable, although the "DMA rings" section fixes it there (bits 0 and
  4 clear, cause kept). ``ring_shutdown`` and ``ring_disable_race`` check
  those reads directly.
- The translation agent of the benches answers every request for a page of
  the function's ring, whether or not the ring was running when the request
  was sent. ``ring_disable_race`` counts the requests itself to check that a
  ring shut down at its enable asks for none.

CTR_DRBG engine
===============

- The engine has been synthesized at full size (``make synth-drbg``) but
  not laid out, and its netlist has not been checked against its RTL or run
  from an unknown state. Its layout, equivalence and gate-level runs are
  release steps not yet built.
- A generation bit of one bit lets an answer two requests old match the
  current request of its instance after two timeouts in a row. The seed is
  still a fresh seed of the instance's own source and is used once. The
  specification states the duties of a seed source that rule this out.
- The shadow of RESEED_INTERVAL_LO is covered by no committed test. The
  engine bench writes LO and then HI, and its model applies each write at
  once, which gives the same result only in that order.
- No directed test lands a command's last beat in the cycle a KAT_RUN write
  takes effect. The intake checker asserts in every engine test that no
  port command is checked while the self-test runs.
- One instance alone gives 115.0 bits per cycle against the 112 of the
  target (``make test-drbg_single``), a margin of about 3%, and depends on
  the neighbours' latencies (descriptor one cycle, state read two).
- Fairness is measured from the port (``make test-drbg_fair``), so the
  count of command starts ahead of a waiting command is exact only to about
  one command.
- A request cancelled by an FLR keeps its buffer until its answer or its
  timeout. With a silent source that keeps STATUS.IDLE low, and so refuses
  a KAT_RUN, for up to SEED_TIMEOUT cycles.
- The AES pipeline carries a table S-box in each of its 280 S-box places,
  which makes it the larger part of the engine's area.

Verilator
=========

Every bench builds under Verilator with ``make vl-<prefix>``. Tests with
the same top module and file lists share one build, named by the prefix of
the first of them (``msix_table`` uses the ring build), and
``make vl-run-<test>`` runs one test with its own arguments and seed. The tests pass there, with these
limits:

- The sequencer's unit bench (tests ``dseq_*``) stops under Verilator at
  its first check of the state reads of a generate, which finds none logged
  for the command, while every ``dseq_*`` test passes in the simulator of
  ``make test``. The cause is not found. The coverage run leaves these tests
  out (``dv/coverage/exclusions.txt``) and measures the sequencer through
  the engine's top-level tests.
- A bench is rebuilt only when a source under ``rtl`` or ``dv`` changes.
  Two separate ``make`` calls that rebuild one bench at the same time
  collide in its build folder.
- When one process makes two non-blocking writes to a variable in the same
  time step, Verilator keeps the first. A driver
  must not clear a signal at the end of one transfer and set it again for
  the next in the same step, which is why the review bench clears its RX
  bus on the falling edge.
- A random start state (``random_init``) reaches every 4-state variable
  under Verilator, testbench variables included, not only the unit under
  test.
