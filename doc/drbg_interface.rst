=====================
cm_drbg interface
=====================

cm_drbg is a CTR_DRBG expansion engine after NIST SP 800-90A Rev. 1 (section
10.2.1) with AES-256, no derivation function and a seed length of 384 bits.
It keeps one instance per function of Chamomile-EP, 33 in all (PF and 32
VFs), and reseeds each instance through a seed port from a full-entropy
source. With Chamomile-EP that source is the function's own pool, but any
source that answers the seed port can feed the engine. Everything runs on one
clock, ``clk`` at 480 MHz, with one active-low asynchronous reset.

This document fixes what is seen at the ports and registers. Section
"Unit interfaces" fixes the boundaries between the units inside the block.

Ports
=====

All ports are synchronous to the rising edge of ``clk`` except ``rst_n``.
A transfer happens in a cycle where valid and ready are both high. Valid,
once high, stays high with its data stable until the transfer.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - 480 MHz clock
   * - ``rst_n``
     - in
     - 1
     - active-low asynchronous reset, released inside through a synchronizer
   * - ``cmd_valid``, ``cmd_ready``
     - in, out
     - 1
     - command beat handshake
   * - ``cmd_sop``, ``cmd_eop``
     - in
     - 1
     - first and last beat of a command
   * - ``cmd_data``
     - in
     - 128
     - command beat
   * - ``rsp_valid``, ``rsp_ready``
     - out, in
     - 1
     - response beat handshake
   * - ``rsp_data``
     - out
     - 128
     - one output block, or zero on a beat without data
   * - ``rsp_instance``
     - out
     - 6
     - instance of the command answered
   * - ``rsp_tag``
     - out
     - 8
     - tag of the command answered
   * - ``rsp_last``
     - out
     - 1
     - last beat of a response
   * - ``rsp_status``
     - out
     - 3
     - status, OK on every beat but the last
   * - ``seed_req_valid``, ``seed_req_ready``
     - out, in
     - 1
     - seed request handshake
   * - ``seed_req_instance``
     - out
     - 6
     - instance that wants a seed
   * - ``seed_req_gen``
     - out
     - 1
     - generation bit of the request
   * - ``seed_rsp_valid``, ``seed_rsp_ready``
     - in, out
     - 1
     - seed response beat handshake
   * - ``seed_rsp_instance``
     - in
     - 6
     - instance of the request answered
   * - ``seed_rsp_gen``
     - in
     - 1
     - generation bit echoed from the request
   * - ``seed_rsp_data``
     - in
     - 128
     - seed beat
   * - ``seed_rsp_last``
     - in
     - 1
     - last beat of a seed response
   * - ``seed_rsp_status``
     - in
     - 2
     - seed status, the same on every beat of a response
   * - ``reg_valid``, ``reg_ready``
     - in, out
     - 1
     - register request handshake
   * - ``reg_write``
     - in
     - 1
     - write when high, read when low
   * - ``reg_addr``
     - in
     - 10
     - byte address, bits 1:0 ignored
   * - ``reg_wdata``
     - in
     - 32
     - write data
   * - ``reg_rvalid``
     - out
     - 1
     - read data valid, exactly one cycle after the read is taken
   * - ``reg_rdata``
     - out
     - 32
     - read data
   * - ``flr_req``
     - in
     - 33
     - function level reset of instance f, bit f
   * - ``flr_done``
     - out
     - 33
     - FLR of instance f finished, bit f
   * - ``err_valid``
     - out
     - 1
     - error event, a one-cycle pulse
   * - ``err_instance``
     - out
     - 6
     - instance of the error event (33 for the self-test)
   * - ``err_cause``
     - out
     - 2
     - cause of the error event
   * - ``kat_fail``
     - out
     - 1
     - the last self-test failed

Byte order
----------

Every 128-bit beat of a string, a seed or an output block carries 16 bytes of
the SP 800-90A bit string, the first byte in bits 127:120. A 384-bit string
or seed is three beats, first beat first. The counter ``V`` and the AES
blocks use the same order, so block ``V`` is the 128-bit number on the beat.

Status codes
------------

.. list-table::
   :header-rows: 1

   * - ``rsp_status``
     - name
     - meaning
   * - 0
     - OK
     - command done
   * - 1
     - BUSY
     - the instance already holds two commands, refused at once
   * - 2
     - NOT_INSTANTIATED
     - reseed or generate on an instance that is not instantiated
   * - 3
     - NO_ENTROPY
     - the seed could not be had, the instance state is unchanged
   * - 4
     - ABORTED
     - ended by an FLR of the instance
   * - 5
     - FAILED
     - the instance or the engine has failed
   * - 6
     - BAD_COMMAND
     - malformed command, refused at once

.. list-table::
   :header-rows: 1

   * - ``seed_rsp_status``
     - name
   * - 0
     - OK
   * - 1
     - EMPTY
   * - 2
     - UNHEALTHY
   * - 3
     - RESET

.. list-table::
   :header-rows: 1

   * - ``err_cause``
     - meaning
   * - 1
     - self-test failed (instance 33)
   * - 2
     - state-store double error of the instance

Commands
========

A command is one beat, or four beats when it carries a string. Its first beat
holds these fields. Bits not listed are ignored.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - values
   * - 2:0
     - opcode
     - 1 instantiate, 2 reseed, 3 generate, 4 uninstantiate
   * - 13:8
     - instance
     - 0 to 32
   * - 23:16
     - tag
     - any, returned on every response beat
   * - 40:32
     - count
     - generate only, output blocks of 16 bytes, 1 to 256
   * - 48
     - prediction resistance
     - generate only
   * - 49
     - string present
     - personalization string (instantiate) or additional input (reseed,
       generate), in the three beats that follow

Each instance is uninstantiated, ready or failed. Its state is
{Key 256, V 128, reseed counter 48}, and no port ever shows it. Reset and FLR
leave every instance uninstantiated with a zero state.

.. list-table::
   :header-rows: 1

   * - command
     - steps
     - responses
   * - instantiate
     - fetch a seed, XOR the personalization string (zero if none), Update
       from Key = 0 and V = 0, counter = 1, instance ready
     - OK, NO_ENTROPY, FAILED
   * - reseed
     - fetch a seed, XOR the additional input (zero if none), Update from
       the current state, counter = 1
     - OK, NOT_INSTANTIATED, NO_ENTROPY, FAILED
   * - generate
     - see below
     - count data beats then OK on the last, or one beat of
       NOT_INSTANTIATED, NO_ENTROPY or FAILED
   * - uninstantiate
     - zero the state, instance uninstantiated (also from failed)
     - OK

Update(data) encrypts V+1, V+2 and V+3 under the current key, XORs the 384
bits with data, and takes the new key from the first 256 bits and the new V
from the last 128. V counts modulo 2^128.

A generate of n blocks with additional input A (zero when absent) runs the
generate function of SP 800-90A, section 10.2.1.5.1:

1. When prediction resistance is asked, or the counter is above the reseed
   interval, it fetches a seed and reseeds with A (counter = 1), and then
   goes on as if no additional input had been given (A = 0 and absent).
2. When A is present, it runs Update(A).
3. It outputs the n blocks AES(Key, V+1) to AES(Key, V+n), the first block
   on the first beat, and V becomes V+n.
4. It runs Update(A), with A = 0 when absent, and adds one to the counter.

The reseed interval is compared when the generate starts, so a write of
RESEED_INTERVAL affects the generates that start after it. A generate that
gets NO_ENTROPY leaves the state unchanged and gives no data.

The counter stops at 2^48 - 1 instead of wrapping to zero, and a generate
that finds it there reseeds whatever the interval. An interval of 2^48 - 1
therefore reseeds after 2^48 - 2 generates, within the limit of SP 800-90A.

The state store is read once for each pass that starts from the stored
state: once by a reseed, once by a generate without additional input and no
reseed due, and twice by any other generate. An instantiate reads no state,
so a double error in its row is never seen by it. A reseed or generate of
an uninstantiated instance, and any command of a failed instance other
than the self-test's instantiate, sends no seed request. When the seed source cannot keep up (for example prediction
resistance on every generate of every instance), commands that need a seed
answer NO_ENTROPY.

An instantiate of a ready instance starts a fresh instance. A NO_ENTROPY
answer to it leaves the old state in place. A failed instance answers
FAILED to instantiate, reseed and generate, and only uninstantiate or an FLR
leaves the failed state.

Command checks
--------------

A beat taken with no command open starts a command if ``cmd_sop`` is high,
and is dropped without response (counted in DROPPED_BEATS) if it is low. Every
later beat belongs to the open command until a beat with ``cmd_eop`` closes it.
``cmd_sop`` is ignored on those beats. Beats after the fourth are dropped
without counting in DROPPED_BEATS, and the command is a BAD_COMMAND. When
a command closes, it is checked in this order and the first rule that applies
gives its outcome:

1. BAD_COMMAND when the opcode is not 1 to 4, the instance is above 32, the
   beat count is not 4 with a string or 1 without one, a generate count is
   0 or above 256, or an uninstantiate carries a string.
2. FAILED when the last self-test failed.
3. ABORTED when the instance is in FLR (see FLR).
4. BUSY when the instance already holds two commands.
5. Otherwise the command is taken (counted in CMDS).

The first four outcomes are refusals. A refusal is one beat with the first
beat's instance field (six bits, as sent) and tag, and is answered at once:
it may reach the response port before the responses of earlier commands of
the same instance.

Ordering
--------

- Every taken command gets exactly one response, unless an FLR ends it
  before its response has started (see FLR).
- Commands of one instance run one at a time in the order taken, and their
  responses leave in that order.
- Responses of different instances leave in any order, but the beats of
  one response are never interleaved with beats of another response.
- With every instance holding commands, a command waiting at the head of
  its instance starts within 33 command starts of other instances. A
  command starts when its instance is picked to run it.
- Two commands of one instance are allowed, one running and one waiting. A
  third is refused BUSY, so a busy instance does not hold up the command
  port for the others. A command is held from its check until the engine has
  finished it: a generate that gives data when its last Update is written,
  any other command when its one-beat response is issued. Seen from the
  ports, a command ends no earlier than the cycle in which at most 34 of its
  response beats remain to be taken, and no later than 32 cycles after its
  last beat is taken. A command that closes inside that window may be
  refused BUSY or taken.
- The state of an instance is written when its command ends, so a change
  made from outside to the state store (a test injecting an error) must wait
  until STATUS.IDLE is high.
- ``cmd_ready`` falls only during reset and self-test, while a string beat
  is written behind a sequencer read of the string store, or when the
  refusal queue (four entries) is full. A command still being checked
  counts as a refusal for this purpose. Refusals leave only at response
  boundaries, taking turns with responses from the FIFO, so a stream of
  refusals can hold the command port for as long as four responses take.
- The first beat of a generate without additional input, with the engine
  idle and no reseed due, leaves within 64 cycles of the command's last
  beat.

Seeds
=====

Each instance has at most one seed request outstanding. The engine has four
seed buffers of 384 bits and sends a request only when one is free, so at
most four requests are outstanding at once. A request carries the instance's
generation bit, which flips with every request the instance sends. Reset
clears every generation bit, so the first request of each instance after
reset carries 0. The requests of different instances may be answered in any
order.

A request cancelled by an FLR stays outstanding until its last beat has been
taken or its timeout has passed, and its answer is dropped. The instance
sends its next request only after that, so both limits hold at the port
whenever FLRs come.

An answer is three beats with status OK and ``seed_rsp_last`` on the third,
or one beat with a status other than OK and ``seed_rsp_last`` high. The beats
of one answer are consecutive transfers on the port. ``seed_rsp_ready`` is
high whenever the engine is out of reset and not in self-test.

An answer is taken only when its instance has a request outstanding that
was not cancelled, and its generation bit matches. Every other beat is
dropped and counted in SEED_LATE. A request that has not received its last
beat within SEED_TIMEOUT cycles after it was sent ends: the command fails
NO_ENTROPY and the rest of its answer is dropped as late. An answer with a status other than OK also
fails the command NO_ENTROPY.

A seed is XORed with the string and used by exactly one Update, and its
buffer is cleared when that Update has taken it. Seeds are never cached or
reused.

With a single generation bit, a late answer to the request two requests back
carries the same bit as the current request and would be taken as its
answer. The engine therefore relies on these duties of every seed source:

- it answers the requests of one instance in the order it took them;
- it never answers a request after it has answered a newer request of the
  same instance;
- it is reset together with the engine.

Even then, a stale answer can match when two requests of one instance in a
row have timed out unanswered. Its seed was never used for the requests
that timed out, so it still goes to exactly one Update.

FLR
===

The host raises ``flr_req[f]`` and holds it until the engine raises
``flr_done[f]``. It then lowers ``flr_req[f]`` and the engine lowers
``flr_done[f]`` in the next cycle. Instance f is in FLR from the cycle
``flr_req[f]`` rises until ``flr_done[f]`` falls. The engine registers
``flr_req`` once at its input, so every unit sees a rise or a fall one cycle
after the port, all units in the same cycle. An FLR of f:

- drops f's commands that have not started, without responses;
- ends f's running command without a response of its own;
- discards f's output blocks in the pipeline and in the output FIFO;
- ends a response of f that has started but not finished on the port with
  one beat with ``rsp_last`` high and status ABORTED (data zero). A response
  has started when a beat of it other than the last has entered the output
  stage of two beats behind the port, and it has finished when its last beat
  has. Beats of f already in that stage, at most two, are still delivered
  after ``flr_req[f]`` rises, so the port shows at most two more beats of the
  response and then the ABORTED beat, and a one-beat response in the stage
  is delivered with no ABORTED beat after it;
- cancels f's seed request (its answer is then late) and clears any seed
  buffer held for f;
- zeroes f's state and leaves f uninstantiated (also from failed).

Refusals of f that were queued before the FLR are still delivered. A command
for f that closes while f is in FLR is refused ABORTED. A command that closes
within 16 cycles of a rise or a fall of ``flr_req[f]`` may be treated as if it
had closed on either side. ``flr_done[f]`` rises within 64 cycles of
``flr_req[f]`` when ``rsp_ready`` is high, and otherwise within 64 cycles of
the ABORTED beat being taken. Other instances run on unaffected.

Reset and self-test
===================

``rst_n`` resets everything. After it is released the state store zeroes
all rows, and then the self-test runs through the real datapath:

1. one AES-256 block, the known answer of FIPS 197, appendix C.3;
2. on a reserved instance (33) with fixed seeds: instantiate with a
   personalization string, generate of 2 blocks, reseed with additional
   input, generate of 2 blocks with additional input.

Every response must be OK and every output block must equal its stored
constant. The reseed interval never applies to instance 33, so a rerun
passes whatever RESEED_INTERVAL holds. An instantiate of instance 33 starts
it afresh even from the failed state, and a double error in row 33 therefore
fails only the run that meets it. ``cmd_ready`` and ``seed_rsp_ready`` stay
low from reset until the self-test ends, and ``cmd_ready`` rises within 2,000
cycles of the release of ``rst_n``. ``reg_ready`` rises within four cycles of
the release of ``rst_n``.

When the self-test fails, ``kat_fail`` rises and stays high, an error event
with cause 1 and instance 33 is given, and every command that is not a
BAD_COMMAND is refused FAILED. Writing 1 to CTRL.KAT_RUN reruns the self-test
when the engine is idle (STATUS.IDLE) in the cycle after the write, and is
ignored otherwise. A command whose last beat is taken in that cycle makes the
engine busy. STATUS.IDLE rises two cycles after ``cmd_ready`` at the end of a
self-test. A read of STATUS taken in the cycle after a KAT_RUN write that
starts a rerun already shows SELFTEST_BUSY. During a rerun ``cmd_ready`` and
``seed_rsp_ready`` are low and instance states are kept. A rerun that passes
clears ``kat_fail``.

Errors
======

The state store keeps each instance's key and V under a SECDED code. A single
error is corrected and counted (ECC_SINGLE). A double error, found when a
pass reads the state, puts the instance in the failed state, answers its
command FAILED, counts ECC_DOUBLE and gives an error event with cause 2. A
seed taken for that command is cleared. Error events are one-cycle pulses on
``err_valid``, at most one per cycle.

Registers
=========

Registers are 32 bits at the byte addresses below. A read of an address not
listed returns zero, and a write to it is ignored. ``reg_ready`` is high out
of reset. A read returns its data on ``reg_rvalid`` exactly one cycle after it
is taken. A write takes effect in the cycle after it is taken. Statistics count
up by one per event, wrap at 2^32 and are cleared only by reset. The names
below are those of the register header.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - meaning
   * - 0x000
     - CTRL
     - W
     - 0
     - bit 0 KAT_RUN, write 1 to rerun the self-test (reads 0)
   * - 0x004
     - STATUS
     - R
     - 
     - bit 0 SELFTEST_BUSY, bit 1 SELFTEST_FAIL (``kat_fail``), bit 2 IDLE
       (no command held, no seed outstanding, no response beat waiting)
   * - 0x008
     - RESEED_INTERVAL_LO
     - RW
     - 0x00010000
     - reseed interval bits 31:0, in generate requests, held in a shadow
       until the next write of RESEED_INTERVAL_HI (a read returns the
       shadow)
   * - 0x00C
     - RESEED_INTERVAL_HI
     - RW
     - 0
     - reseed interval bits 47:32 in bits 15:0, a write makes both halves
       take effect together
   * - 0x010
     - SEED_TIMEOUT
     - RW
     - 4096
     - seed timeout in cycles, bits 15:0
   * - 0x040
     - CMDS
     - R
     - 0
     - commands taken
   * - 0x044
     - RSP_OK
     - R
     - 0
     - responses delivered with status OK (counted at the last beat)
   * - 0x048
     - RSP_BUSY
     - R
     - 0
     - responses delivered with status BUSY
   * - 0x04C
     - RSP_NOT_INST
     - R
     - 0
     - responses delivered with status NOT_INSTANTIATED
   * - 0x050
     - RSP_NO_ENTROPY
     - R
     - 0
     - responses delivered with status NO_ENTROPY
   * - 0x054
     - RSP_ABORTED
     - R
     - 0
     - responses delivered with status ABORTED
   * - 0x058
     - RSP_FAILED
     - R
     - 0
     - responses delivered with status FAILED
   * - 0x05C
     - RSP_BAD
     - R
     - 0
     - responses delivered with status BAD_COMMAND
   * - 0x060
     - BLOCKS
     - R
     - 0
     - data beats delivered (status OK, data)
   * - 0x064
     - SEEDS_USED
     - R
     - 0
     - seed buffers released by the sequencer, after their Update or after
       a double error
   * - 0x068
     - SEED_FAILS
     - R
     - 0
     - seed requests ended by a status other than OK or by the timeout
   * - 0x06C
     - SEED_LATE
     - R
     - 0
     - seed response beats dropped
   * - 0x070
     - ECC_SINGLE
     - R
     - 0
     - state reads with a corrected single error
   * - 0x074
     - ECC_DOUBLE
     - R
     - 0
     - state reads with a double error
   * - 0x078
     - DROPPED_BEATS
     - R
     - 0
     - command beats dropped without a command open
   * - 0x07C
     - FLRS
     - R
     - 0
     - FLRs finished (``flr_done`` rising)
   * - 0x100 + 4i
     - INST_STATUS(i)
     - R
     - 0
     - instance i (0 to 32): bits 1:0 state (0 uninstantiated, 1 ready,
       2 failed), bits 3:2 commands held (0 to 2)

The reseed interval is written low half first and then the high half, and a
write of RESEED_INTERVAL_LO alone leaves the interval in use unchanged.
Statistics of the self-test (instance 33) are not counted, except SEEDS_USED,
ECC_SINGLE and ECC_DOUBLE. A reseed interval of zero makes every generate
reseed. A seed timeout of zero ends a request in the cycle after it is sent.

Targets
=======

.. list-table::
   :header-rows: 1

   * - figure
     - target
   * - output, every instance issuing 256-block generates, no prediction
       resistance or additional input, 200,000 cycles
     - at least 121.6 bits per cycle
   * - output, one instance alone with its next command always queued
     - at least 112 bits per cycle
   * - engine idle, no reseed due: last command beat to first response beat
     - at most 64 cycles
   * - every instance busy: command starts of others before a waiting command
       starts
     - at most 33
   * - ``flr_req`` to ``flr_done``, ``rsp_ready`` high
     - at most 64 cycles

Unit interfaces
===============

The engine is seven units. Signals between units are named
``<source>_<destination>_<name>``. Every unit takes ``clk`` and the
synchronized reset ``rst_n``.

.. code::

    cmd -> cm_dcmd -> cm_dseq -> cm_daes (15 stages) -> cm_dseq -> cm_drsp -> rsp
             ^ |         |  ^                             |
    reg -----+ |         v  |                             +-> state writes
               |      cm_dstate                           +-> cm_dkat (raw blocks)
               +-- strings      cm_dseed <-> seed port
    cm_dkat -> cm_dcmd (test commands), cm_dseed (test seeds), cm_drsp (test responses)

Internally there are 34 instances: 0 to 32 from the port and 34th, number
33, for the self-test. Only ``cm_dkat`` issues commands for instance 33.

Command intake (cm_dcmd)
------------------------

Parses command beats, writes strings to the string store (one
``cm_ram_sp`` of 256 x 128, row ``3 * slot + beat``), holds two command
descriptors per instance, queues refusals (four entries) and holds the
register port and statistics.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``dcmd_dseq_pend``
     - out
     - 34
     - instance holds a command that has not started, and none of its
       commands is running
   * - ``dseq_dcmd_start_valid``, ``_instance``
     - in
     - 1, 6
     - start the waiting head command of the instance
   * - ``dcmd_dseq_desc_valid``
     - out
     - 1
     - one cycle after a start, with the descriptor below
   * - ``dcmd_dseq_desc_op``, ``_tag``, ``_count``, ``_pr``, ``_str``, ``_slot``
     - out
     - 3, 8, 9, 1, 1, 7
     - the started command; count 256 is 9'h100
   * - ``dseq_dcmd_done_valid``, ``_instance``
     - in
     - 1, 6
     - the running command of the instance has ended, free its slot and string
   * - ``dseq_dcmd_str_valid``, ``_slot``, ``_beat``
     - in
     - 1, 7, 2
     - read one string beat; always taken
   * - ``dcmd_dseq_str_data``
     - out
     - 128
     - the beat, valid exactly one cycle after the read
   * - ``dcmd_drsp_valid``, ``drsp_dcmd_ready``
     - out, in
     - 1
     - refusal queue head
   * - ``dcmd_drsp_instance``, ``_tag``, ``_status``
     - out
     - 6, 8, 3
     - the refusal
   * - ``dcmd_interval``, ``dcmd_seed_timeout``
     - out
     - 48, 16
     - register values
   * - ``dcmd_kat_run``
     - out
     - 1
     - pulse, a write of CTRL.KAT_RUN
   * - ``dcmd_idle``
     - out
     - 1
     - no command held or being checked, no port beat with ``cmd_eop`` taken
       in this cycle, and no refusal queued
   * - ``dcmd_flr_done``
     - out
     - 33
     - f holds no command while ``flr_req[f]`` is high
   * - ``dkat_dcmd_valid``, ``dcmd_dkat_ready``, ``dkat_dcmd_data``, ``_sop``, ``_eop``
     - in/out
     - 1, 1, 128, 1, 1
     - test command beats, taken instead of the port while ``dkat_busy``

The register block takes event pulses: ``drsp_stat_valid`` with
``drsp_stat_status`` and ``drsp_stat_block``, ``dseed_stat_used``,
``dseed_stat_fail``, ``dseed_stat_late``, ``dstate_stat_single``,
``dstate_stat_double``, and ``flr_done`` rises from the top. It reads
``dseq_inst_state`` (34 x 2 bits), ``dkat_busy``, ``dkat_fail`` and the idle
inputs.

We keep one parser for the command port and one for the test commands, so a
command left open on the port when a self-test starts carries on after it.
A parser writes the string beats of a command as they arrive, and a command
is checked in the cycle after its last beat is taken. Outcomes, including
BUSY, are judged at that check. A rerun started in the cycle of the last beat
would already be running at the check, so ``dcmd_idle`` is low in that cycle.
A descriptor is written when the command is taken, a start reads it one cycle
later, and a done frees the running position of the instance, so the waiting
command becomes the head. A done for an instance that holds no command is
ignored. While ``flr_req[f]`` is high, f holds no command.

String slots
^^^^^^^^^^^^

The string store has 70 slots of three rows. At reset, instance i owns slots
2i and 2i + 1, the command port owns slot 68 and the test source owns slot
69. A source writes the string of its open command into its own slot, because
at the first beat the instance may still hold two commands whose strings the
sequencer can read. When a command is taken, the source's slot becomes the
command's slot, and the slot of the position it fills becomes the source's
new slot. Slots therefore move between instances, and the sequencer must
read a string with the slot of its descriptor (``dcmd_dseq_desc_slot``). A
slot given to a source is free, because its command has ended and the
sequencer has read its string for the last time. After an FLR of f, the
slots of f go to a source only when a later command of f is taken, which is
after the sequencer has ended f's running command.

A sequencer read in the same cycle as a string beat wins, and the beat is
held back with ``cmd_ready`` (or ``dcmd_dkat_ready``) low. A row written by a
command's last beat is readable before the command can start.

Test commands
^^^^^^^^^^^^^

Test commands are taken for instance 33 whatever their instance field. Only
the format check of section "Command checks" applies to them, because the
self-test must run while an old failure stands. Instead of a BUSY refusal,
``dcmd_dkat_ready`` stays low at the first beat of a test command while
instance 33 holds two commands, counting one still being checked. A test
command that fails the format check is dropped without a response.

``cmd_ready`` stays low from reset until the first self-test has ended
(``dkat_busy`` has risen and fallen).

Registers
^^^^^^^^^

``reg_ready`` rises in the first cycle after the unit leaves reset. Event pulses are registered before they are counted, so a
read taken in the second cycle after a pulse is the first to show it (the
third cycle for FLRS). FLRS adds the number of ``flr_done`` bits that rose in
one cycle.

Sequencer (cm_dseq)
-------------------

Starts commands round robin, keeps each instance's phase, reseed counter and
state (uninstantiated, ready, failed), loads passes, and issues blocks to the
AES pipeline from two lanes: lane U for update-only passes and raw self-test
blocks, lane O for generate passes and one-beat responses (the output
sequences). Lane U has priority, but the three update blocks that end a
generate go ahead of it once lane O has issued the last output block of the
pass. Lane O issues an output block only with a FIFO credit (32 at reset, one
back per ``drsp_dseq_free``). It collects the pipeline output: output items go
to ``cm_drsp``, update blocks are XORed with their data and written to the
state store, raw blocks go to ``cm_dkat``.
Blocks of an instance whose FLR started after they were issued are dropped at
the output.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``dseq_dstate_rd_valid``, ``dstate_dseq_rd_ready``
     - out, in
     - 1
     - state read request
   * - ``dseq_dstate_rd_row``
     - out
     - 6
     - row 0 to 33
   * - ``dstate_dseq_rd_valid``
     - in
     - 1
     - read data, exactly two cycles after the request is taken
   * - ``dstate_dseq_rd_key``, ``_v``, ``_double``
     - in
     - 256, 128, 1
     - corrected key and V, double error found
   * - ``dseq_dstate_wr_valid``, ``_row``, ``_key``, ``_v``
     - out
     - 1, 6, 256, 128
     - state write, always taken; a read in the same cycle waits
   * - ``dseq_daes_valid``, ``_key``, ``_block``, ``_meta``
     - out
     - 1, 256, 128, ``CM_DRBG_META_W``
     - one block into the pipeline
   * - ``daes_dseq_valid``, ``_block``, ``_meta``
     - in
     - 1, 128, ``CM_DRBG_META_W``
     - the encrypted block, ``CM_DRBG_AES_LAT`` cycles later, meta unchanged
   * - ``dseq_dseed_req_valid``, ``_instance``
     - out
     - 1, 6
     - the instance wants a seed; always taken
   * - ``dseed_dseq_done_valid``, ``_instance``, ``_ok``, ``_buf``
     - in
     - 1, 6, 1, 2
     - the instance's seed is in buffer ``buf`` (ok), or failed
   * - ``dseq_dseed_sel``
     - out
     - 2
     - buffer shown on ``dseed_dseq_seed``
   * - ``dseed_dseq_seed``
     - in
     - 384
     - seed of the selected buffer
   * - ``dseq_dseed_rel_valid``, ``_buf``
     - out
     - 1, 2
     - the seed was taken by its Update, clear the buffer
   * - ``dseq_drsp_valid``, ``_data``, ``_instance``, ``_tag``, ``_last``, ``_status``, ``_block``
     - out
     - 1, 128, 6, 8, 1, 3, 1
     - one FIFO entry, always taken (a credit was held); ``block`` marks an
       output block, as against a one-beat response
   * - ``drsp_dseq_free``
     - in
     - 1
     - one FIFO entry left, delivered or discarded
   * - ``dkat_dseq_valid``, ``dseq_dkat_ready``, ``dkat_dseq_key``, ``_block``
     - in/out
     - 1, 1, 256, 128
     - raw self-test block
   * - ``dseq_dkat_valid``, ``_block``
     - out
     - 1, 128
     - encrypted raw block
   * - ``dseq_inst_state``
     - out
     - 68
     - state of each instance, 2 bits
   * - ``dseq_idle``
     - out
     - 1
     - no command running and no block in the pipeline
   * - ``dseq_flr_done``
     - out
     - 33
     - f's running command ended, f's blocks out of the pipeline, f's state
       zeroed
   * - ``dseq_err_valid``, ``_instance``
     - out
     - 1, 6
     - double error found on a state read

We keep each instance's phase in flops and move it along as a command runs:
started, waiting for a seed, waiting for the loader, loading, and running in
a lane or in the pipeline. Exactly one part of the sequencer owns an instance
in each phase. A command starts round robin among the instances with
``dcmd_dseq_pend`` set that are idle and owe no zero write. Its descriptor is
decoded two cycles after the start, and the reseed counter is compared with
``dcmd_interval`` as the descriptor arrives.

A pass is loaded into the shadow context of its lane while the active
context issues, so passes of a lane follow each other without a gap. The
next pass of the same instance is loaded only after the previous one has
written the state, about 20 cycles after its last block. An instantiate and
a reseed answer OK through a status item in lane O after their Update is
written, and an uninstantiate answers OK after its zero write.

Port behaviour that the other units rely on:

- Strings are read with ``dseq_dcmd_str_slot`` = ``dcmd_dseq_desc_slot``,
  the whole slot of the descriptor, because the intake moves slots between
  instances.
- ``dseq_dseed_sel`` stays on the seed's buffer for the whole load, and
  ``dseed_dseq_seed`` must follow it in the same cycle. The seed is 384 bits
  with its first beat in bits 383:256, like a string.
- The key written to the state store and given to the pipeline holds the
  first 16 bytes of the Update output in bits 255:128, and its first byte in
  bits 255:248.
- ``dseq_dstate_rd_valid`` stays high, with its row, until the read is
  taken.
- ``dseq_dkat_ready`` is low while an update pass holds lane U. Raw blocks
  go ahead of lane O.
- The end of a generate on ``dseq_dcmd_done_valid`` comes at most four
  cycles after its last output entry on ``dseq_drsp_valid``, and one cycle
  later for each raw block taken in between.
- ``dseq_idle`` is registered. It is high when no command runs, no pass is
  loaded, no zero write is owed and no block is in the pipeline.
- ``dseq_err_valid`` follows the end of the load that met the double error
  by one cycle, together with the release of its seed buffer, if any.

The meta word (``CM_DRBG_META_W`` = 154) is carried unchanged by the
pipeline. Its fields, from bit 0:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 5:0
     - instance (33 for raw blocks)
   * - 6
     - lane, 1 for lane O
   * - 8:7
     - item: 0 output block, 1 update block, 2 status item, 3 raw block
   * - 10:9
     - update block index, 0 to 2
   * - 11
     - last block of a response
   * - 19:12
     - tag
   * - 22:20
     - status of a status item
   * - 25:23
     - pass kind: instantiate, reseed, reseed of a generate, Update(A) ahead
       of a generate, generate, status item
   * - 153:26
     - the 128 bits of Update data that the collector XORs into an update
       block

FLR in the sequencer
^^^^^^^^^^^^^^^^^^^^

From the cycle ``flr_req[f]`` rises we start, issue and load nothing for f.
In that cycle and every later one of the FLR, ``dseq_dcmd_start_valid``,
``dseq_dseed_req_valid``, ``dseq_dcmd_done_valid`` and ``dseq_drsp_valid``
are held low for f, so these four outputs and ``dseq_flr_done`` depend on
``flr_req`` through logic. An output item of f that is dropped this way, or
dropped at the pipeline output, gives its credit back inside the sequencer
and is never reported on ``drsp_dseq_free``.

Items of f that leave the pipeline while f is in FLR are dropped, and
``dseq_flr_done[f]`` waits until no block of f is left in the pipeline and
f's row has been written to zero. Nothing issued before an FLR can therefore
get through after it, however close two FLRs of f come. The zero writes of
all instances share the write port with the pass writes, which go first, so
33 FLRs at once end within about 40 cycles.

The sequencer never releases a seed buffer of an instance whose FLR has
started, and it ignores a seed answer for an instance that is not waiting
for one. ``cm_dseed`` clears and frees f's buffer itself. A load that an FLR
ended may still read up to three string beats of f's slot after the FLR has
started, and their data is not used.

AES pipeline (cm_daes)
----------------------

AES-256 encryption of one block per cycle, one round per stage. The input
register does the first AddRoundKey, and stages 1 to 14 do rounds 1 to 14,
each with its round key expanded beside it from the key carried along, so
every block can use its own key. The output is registered, and
``CM_DRBG_AES_LAT`` is 15. The meta word is carried unchanged. The pipeline
never stalls.

The block and the key follow the byte order of FIPS 197, with byte 0 of the
state in bits 127:120 and byte 0 of the key in bits 255:248. Round key 0 is
``key[255:128]`` and round key 1 is ``key[127:0]``.

Every stage register holds the block and a 256-bit window of the expanded
key. The window of stage r holds round keys r - 1 and r, and the key step
beside round r + 1 computes round key r + 1 from it. The register of round
14 is the output register, so the input register and the 14 round stages
give the 15 cycles. Only the valid bits are reset.

The S-box is a constant table of 256 entries, generated with the self-test
constants. The last round has no MixColumns. The round path is one S-box,
MixColumns and AddRoundKey, and the key step runs beside it with one S-box
and up to four XORs.

State store (cm_dstate)
-----------------------

34 rows of key and V, each as six 64-bit words under a (72,64) SECDED code,
in two ``cm_ram_sp`` of 64 x 256 (one fakeram7_64x256 macro each). At reset
it writes every row to zero with valid check bits (``dstate_init_done``
rises after). A write wins over a read in the same cycle.

Row r sits at address r of both RAMs. Words 0 and 1 hold V and words 2 to 5
the key, low bits first. Word w is placed in RAM w / 3 at bit 72 * (w % 3),
with the data in its low 64 bits, the seven Hamming check bits above them
and the overall parity bit on top. The top 40 bits of each RAM row are
written zero and never read.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``dstate_init_done``
     - out
     - 1
     - all 64 rows zeroed, stays high until reset
   * - ``dstate_stat_single``
     - out
     - 1
     - pulse with the read data, a single error was corrected and no word
       had a double error
   * - ``dstate_stat_double``
     - out
     - 1
     - pulse with the read data, some word had a double error

The zeroing takes 64 cycles, and ``dstate_dseq_rd_ready`` stays low until it
ends. A sequencer write during the zeroing is still taken and holds the
zeroing back for that cycle. The read address goes to the RAMs in the cycle
the read is taken, the decoders work on the macro output in the next cycle,
and the result is registered, so the data is shown exactly two cycles after
the read was taken. A read with a double error in any word shows a zero key
and V together with ``dstate_dseq_rd_double``, and counts only as a double
error even when other words had single errors.

A testbench injects errors by flipping bits of the macro models at
``<instance>.g_ram[m].u_ram.g_macro_64x256.u_macro.mem[row]``, where m is the
RAM (0 or 1) and the row is the instance. Nothing in
the design itself can corrupt a row.

Seed fetch (cm_dseed)
---------------------

Keeps a want bit per instance, sends requests round robin while a buffer is
free (reserving it), keeps each instance's generation bit and timeout, checks
answers, fills the buffer, and reports each request's end to the sequencer.
Requests of instance 33 go to ``cm_dkat`` instead of the port
(``dseed_dkat_req_valid``, ``_gen``), and its answers come back on
``dkat_dseed_valid``, ``_data``, ``_last``, ``_status``, ``_gen``.
``dseed_flr_done[f]``: f's request cancelled and its buffer cleared.

Each buffer holds one request from the time it is picked until its seed is
released or its failure is reported. A request cancelled by an FLR keeps its
buffer until the source is done with it.

.. list-table::
   :header-rows: 1

   * - buffer state
     - meaning
   * - free
     - zero, can be picked
   * - wait
     - picked for a request that sits in the output register
   * - open
     - request sent, its timer runs and its beats are written
   * - ended
     - seed complete or request failed, end not yet reported
   * - full
     - seed reported, held until the sequencer releases it
   * - cancelled
     - zero, request cancelled by an FLR while in the output register
   * - draining
     - zero, cancelled request sent, its timer runs and its beats are dropped

A request is picked round robin among the instances whose want bit is set
and that have no request outstanding, when a buffer is free and the output
register is empty or being taken. A buffer in any state but free and full
counts as a request outstanding for its instance. The picked instance's want
bit is cleared and its generation bit flips. A request for instance 33 is
given to the self-test on ``dseed_dkat_req_valid`` for one cycle and counts
as sent in that cycle.

Answer beats are registered before they are judged. A beat is taken into a
buffer when the buffer is open, its instance and generation bit match, and
the instance is not in FLR. Port beats never match instance 33, and self-test
beats are taken only while ``dkat_busy`` is high. Every port beat that is not
taken pulses ``dseed_stat_late``, the beats of a draining buffer's answer
included. Self-test beats are never counted. The first beat goes to bits
383:256 of the seed and the third to bits 127:0.

The timer is loaded with ``dcmd_seed_timeout`` when the request is taken and
counts down once per cycle. A last beat judged in the cycle the timer reads
zero still completes the seed, and otherwise the request fails in that cycle.
A last beat taken on the port within SEED_TIMEOUT cycles of the request is
therefore always in time.

Requests of instance 33 have no timeout, because SEED_TIMEOUT may be as
small as zero while the self-test answers a few cycles after the request,
and ``cm_dkat`` has a time limit of its own. Such a request fails instead in
a cycle in which ``dkat_busy`` is low and no beat completes it, so a run that
ends before its answer does not keep the buffer.

A request fails on a beat with a status other than OK, on the timeout, and on
an answer of the wrong shape. The wrong shape is a last beat as first or
second beat, or a third beat without ``seed_rsp_last``. In each case the
buffer is zeroed at once, later beats of the answer are late, the end is
reported with ``dseed_dseq_done_ok`` low, and ``dseed_stat_fail`` pulses with
the report (never for instance 33). A failed buffer is free again in the
cycle its end is reported.

Ends are reported one per cycle, lowest buffer first, on registered outputs.
A completed seed is reported with its buffer and stays there until
``dseq_dseed_rel_valid`` names the buffer, which zeroes it, frees it and
pulses ``dseed_stat_used``. A release of a buffer that is not full is
ignored, whether the buffer is free or reserved for another request.

An FLR of f clears f's want bit and reports no end for f's request. In the
first cycle of the FLR, every buffer of f is zeroed and changes state as
below.

.. list-table::
   :header-rows: 1

   * - state
     - state after the first FLR cycle
   * - wait
     - cancelled, or draining when the request is taken in that cycle
   * - open
     - draining, or free when a last beat of the answer is judged in that
       cycle or the timer reads zero
   * - ended, full
     - free

A cancelled or draining buffer keeps its state through a later FLR of f.
A cancelled request is still sent, because valid must stay up, and becomes
draining with its timer loaded when it is taken. A draining buffer is freed
when a beat with f's instance, the request's generation bit and
``seed_rsp_last`` high is judged, whatever its status, or when its timer
reads zero. Until then f has a request outstanding and sends no other, so
the limits of section "Seeds" hold at the port. The generation bit is kept,
so a late answer to the cancelled request cannot match f's next one.

The sequencer releases a seed of f no later than the first cycle of the FLR.
A release in that cycle is the same free as the FLR's and pulses
``dseed_stat_used``. The buffer can be picked again only from the next
cycle, so a release meant for f cannot reach it once it has another owner.

``dseed_flr_done[f]`` is high while ``flr_req[f]`` is high and f has no want
bit and no buffer in the wait, open, ended or full state. It does not wait
for a cancelled or draining buffer, which holds nothing of f.

``dseed_idle`` is high when no want bit is set, no request is in the output
register and every buffer is free. A cancelled or draining buffer therefore
keeps STATUS.IDLE low until its answer has ended or it has timed out.
``seed_rsp_ready`` is high from the cycle after reset except while
``dkat_busy`` is high.

Response (cm_drsp)
------------------

A FIFO of 32 entries of {data, instance, tag, last, status}, the refusal
queue of ``cm_dcmd``, and the response port. A refusal goes out only between
responses. On an FLR of f it marks f's entries as discarded, drops them when
they reach the head, and ends a response of f already started with the
ABORTED beat. Entries of instance 33 go to ``cm_dkat`` (``drsp_dkat_valid``,
``_data``, ``_last``, ``_status``) and never reach the port.
``drsp_flr_done[f]``: no entry of f can reach the port and the ABORTED beat,
if owed, was taken.

The sequencer pushes the entries of one response back to back, with no entry
of another response between them, and never pushes status ABORTED. An entry
pushed while ``flr_req`` of its instance is high is discarded at once. The
head leaves the FIFO in every cycle in which it is discarded, belongs to
instance 33, or moves into the output stage, and ``drsp_dseq_free`` pulses in
the cycle after it leaves. Entries of instance 33 leave at one per cycle and
``drsp_dkat_valid`` follows one cycle later, with no backpressure.

The output stage holds two beats, so the ``rsp_*`` outputs come from flops
and the head moves on in every cycle in which ``rsp_ready`` is high. A beat
in the output stage is never withdrawn. A beat of f that reached the stage
before the FLR is still delivered, and ``drsp_flr_done[f]`` waits until it is
taken. A response has started once its first beat is in the output stage, and
its ABORTED beat follows that beat there.

At a response boundary, with both a refusal and a FIFO response ready, the
two sides take turns. A refusal therefore waits for at most one response.

``drsp_stat_valid`` and ``drsp_stat_status`` pulse one cycle after a last
beat is taken at the port, refusals and ABORTED beats included.
``drsp_stat_block`` pulses one cycle after a taken beat that carries an
output block (``dseq_drsp_block``). Self-test entries give no
statistics. ``drsp_idle`` is high when the FIFO and the output stage are
empty, no response is partly sent and no refusal is offered.

Self-test (cm_dkat)
-------------------

Runs the sequence of section "Reset and self-test" after ``dstate_init_done``
and on ``dcmd_kat_run``, drives ``dkat_busy`` while it runs, and compares
every result with the constants of ``cm_drbg_kat.vh``. It gives
``dkat_fail`` and the error event of cause 1.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``dstate_init_done``
     - in
     - 1
     - the state store has zeroed every row
   * - ``dcmd_kat_run``, ``engine_idle``
     - in
     - 1, 1
     - rerun request, taken only while the engine is idle and no run is
       going on
   * - ``dkat_busy``
     - out
     - 1
     - high from reset, and from the cycle after a rerun request is taken,
       until the run ends
   * - ``dkat_fail``
     - out
     - 1
     - verdict of the last run that ended
   * - ``dkat_err_valid``
     - out
     - 1
     - one-cycle pulse at the end of a failed run

A run has these steps, each started when the previous one has ended. The
test commands are for instance 33, and their tag is the step number.

.. list-table::
   :header-rows: 1

   * - step
     - sent
     - seed answered
     - expected
   * - raw block
     - FIPS 197 C.3 key and block on ``dkat_dseq``
     - none
     - the C.3 cipher block on ``dseq_dkat``
   * - 0, instantiate
     - opcode 1, string ``CM_DRBG_KAT_PERS``
     - ``CM_DRBG_KAT_SEED1``
     - one beat, OK and last
   * - 1, generate
     - opcode 3, count 2, no string
     - none
     - two beats ``CM_DRBG_KAT_GEN1``, OK, last on the second
   * - 2, reseed
     - opcode 2, string ``CM_DRBG_KAT_ADD1``
     - ``CM_DRBG_KAT_SEED2``
     - one beat, OK and last
   * - 3, generate
     - opcode 3, count 2, string ``CM_DRBG_KAT_ADD2``
     - none
     - two beats ``CM_DRBG_KAT_GEN2``, OK, last on the second

The strings and seeds are byte patterns, and the generator of
``cm_drbg_kat.vh`` computes the expected blocks with a CTR_DRBG of its own on
Python's AES-256. The data of a beat without a block is not compared.

The raw block is offered until ``dseq_dkat_ready`` takes it. Command beats
follow the valid and ready rule of the command port. Responses on
``drsp_dkat`` and raw results on ``dseq_dkat`` have no ready and are always
taken. A response beat or a raw result that arrives while no step waits for
it fails the run.

``dseed_dkat_req_valid`` is a one-cycle pulse for each request, and
``cm_dseed`` takes every answer beat. The answer starts in the cycle after
the request and is three beats in consecutive cycles, with status OK, the
request's generation bit and ``dkat_dseed_last`` on the third. Only the first
request of the instantiate step and the first of the reseed step get a seed.
Any other request, also one made while no run is going on, is answered with
one EMPTY beat, and it fails a run in progress.

In the first cycle with ``dkat_busy`` low after a run, ``dkat_fail`` shows
the run's verdict and a failed run gives ``dkat_err_valid``. During a rerun
``dkat_fail`` keeps the previous verdict. A run that has not ended 1,500 cycles after it
started fails and ends. After reset these cycles count from the release of
the reset, the state store zeroing included, so ``cmd_ready`` still rises
within 2,000 cycles when a response never comes.

The other units must keep to these rules for the self-test to pass:

- ``cm_dcmd`` takes the test commands while ``dkat_fail`` is high, because a
  rerun after a failed run would otherwise be refused FAILED and never pass.
- ``cm_dseq`` never reseeds instance 33 for the reseed interval, because
  the run expects exactly two seed requests (with RESEED_INTERVAL at zero
  every generate would reseed).
- ``cm_dseq`` never answers FAILED to an instantiate of instance 33,
  because a run that met a double error would otherwise fail every later
  run.
- ``cm_dcmd`` drops a test command that is still open when ``dkat_busy``
  falls, which happens only when the time limit ends a run.
