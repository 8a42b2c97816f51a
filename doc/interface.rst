=========================
Chamomile-EP interface
=========================

Chamomile-EP is one SR-IOV endpoint behind the 128-bit transaction layer of a
PCIe Gen4 x4 controller. It serves function 0 (the PF) and functions 1 to 32
(the VFs), conditions four raw noise sources with SHA-256 and hands the result
to per-function pools. Guests read entropy with held MMIO reads of an entropy
window. Everything runs on one clock, ``clk`` at 480 MHz, shared with the
controller interface.

This document fixes what is seen at the ports and registers. Section
"Unit interfaces" fixes the boundaries between units inside the block.

Top-level ports
===============

All ports are synchronous to the rising edge of ``clk`` except ``rst_n``.
A transfer happens on a cycle where valid and ready are both high. Valid,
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
   * - ``rx_valid``, ``rx_ready``
     - in, out
     - 1
     - RX beat handshake
   * - ``rx_sop``, ``rx_eop``
     - in
     - 1
     - first and last beat of a TLP
   * - ``rx_data``
     - in
     - 128
     - RX beat
   * - ``rx_func``
     - in
     - 6
     - target function of the TLP, valid with every beat of it
   * - ``rx_np_ok``
     - out
     - 1
     - the block can take non-posted requests
   * - ``tx_valid``, ``tx_ready``
     - out, in
     - 1
     - TX beat handshake
   * - ``tx_sop``, ``tx_eop``, ``tx_data``
     - out
     - 1, 1, 128
     - TX beat
   * - ``cred_ph_limit``, ``cred_nph_limit``, ``cred_cplh_limit``
     - in
     - 8 each
     - header credit limits (posted, non-posted, completion)
   * - ``cred_pd_limit``, ``cred_npd_limit``, ``cred_cpld_limit``
     - in
     - 12 each
     - data credit limits
   * - ``cred_ph_inf`` ... ``cred_cpld_inf``
     - in
     - 1 each
     - the limit of that type is infinite
   * - ``flr_req``
     - in
     - 33
     - FLR request per function, level
   * - ``flr_done``
     - out
     - 33
     - FLR finished per function, level
   * - ``bus_master_en``, ``msix_en``, ``msix_fmask``, ``ats_en``
     - in
     - 33 each
     - per-function command and capability bits
   * - ``vf_enable``, ``num_vfs``
     - in
     - 1, 6
     - SR-IOV VF Enable and NumVFs
   * - ``pf_rid``, ``first_vf_offset``, ``vf_stride``
     - in
     - 16 each
     - PF requester ID and the SR-IOV routing fields
   * - ``err_valid``, ``err_ready``
     - out, in
     - 1
     - error-report handshake
   * - ``err_func``, ``err_type``
     - out
     - 6, 3
     - function and type of the error
   * - ``err_hdr_valid``, ``err_overflow``
     - out
     - 1, 1
     - the record carries a header log; the record stands for errors whose
       headers were dropped
   * - ``err_hdr``
     - out
     - 128
     - header log, in header-beat format
   * - ``src_bit``, ``src_valid``
     - in
     - 4, 4
     - raw noise sample and its valid, one per source
   * - ``seed_req_valid``, ``seed_req_ready``
     - in, out
     - 1
     - seed request handshake
   * - ``seed_req_instance``
     - in
     - 6
     - function whose pool is to give the seed
   * - ``seed_req_gen``
     - in
     - 1
     - generation bit of the request
   * - ``seed_rsp_valid``, ``seed_rsp_ready``
     - out, in
     - 1
     - seed answer beat handshake
   * - ``seed_rsp_instance``, ``seed_rsp_gen``
     - out
     - 6, 1
     - function and generation bit of the request answered
   * - ``seed_rsp_data``
     - out
     - 128
     - seed beat, zero on a beat without data
   * - ``seed_rsp_last``
     - out
     - 1
     - last beat of an answer
   * - ``seed_rsp_status``
     - out
     - 2
     - 0 OK, 1 EMPTY, 2 UNHEALTHY, 3 RESET, the same on every beat of an
       answer

Beats
-----

A TLP is a header beat followed by its data beats. The header beat holds DW0
in bits 31:0, DW1 in bits 63:32, DW2 in bits 95:64 and DW3 in bits 127:96. A
3-DW header leaves bits 127:96 zero. Fields inside a header DW follow the Base
Specification numbering, so Fmt is in bits 31:29 of DW0. Data starts in the
next beat with the first payload DW in bits 31:0. Payload bytes are little
endian: the byte at the lowest address is in bits 7:0 of its DW. The last
beat of a TLP may be partly filled, and its unused DWs are zero on TX and
ignored on RX.

TLP prefixes reach the block in a beat of their own ahead of the header beat.
The prefix beat carries ``rx_sop`` and holds up to four End-End prefixes,
the first in bits 31:0, each one DW with Fmt 100 in its bits 31:29, and its
unused DWs are zero. Local prefixes end in the controller. The block
supports no prefix and never sends one.

On TX, once ``tx_sop`` has been presented the beats of that TLP follow with
``tx_valid`` high until ``tx_eop``. ``tx_ready`` may stall any beat. The
controller sends TLPs in the order it accepts them.

On RX, ``rx_valid`` may be low between the beats of a TLP. ``rx_ready`` is
low during reset. After ``rst_n`` is released, the block builds its
requester-ID table and then raises ``rx_ready`` and ``rx_np_ok``, within 40
cycles. From then on ``rx_ready`` drops only for stalls of at most 8 cycles,
and never because TX is stalled.

rx_np_ok
--------

``rx_np_ok`` low means the block will take no further non-posted request
(memory reads and every other non-posted type). The controller samples it
before it starts a TLP and may already have committed up to two non-posted
TLPs, so the block accepts up to two non-posted TLPs whose header beat is
taken in or after the first cycle in which ``rx_np_ok`` is low. Posted
requests and completions always flow while ``rx_np_ok`` is low.

Credits
-------

The ``cred_*_limit`` inputs are the credit limits of the PCIe flow-control
rules, counted modulo 256 for headers and 4,096 for data. One data credit is
4 DW. The block keeps a consumed count per type, starting at zero when reset
ends, and starts a TLP only when ``(limit - (consumed + required)) mod 2^n``
is at most ``2^(n-1)``, or the type's ``_inf`` flag is set. The controller
must count its limits from the same point, as it does after link reset.
Limits only move forward and may change in any cycle.

Sideband
--------

``bus_master_en``, ``msix_en``, ``msix_fmask``, ``ats_en`` and ``vf_enable``
may change in any cycle. ``num_vfs``, ``pf_rid``, ``first_vf_offset`` and
``vf_stride`` change only while VF Enable is clear or before the first TLP.

The requester ID of function f is ``pf_rid`` for f = 0 and
``pf_rid + first_vf_offset + (f - 1) * vf_stride`` (modulo 2^16) for a VF. It
is used as the completer ID of the function's completions and as the
requester ID of its requests. The table is rebuilt within 40 cycles of a
change.

A VF f exists while ``vf_enable`` is set and ``f <= num_vfs``.

FLR: the controller raises ``flr_req[f]`` and holds it until the block raises
``flr_done[f]``. It then lowers ``flr_req[f]`` and the block lowers
``flr_done[f]`` in the next cycle. ``flr_done[f]`` rises at most 4,000 cycles
after ``flr_req[f]``. A request of f that arrives within 16 cycles of a rise
or fall of ``flr_req[f]`` may be answered as if it had arrived on either
side of that edge.

Error reports
-------------

Each record is one transfer on the error port. A record with
``err_hdr_valid`` carries the header of the TLP that caused it. A record with
``err_overflow`` stands for one or more errors of that function and type whose
records did not fit in the queue. It never carries a header log. Internal
errors have neither flag.

.. list-table::
   :header-rows: 1

   * - err_type
     - name
     - raised by
   * - 0
     - unsupported request
     - RX decode
   * - 1
     - completer abort
     - RX decode
   * - 2
     - poisoned TLP received
     - RX decode
   * - 3
     - malformed TLP
     - RX decode
   * - 4
     - unexpected completion
     - translation cache
   * - 5
     - corrected internal error
     - pool manager (double-error word dropped)
   * - 6
     - uncorrectable internal error
     - conditioner (known-answer test failed), always for function 0

The queue holds 4 records. When it is full, an error sets a pending bit for
its function and type, and its header is dropped. Pending bits exist for
functions 0 to 32, and an error of a function above 32 sets the PF's bit. When space frees, one
overflow record is sent for each pending bit, lowest function first and then
lowest type, after the records already queued. While the queue has room,
overflow records enter it ahead of new errors, one per cycle. The controller
maps types to AER status and severity.

Noise sources
-------------

``src_bit[s]`` is a raw sample of source s and counts only in a cycle with
``src_valid[s]`` high. A source may give a sample every cycle. After
``rst_n`` rises, samples count from the one taken at the third rising edge of
``clk``.

TLPs
====

TLPs taken
----------

.. list-table::
   :header-rows: 1

   * - TLP
     - Fmt/Type
     - use
   * - MRd
     - 000/00000, 001/00000
     - register, entropy window, MSI-X table and PBA reads
   * - MWr
     - 010/00000, 011/00000
     - register and MSI-X writes
   * - CplD, Cpl
     - 010/01010, 000/01010
     - translation completions, passed to the translation cache
   * - Msg with data, routed by ID, code 01h
     - 011/10010
     - ATS invalidate request, passed to the translation cache

Every other Fmt/Type is unsupported, and so is every TLP prefix.
A translation completion of more than 32 DW is malformed.

TLPs made
---------

.. list-table::
   :header-rows: 1

   * - TLP
     - fields
   * - CplD
     - 3-DW header, completer ID = the function's requester ID, status SC,
       BCM 0, byte count and lower address from the request, requester ID,
       tag (10 bits, T9 and T8 in DW0), TC and attributes copied
   * - Cpl
     - as CplD without data, status UR or CA
   * - MWr
     - 3-DW header below 4 GiB, 4-DW above; AT translated (10b) for ring data
       when ATS is on, untranslated otherwise; write-backs and MSI-X
       messages untranslated; No Snoop, Relaxed Ordering, T9 and T8 clear
   * - translation request
     - MRd, 4-DW header, AT 01b, length two DW per translation, tag
       {generation, slot} in bits 7:0
   * - invalidate completion
     - Msg, 4-DW header routed by ID (001/10010), Length 0, code 02h,
       requester ID of the function, DW2 bits 31:16 the translation agent's
       ID, bits 2:0 the completion count, DW3 the ITag vector

Byte count and lower address follow the Base Specification rules from the
request's length and byte enables. A register read returns whole DWs.
Completions and memory writes have TH, LN, TD and EP clear, and completions
have AT 00b. The completer ID of a Cpl for a function that does not exist or
is in FLR may hold any value.

BAR map and registers
=====================

Each function has one 64-bit memory BAR0 aligned to its size, so the low
address bits are the offset. The PF BAR0 is 64 KiB and a VF BAR0 16 KiB.

.. list-table::
   :header-rows: 1

   * - offset
     - region
     - access rule (else completer abort)
   * - 0x0000
     - function registers
     - 1 or 2 DW
   * - 0x1000
     - entropy window
     - reads of 1 to 16 DW inside the window, no writes
   * - 0x2000
     - MSI-X table
     - 1 DW or 2 DW with all byte enables set
   * - 0x3000
     - MSI-X PBA
     - as the table
   * - 0x4000 to 0xFFFF
     - PF global registers (PF only)
     - 1 or 2 DW

Reserved bits read 0 and ignore writes. A write to an RO register or field is
ignored, and no error is reported. An offset with no register is
unmapped and answered with UR. In a 2-DW access each DW goes to its own
register. A write updates only bytes whose byte enable is set. Counters are
32 bits and wrap.

Function registers (every function)
-----------------------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - FN_ID
     - RO
     - \-
     - 5:0 function number, 31:16 requester ID
   * - 0x0004
     - FN_LEVEL
     - RO
     - 0
     - 9:0 words in the function's pool
   * - 0x0008
     - FN_DED
     - RO
     - 0
     - double-error words dropped from the pool
   * - 0x000C
     - FN_WORDS
     - RO
     - 0
     - words granted from the pool, ring grants, all 16 words of each seed
       take and words later dropped for a double error included
   * - 0x0010
     - FN_HEALTH
     - RO
     - 0
     - 7:0 source states, 2 bits per source (0 STARTUP, 1 HEALTHY,
       2 DEGRADED, 3 FAILED)
   * - 0x0014
     - FN_READS
     - RO
     - 0
     - entropy-window reads completed
   * - 0x0018
     - FN_BUSY
     - RO
     - 0
     - entropy-window reads completed busy
   * - 0x001C
     - FN_HELD
     - RO
     - 0
     - 3:0 held reads waiting
   * - 0x0020
     - FN_MSGS
     - RO
     - 0
     - MSI-X messages sent
   * - 0x0028
     - FN_SEEDS
     - RO
     - 0
     - seed answers with status OK, counted when their last beat is taken

Offset 0x0024 has no register, so a 2-DW read at FN_MSGS is still answered
with Cpl UR.

Ring registers (VFs, DMA ring engine)
-------------------------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0100, 0x0104
     - RING_BASE_LO, _HI
     - RW
     - 0
     - ring base IOVA, bits 5:0 read 0
   * - 0x0108
     - RING_SIZE
     - RW
     - 6
     - 3:0 k, 2^k entries of 64 bytes, 6 to 14
   * - 0x010C
     - RING_CTRL
     - RW
     - 0
     - 0 enable
   * - 0x0110
     - RING_CONS
     - RW
     - 0
     - 13:0 consumer index; a write is the doorbell
   * - 0x0114
     - RING_PROD
     - RO
     - 0
     - 13:0 producer index
   * - 0x0118, 0x011C
     - RING_WB_LO, _HI
     - RW
     - 0
     - write-back IOVA, bits 2:0 read 0
   * - 0x0120
     - RING_THRESH
     - RW
     - 0
     - 14:0 entries between threshold messages, 0 for none
   * - 0x0124
     - RING_STATUS
     - RO
     - 0
     - 0 running, 3:1 shutdown cause, 4 waiting for a translation (0
       while ATS is disabled for the function or the ring is not running)
   * - 0x0128, 0x012C
     - RING_FAULT_LO, _HI
     - RO
     - 0
     - IOVA of the translation fault that last shut the ring down, page
       aligned
   * - 0x0130
     - RING_ENTRIES
     - RO
     - 0
     - entries written (taken by the TX arbiter)
   * - 0x0134
     - RING_WBS
     - RO
     - 0
     - write-backs taken by the TX arbiter
   * - 0x0138
     - RING_MSGS
     - RO
     - 0
     - MSI-X requests made by the ring, both vectors
   * - 0x013C
     - RING_DISCARDS
     - RO
     - 0
     - staged or numbered entries never written
   * - 0x0140
     - RING_SHUTDOWNS
     - RO
     - 0
     - shutdowns, counted when decided and before the status write-back

.. list-table:: Shutdown causes (RING_STATUS bits 3:1)
   :header-rows: 1

   * - cause
     - meaning
   * - 0
     - none
   * - 1
     - doorbell outside the occupied range, or an index of 2^k or more
   * - 2
     - base not aligned to the ring size when enabled
   * - 3
     - size outside 6 to 14 when enabled
   * - 4
     - translation fault: W clear twice in a row
   * - 5
     - translation fault: UR twice in a row
   * - 6
     - translation fault: CA twice in a row
   * - 7
     - translation fault: timeout twice in a row, or two faults of
       different kinds

RING_SIZE keeps the value written, range or not, so that enabling a ring
with a bad size can report it. RING_WB reads back the value last written,
also before it takes effect. The ring registers of the PF answer UR.

PF global registers
-------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x4000
     - GLB_ID
     - RO
     - 434D4550h
     - identification
   * - 0x4004
     - GLB_ERR_SENT
     - RO
     - 0
     - error records sent, overflow records included
   * - 0x4008
     - GLB_ERR_OVF
     - RO
     - 0
     - overflow records sent
   * - 0x400C
     - GLB_VF
     - RO
     - 0
     - 5:0 NumVFs, 8 VF Enable, 9 a VF reset is running
   * - 0x4400
     - SRC_CTRL
     - W
     - 0
     - 3:0 recover source s (write 1); reads 0
   * - 0x4404
     - SRC_STATE
     - RO
     - 0
     - 2 bits per source, as FN_HEALTH
   * - 0x4408
     - SRC_EVENT
     - RW1C
     - 0
     - 3:0 source s changed state
   * - 0x4410 + 16s
     - SRC_SAMPLES
     - RO
     - 0
     - valid samples of source s
   * - 0x4414 + 16s
     - SRC_FAILS
     - RO
     - 0
     - health-test failures
   * - 0x4418 + 16s
     - SRC_DROPS
     - RO
     - 0
     - windows dropped for lack of a buffer or tag slot
   * - 0x441C + 16s
     - SRC_QUARS
     - RO
     - 0
     - windows quarantined
   * - 0x4500
     - CND_CTRL
     - W
     - 0
     - 0 rerun the known-answer test; reads 0
   * - 0x4504
     - CND_STATUS
     - RO
     - 1
     - 0 test running, 1 passed, 2 failed, 3 delivering
   * - 0x4508
     - CND_DIGESTS
     - RO
     - 0
     - digests taken by the pool manager, including one still waiting there
       for an eligible function
   * - 0x450C
     - CND_QDROPS
     - RO
     - 0
     - quarantined digests dropped
   * - 0x4600
     - POOL_ZERO
     - RW
     - 0
     - 5:0 function, 8 all functions, 9 go (write 1, reads 0), 16 busy
       (RO); bits 5:0 and 8 read the value last written
   * - 0x4604
     - POOL_SEC
     - RO
     - 0
     - single-bit errors corrected
   * - 0x4608
     - POOL_DED
     - RO
     - 0
     - double-error words dropped, all pools
   * - 0x4700 + 4f
     - POOL_CFG
     - RW
     - 4008h
     - 3:0 weight (1 to 8), 14:8 fill cap in 8-word blocks (2 to 64)
   * - 0x4800 + 4f
     - HRT_CFG
     - RW
     - 2
     - 3:0 held-read limit (1 to 8)
   * - 0x4900
     - HRT_BUSY
     - RO
     - 0
     - busy completions, all functions
   * - 0x4904
     - HRT_EXPIRED
     - RO
     - 0
     - completions at the deadline, all functions
   * - 0x4A00
     - ATC_TIMEOUT
     - RW
     - 8000h
     - 19:0 translation timeout in cycles, 1,024 at least
   * - 0x4A04
     - ATC_REQS
     - RO
     - 0
     - translation requests sent, retries included
   * - 0x4A08
     - ATC_MISSES
     - RO
     - 0
     - lookups that missed, prefetches included
   * - 0x4A0C
     - ATC_FAULTS
     - RO
     - 0
     - faults (W clear, UR, CA, timeout)
   * - 0x4A10
     - ATC_INVALS
     - RO
     - 0
     - invalidate completions sent
   * - 0x4A14
     - ATC_UNEXP
     - RO
     - 0
     - translation completions that matched no outstanding request or
       found it stale
   * - 0x4A18
     - ATC_SWEEPS
     - RO
     - 0
     - whole-function sweeps for pending ITags

A write of a value outside a field's range stores the nearest limit, so a
weight of 0 reads back 1 and a cap of 100 reads back 64. For a function with
an enabled ring, a seed request waiting or its seed-wanted flag set, the pool
uses a cap of at least 4 blocks whatever POOL_CFG holds, because a cap of 2
or 3 blocks can leave a ring or a seed waiting for 16 words that refill will
never bring. POOL_CFG and HRT_CFG of function f exist for f = 0 to 32.

MSI-X table and PBA
-------------------

Each function has two vectors. The table entry of vector v is at
0x2000 + 16v and the PBA is one QW at 0x3000, both with the Base
Specification layout.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x2000 + 16v
     - message address low
     - RW
     - 0
     - bits 1:0 read 0
   * - 0x2004 + 16v
     - message address high
     - RW
     - 0
     -
   * - 0x2008 + 16v
     - message data
     - RW
     - 0
     -
   * - 0x200C + 16v
     - vector control
     - RW
     - 1
     - 0 mask
   * - 0x3000
     - PBA
     - RO
     - 0
     - bit v pending
   * - 0x3004
     - PBA high
     - RO
     - 0
     -

Other offsets in the two regions are unmapped.

.. list-table:: Vectors
   :header-rows: 1

   * - function
     - vector 0
     - vector 1
   * - PF
     - a source changed state (SRC_EVENT)
     - a known-answer test failed, or an error record went to the overflow
       pending bits because the error queue was full
   * - VF
     - ring threshold reached
     - ring shut down


Entropy reads
=============

A read of L DW (1 to 16) from the entropy window gets one CplD of exactly L
DW, whatever its offset inside the window. DW0 of the payload is a header,
followed by the valid data words and then zero fill.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - valid bytes after the header, 4 per word, 0 to 60
   * - 15:8
     - source states when the completion was built, 2 bits per source
   * - 16
     - busy: no tracker entry was free for the read
   * - 17
     - expired: the read waited until its deadline
   * - 18
     - reset: the function entered FLR while the read waited or was being
       served, or a zeroize of its pool refused the words the read was
       about to take
   * - 19
     - conditioner delivering (known-answer test passed)
   * - 31:20
     - zero

- L = 1 gets the header alone at once and uses no entry. It does not mark the
  function active.
- If the pool holds words that no earlier request of the function has
  claimed, and no older read of the function waits, the read takes up to
  L - 1 of those words at once. Otherwise it is treated as a read on an
  empty pool.
- If the pool is empty and an entry is free and the function holds fewer
  entries than its limit, the read waits. It completes when its pool becomes
  non-empty, oldest first within a function, or at its deadline, 1,536 cycles
  after arrival, with whatever the pool holds when it is served (possibly
  nothing).
  Only waiting reads hold entries and count toward the limit. A read served
  at once holds none, and a waiting read frees its entry when its service
  starts.
- Otherwise it completes at once, empty, with the busy flag.
- A read of 2 DW or more marks the function active (see "Pool manager"),
  busy or not.
- Arrival is the cycle the read's header beat is accepted on RX. The first
  beat of its completion leaves on TX at most 2,000 cycles later, not
  counting cycles in which ``tx_ready`` is low, under any request load, as
  long as the completion credits keep a margin in every cycle from arrival
  on. The margin is kept in a cycle when ``(cred_cplh_limit - H) mod 256``
  is at least 8 or ``cred_cplh_inf`` is set, and
  ``(cred_cpld_limit - D) mod 4096`` is at least 32 or ``cred_cpld_inf`` is
  set. H and D are the completion header and data credits the block had
  consumed 64 cycles earlier, zero in the first 64 cycles after reset. A
  controller that grants at least 8 completion header credits and 32
  completion data credits and returns each within 64 cycles keeps the
  margin, and so does a Root Port, which advertises infinite completion
  credits.

A completion of 2 DW or more with no valid bytes always has the busy,
expired or reset flag set, or lost words to double errors.

A busy completion has no valid bytes and neither the expired nor the reset
flag. A completion with the reset flag has no valid bytes and is never busy.
It carries the expired flag as well when its deadline passed while it was
being served. A read of 1 DW is never busy or expired.

A completion carries its words in pool order. A word read with a double
error is dropped, and the read packs the words that remain, so its valid
byte count can be less than the words it was granted.

Entropy path
============

A window is 1,024 consecutive valid samples of one source. The first sample
is the MSB of byte 0. Its digest is SHA-256 of the 128 window bytes, and the
digest bytes go to one pool as 8 words: word i holds digest bytes 4i to 4i+3,
with byte 4i in bits 7:0. A guest therefore sees the digest bytes in order in
its payload.

Health tests run on every valid sample: the repetition-count test and the
adaptive-proportion test with a window of 1,024 samples, with cutoffs for a
min-entropy of 0.5 bit per sample and a false-alarm rate of 2^-30. The
cutoffs are listed in the generated health-test include file: a run of 61
identical samples fails the repetition-count test, and 810 samples equal to
the first sample of a 1,024-sample window fail the adaptive-proportion test.
Each run and each window fails at most once. SRC_FAILS counts failures in
every state.

Windows and adaptive-proportion windows start at multiples of 1,024 valid
samples counted from reset or PF recover. After requalification a source
waits for the next such boundary before its next window.

.. list-table::
   :header-rows: 1

   * - state
     - entered on
     - output
     - left on
   * - STARTUP
     - reset, PF recover
     - none, samples discarded
     - 4,096 passing samples to HEALTHY, a failure to FAILED
   * - HEALTHY
     - startup or requalification passed
     - windows to the conditioner
     - a failure to DEGRADED
   * - DEGRADED
     - a failure
     - none
     - 4,096 passing samples to HEALTHY, a failure to FAILED
   * - FAILED
     - a failure in STARTUP or DEGRADED
     - none
     - PF recover to STARTUP

A PF recover applies from the sample presented in the cycle of its SRC_CTRL
write. A failure or a passed requalification of an earlier sample therefore
comes first, even when it reaches the source state after the write, and the
recover then moves the source to STARTUP. The state reached in between is
shown in FN_HEALTH and SRC_STATE for one cycle and sets the source's
SRC_EVENT bit, and the failure is counted in SRC_FAILS. STARTUP then shows up
to two cycles later than after a recover that meets no change. For example, a
failure of a HEALTHY source in the cycle before the write shows DEGRADED and
then STARTUP, and a failure of a DEGRADED source shows FAILED and then
STARTUP.

A failing sample quarantines its window within 64 cycles, and no byte of a
quarantined window reaches any function. A window is lost without a digest
when its source leaves HEALTHY, when both block buffers of its source are
still held as one of its blocks starts, or when it is quarantined. A
quarantined window is counted in SRC_QUARS and a window without a buffer or
tag slot in SRC_DROPS. A partial window discarded by PF recover before any
of it was handed over is not counted. One cut after its first block reached
the conditioner is counted in SRC_QUARS, and the ports do not show when that
block is taken.

No digest leaves the conditioner before its known-answer test passes. The
test runs after reset and on CND_CTRL. A failure stops delivery until a rerun
passes and is reported once as an uncorrectable internal error of the PF.
A rerun first lets windows already in a context finish and deliver, and
CND_STATUS reads test running, with bit 3 clear, from the cycle after the
CND_CTRL write, so the digests of the drained windows reach the pools while
bit 3 reads 0. Bit 19 of the entropy-read header stays 1 until the last
drained digest has left the conditioner, and reads 0 from then until the
test passes. KAT_PASS and KAT_FAIL keep
the last result until the next test starts. A KAT_RUN write while a test
runs is ignored. CND_DIGESTS and CND_QDROPS count one cycle after their
event. SRC_DROPS and SRC_QUARS also count one cycle after their event, and
GLB_ERR_SENT and GLB_ERR_OVF count a record one cycle after it leaves.

Pool manager
============

Each function has a pool of 512 words. A digest goes to exactly one pool,
chosen by weighted deficit round robin.

- A function is eligible when it is active, its level plus pending refill
  words is at most its cap less one grant (8 words, or 16 with an enabled
  ring), and it is neither in FLR nor being zeroized.
- A function is active while it has a held read waiting, a running ring
  with free entries, a seed request waiting or its seed-wanted flag set
  (see "Seeds"), and for 512 cycles after each entropy-window read of 2 DW
  or more.
- The quantum is weight x 4 bytes. A block costs 32 bytes of deficit, and an
  eligible function whose deficit covers a block is granted one. When none
  does, every eligible function earns its quantum in one step. A function
  with an enabled ring is granted digests two at a time when its deficit
  covers two blocks (64 bytes), and is charged for two.
- A function that is not eligible earns nothing and keeps its deficit, so
  the deficit stays below one grant plus one quantum. Reset, FLR and
  zeroize clear it. Clearing it whenever a function went idle would starve a
  guest that reads one word at a time with gaps longer than the active time,
  and capping it at one grant would take from weights 5 to 7 the part of a
  quantum they carry whenever a function drops out for a moment.
- The 512 active cycles count from the cycle the tracker takes the read.
- The level counts committed words only and rises when the eighth word of a
  digest is written.
- While a function has a held read waiting, ring transfers and seeds take
  nothing from its pool.
- The pick checks activity and caps. The write stage checks FLR and zeroize
  again and picks another function for the digest when they changed.
- FN_LEVEL reads 0 while its function is in FLR. The PF's pool registers
  return to reset values during a PF FLR. POOL_ZERO's busy bit covers
  zeroizes started by POOL_ZERO. A go with a function above 32 and bit 8
  clear is ignored.

Zeroize empties a pool and overwrites its 512 words with zero words with
valid check bits. It first stops grants and refill for the pool, lets grants
already issued finish and a refill already writing commit, cancels refill
words whose digest has not reached the write stage (the digest goes to
another function), resets the pointers and then sweeps. Held reads and seed
requests waiting on the pool stay waiting and complete at their deadline or
when refill resumes. A POOL_ZERO write applies to every window read that
arrives after it on RX.

Seeds
-----

The seed port lets a CTR_DRBG engine (see the cm_drbg interface, section
"Seeds") reseed its instance f from the pool of function f. A request names
the function in ``seed_req_instance`` and carries a generation bit, and every
beat of its answer echoes both. We hold at most one request per function.

A seed takes 16 words from the pool, all or nothing, exactly as a ring entry
does. The first 12 words are the seed and the last 4 are discarded, so they
reach no port. Beat k of an answer carries words 4k to 4k+3 of the take, with
word 4k in bits 127:96 and word 4k+3 in bits 31:0, and each word keeps its
own bit order. The engine reads a beat as 16 bytes with the first in bits
127:120, so the first seed byte is bits 31:24 of the first word taken.

.. list-table::
   :header-rows: 1

   * - status
     - beats
     - given when
   * - 0 OK
     - 3, ``seed_rsp_last`` on the third
     - 16 words were taken and none had a double error
   * - 1 EMPTY
     - 1
     - the pool did not give 16 words by the deadline, one of the 16 words
       had a double error, or the function already held a request
   * - 2 UNHEALTHY
     - 1
     - no source was HEALTHY when the request was judged
   * - 3 RESET
     - 1
     - the function did not exist or was in FLR when the request was judged,
       the instance was above 32, or an FLR of the function started while
       the request waited

An answer's beats are consecutive transfers, and a beat without data has
``seed_rsp_data`` zero. Answers of different functions may leave in any
order.

A request is registered when it is taken and judged in the next cycle. The
first rule that applies decides:

1. RESET when the instance is above 32, or the function does not exist or
   is in FLR (``ctl_func_ok`` low).
2. EMPTY when the function already holds a request. The answer carries the
   generation bit of the new request, and the held request is not affected.
3. UNHEALTHY when no source is HEALTHY.
4. Otherwise the request is held. It stays held until the port has taken
   the last beat of its answer.

``seed_req_ready`` is low while a request is being judged. For a refused
request it stays low until the cycle after the port has taken the refusal's
beat, which may wait behind another answer or for ``seed_rsp_ready``. The
port therefore takes at most one request every two cycles. A refusal is on
the port within 16 cycles of its request being taken, not counting cycles
in which an answer beat waits with ``seed_rsp_ready`` low.

A held request waits until its pool holds 16 words. It marks the function
active, so refill comes to it by the function's weight, and it raises the
function's cap to 4 blocks as an enabled ring does (see "PF global
registers"). With a cap of 2 blocks, a pool left with 9 to 15 words by
window reads would get no more refill. Seeds are served one
at a time, round robin among the functions whose pool holds 16 words. In the
take stage a held-read request goes first, then a seed, then a ring entry. A
seed is not taken while a held read of the function waits or has claimed
words, and while a seed of the function waits, ``pool_dma_avail`` of the
function is low, so the next 16 words go to the seed rather than to the
ring.

The deadline is 1,536 cycles after the request is taken. A request that has
not been granted its words by then is answered EMPTY. The last beat of every
answer is on the port within 2,000 cycles of the request being taken, not
counting cycles in which an answer beat waits with ``seed_rsp_ready`` low.
Each request is timed on its own, also when other requests of its function
overlap it. The engine keeps ``seed_rsp_ready`` high out of reset and
self-test.

An EMPTY at the deadline sets the function's seed-wanted flag. The flag
keeps the function active, with its deficit, until its pool holds 16 words,
and an FLR or zeroize of the function clears it. A low-weight function whose
neighbours saturate may not collect 16 words within one deadline, and the
flag lets it go on collecting its share after the EMPTY, so that the pool
may already hold 16 words when the engine retries. The other refusals and an
EMPTY for a double error leave the flag unchanged.

Health is judged only when a request is held. A request held while a source
is HEALTHY is served from the pool even if every source fails afterwards, and
it is answered EMPTY at its deadline if the pool never reaches 16 words. A
request judged while no source is HEALTHY is answered UNHEALTHY even when the
pool holds 16 words, so the engine learns of the failure on its next reseed
instead of at a deadline, as a guest does from the held-read header.

A double-error word among the 16 words fails the seed with EMPTY, and none of
its words is delivered. The word is reported as for a held read (FN_DED,
POOL_DED and a corrected internal error of the function).

An FLR of the function answers a waiting request with RESET within a few
cycles. A seed whose words were taken before the FLR started is delivered,
and the engine drops it as late. A zeroize refuses seed takes while it runs,
and a waiting request stays waiting.

FN_WORDS counts all 16 words of a seed take, as it counts every word that
leaves the pool, and FN_SEEDS counts the answers with status OK. Each seed
take is charged to the function's share through the refill it draws, like
any other take. In the output rate of Chamomile-EP, bits delivered per
cycle, the 12 words of an OK answer count as output, as window words and ring
words do, and the discarded words and the words of a failed seed do not.

DMA rings
=========

Each VF has one ring of 2^k entries of 64 bytes in I/O virtual space. The
device writes entries at the producer index and the driver returns them by
writing the consumer index. Entry i is at RING_BASE + 64i.

- A ring is ready when it is enabled and running, bus mastering is on for
  its function, it is not full, its pool holds at least 16 words, no held
  read of its function is waiting or being served, and, while ATS is
  enabled for the function, its current page has a valid translation in
  the translation cache. Ready rings are served round robin. A ring that
  waits for a translation, for TX credits or for its pool does not hold up
  another ring.
- An entry is 16 pool words granted at once, staged whole in the engine and
  written as one 64-byte MemWr with all byte enables set: word j of the
  grant is DW j of the payload. It is never short, padded or repeated. The
  write carries AT = translated and the host address while ATS is enabled,
  and AT = untranslated and the IOVA otherwise. A header is 3 DW when the
  address is below 4 GiB and 4 DW above.
- A double-error word in a staged entry discards the whole entry. The
  function's double-error report and counters behave as for a held read,
  the entry counts in RING_DISCARDS, and the ring takes a fresh grant.
- The ring is full when the producer is one entry behind the consumer,
  modulo 2^k. It resumes after a doorbell frees an entry.
- The producer advances when an entry's write starts on TX (see "TX arbiter
  ports"). RING_PROD is the index of the next entry to write. A ring has at
  most one entry or write-back on the TX arbiter that has not started,
  because its next entry waits until the last one has started or been
  dropped.
- A write-back of 8 bytes goes to RING_WB, untranslated: DW0 the producer
  index and DW1 RING_STATUS. It is enqueued once entries have been written
  since the last write-back and the ring has no further ready entry, or
  after every 8 entries, and after a shutdown. It waits until the ring's
  entry on the TX arbiter, if any, has started or been dropped, so it never
  reports an entry that is not sent.
- When RING_THRESH is not zero and the entries reported by write-backs
  since the last vector 0 request reach it, vector 0 is requested once that
  write-back has started on TX, and the count restarts at 0. A shutdown
  requests vector 1 once its write-back has started.
- Data, write-back and message of a ring leave in that order.

Enabling a ring (RING_CTRL bit 0 from 0 to 1) clears RING_PROD, RING_CONS,
the shutdown cause and the entries counted toward the threshold, and checks
RING_SIZE and then RING_BASE. A size outside 6 to 14 shuts the ring down at
once with cause 3, and a good size with a base not aligned to 2^k x 64 bytes
with cause 2. RING_ENTRIES, RING_WBS, RING_MSGS, RING_DISCARDS and
RING_SHUTDOWNS keep counting across an enable, and RING_FAULT keeps its
value.
Clearing the enable stops the ring. Its writes not yet taken by the TX
arbiter are dropped and counted in RING_DISCARDS, and no write-back or
message follows. RING_STATUS then reads bits 0 and 4 clear and keeps its
cause until the next enable.
While a ring is enabled, writes to RING_BASE and RING_SIZE
are ignored and a write to RING_WB takes effect at the next write-back. A
write-back already enqueued at the time of the write may go to either address.
A doorbell while the ring is disabled or shut down is stored in RING_CONS
and has no other effect, and the next enable clears it. A doorbell that moves the consumer
outside the range from the consumer to the producer, or names an index of
2^k or more, shuts the ring down.

A shutdown stops the ring, drops its writes not yet taken by the TX
arbiter, records its cause in RING_STATUS (and for a translation fault the
IOVA in RING_FAULT), sends the status write-back and requests vector 1.
Only a new enable restarts it. RING_CTRL bit 0 stays set after a shutdown,
so software writes 0 and then 1 to restart the ring.

RING_FAULT is written only by a translation-fault shutdown, with the IOVA
page of the request whose fault was the second in a row. For cause 7 this
is the page of the timed-out request when the timeout came second. A first
fault leaves RING_FAULT unchanged, and so does a second fault that arrives
while the ring is not running.

Bus mastering off stops every ring of the function and drops its unsent
writes, but leaves the rings enabled. They resume when bus mastering
returns. A write or write-back that the TX arbiter has taken but not started
is withdrawn by the arbiter and dropped like one still in the engine: the
entry counts in RING_DISCARDS and is written again with fresh words once bus
mastering returns, and the write-back is enqueued again. MSI-X messages and
write-backs are not sent while it is off. A write-back dropped for bus
mastering off is enqueued again, with its messages, once bus mastering
returns. One dropped by a disable or FLR is not, and the FLR does not wait
for it to leave the engine. Bus mastering off by itself changes neither
RING_STATUS bit 0 nor the cause. With ATS enabled bit 4 reads 1 while it is
off, because the ring forgets the translation of its current page and probes
again once bus mastering returns.

An FLR drops the function's ring writes as a disable does, and the TX
arbiter withdraws those it has taken but not started. The FLR does not
wait for a dropped write that is queued in the engine behind another
function's TLP. That write leaves the engine later without being sent, and
until then the ring takes no new entry, even when it is enabled again. A
ring write still in the engine when the FLR starts is not counted in
RING_DISCARDS, even if it leaves after ``flr_req`` falls.

MSI-X
=====

An event sets its vector's pending bit. A vector whose pending bit is set is
sent when MSI-X is enabled for the function, neither the function mask nor
the vector mask is set and bus mastering is on, and its pending bit clears
when the TX arbiter takes the message. The message is a 1-DW MemWr,
untranslated, to the table's address with the table's data, with a 4-DW
header above 4 GiB. A message whose first beat the TX arbiter has not taken
is withdrawn in the cycle after its vector may no longer be sent (MSI-X
disabled, a mask set, bus mastering off or FLR). Its pending bit stays set,
so the message is sent once the vector is allowed again. A message that the
TX arbiter has taken but not started is withdrawn by the arbiter when bus
mastering falls or the function enters FLR, and its pending bit is set again
in the cycle the engine sees the fall, exactly as for a message withdrawn
before the arbiter took it. Pending vectors of different functions are sent
round robin. FN_MSGS counts the function's messages that started on TX. An
event while the vector is pending is merged with it. FLR returns the
function's table, PBA and FN_MSGS to reset values, so its pending events are
lost.

Translation cache
=================

The cache holds 64 translations in flops, tagged by function and 4 KiB IOVA
page, for ring data only. Write-backs and messages are untranslated, which
ATS always permits. A miss sends an ATS translation request of one
translation (a 4-DW MemRd with AT = translation request, Length 2, every
byte enable set) with the function's requester ID. Up to 8 requests are
outstanding, requests for one page are merged, and their tags are {generation
in bits 7:3, slot in bits 2:0}. Requests are sent only while the function's
bus mastering is on. ATC_REQS counts requests that started on TX. A request
that the TX arbiter withdraws (bus mastering off, FLR or ATS enable low
while it waited) frees its slot at once and takes no timeout, and the
function gets a clear pulse, so its ring asks again. A completion with the
tag of a withdrawn request matches no request, so it is reported as
unexpected and nothing is installed.

When a ring's producer enters the second half of a page, the next page in
ring order is requested, wrapping to the base page after the last. The
current and next pages of an enabled ring are never replaced, and a full
cache replaces another entry round robin.

A translation completion carries a 2-DW entry. Its first data DW holds
translated address bits 63:32 and its second bits 31:12 with the flags,
both in the Base Specification bit numbering as header DWs are: R in bit 0,
W in bit 1, U in bit 2, N in bit 10 and S in bit 11.

- A success with W set installs the page. With S set the translation covers
  a larger naturally aligned range, and only the requested 4 KiB page is
  installed, at its offset inside that range.
- U set with W set installs the page as untranslated only: ring writes to
  it go untranslated to the IOVA. W clear is a fault whatever U holds.
- Only the first two data DWs are read, and those after them are ignored. A
  success with Length 1, or a Cpl with status SC, carries no entry and is a
  fault of the W-clear kind.
- N, R and the other flags are ignored. Ring writes never set No Snoop.
- W clear, a UR or CA status, or no completion within ATC_TIMEOUT cycles of
  sending is a fault. Nothing is installed, and the request is sent again
  at once. A second fault in a row for the same function shuts its ring down
  (see "DMA rings"). A success clears the count.
- A completion whose tag, generation or function matches no outstanding
  request, or whose request was marked stale, is discarded. One that matches
  no request is counted in ATC_UNEXP and reported as an unexpected
  completion. A stale one is counted in ATC_UNEXP only, and its page is
  requested again if a ring still needs it.
- A slot that timed out is not reused until its late completion arrives or a
  second ATC_TIMEOUT interval passes. The late completion is unexpected, and
  it ends the quarantine.

An invalidate request (a message routed by ID with code 01h, a 4-DW header
and 2 DW of data giving the untranslated address and S) names its ITag in
header bits 4:0 of the tag field. In the cycle it is handed over, it clears
every entry of the function in the page or larger range it names and marks
overlapping outstanding requests stale, so a translation completion behind
it on RX always finds its request stale. In the next cycle it records the
newest write number given and enters the queue. In queue order, each
invalidation waits until every write up to its number has been taken by the
TX arbiter or dropped, and then sends an invalidate completion (code 02h,
completion count 1, the ITag's bit set in the ITag vector) to the requester
ID of the invalidate request.

Translation and invalidation rules
----------------------------------

The protocol models check these rules (see the protocol model notes).

- A ring write takes its sequence number at the final lookup, after its
  entry is staged. The ring engine reports the oldest number in flight, and
  a number retires when the TX arbiter takes its write or the write is
  dropped (FLR, ring shutdown, bus mastering off, ATS enable falling). A
  write that the arbiter withdraws after taking it has already retired its
  number and never reaches the link, so an invalidation waiting for it
  completes.
- An invalidation clears every matching entry and marks overlapping
  outstanding requests stale in one cycle. A translation completion handed
  over in that cycle installs nothing if it matches the invalidation (see
  "Where requests meet"). The
  invalidation then records the newest number given, waits until every
  write up to it has retired, and enqueues its completion.
- Write numbers are compared modulo 256. While the oldest invalidation still
  waiting recorded a number 96 or more behind the next one to give, the
  cache takes no lookup, so no record can fall 128 numbers behind.
- A clear is visible to a final lookup in the same cycle. A final-lookup hit
  on a cleared page that has not been numbered yet is cancelled, and its
  staged entry is discarded.
- Invalidate requests are always accepted, so RX never waits on TX for
  them. The cache keeps a pending bit per function and ITag (33 x 32). When
  the address queue of 4 is full, a request still clears its range at once
  and sets its pending bit instead of entering the queue. A
  function with pending bits is served by clearing all of its entries and
  marking all of its outstanding requests stale, then draining as above, and
  one completion is enqueued for each ITag pending when that sweep started.
  An ITag that becomes pending during a sweep waits for a later sweep. The
  completions of a sweep go to the requester ID of the function's latest
  invalidate request.
- When a function's ATS enable falls, the cache clears all of its entries
  and marks its outstanding requests stale, and the ring engine drops its
  numbered writes whose first beat the TX arbiter has not taken, including
  one already offered on its port. No lookup for the function is made until
  this is done. Both units see ``ats_en`` through one register at the top
  level, and the engine withdraws an offered write in the cycle after the
  fall reaches it. A translated write of f can therefore be taken up to the
  cycle in which the fall reaches the units, which is the cycle after
  ``ats_en[f]`` is first low at the port, and never later. One taken by
  then is still sent whole.
- An FLR does not remove queued invalidate requests or pending bits, and
  their completions are still sent.
- A translation completion with W clear, or with a UR or CA status, is a
  fault like a timeout. Nothing is installed, and the request is retried
  once at once. A second fault in a row shuts the ring down with its cause
  and IOVA in RING_STATUS and RING_FAULT and fires vector 1 of the VF. A
  success clears the count.
- Tags are {generation, slot}. A timed-out slot is not reused until its late
  completion arrives or a second timeout interval passes. A completion whose
  slot, generation or function does not match an outstanding request is
  discarded and reported as an unexpected completion.
- The MSI-X message of a ring threshold is requested only after the TX
  arbiter takes the write-back.

Ordering
========

- Posted TLPs leave in the order they were enqueued.
- A register-read completion leaves after every posted TLP enqueued before
  the read reached the register bus, and a UR or CA completion made by RX
  decode after every posted TLP enqueued before its request was decoded.
- Entropy-window completions and translation requests are not held behind
  posted TLPs.
- Completions of expired held reads go ahead of every other TLP not yet
  started once completion credits cover them. One that carries words still
  leaves after the tracker's earlier completions.
- Register accesses take effect in RX order, so a read returns the value of
  the last earlier write.
- Completions of different reads of one function may leave in any order.

Where requests meet
===================

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two held reads of one function waiting
     - served in arrival order, except that reads past their deadline, or
       completed by an FLR, are served in any order among themselves
   * - a held read and a refill of the same pool
     - the read sees the refill only once all 8 words are written
   * - a held read and a ring on one pool
     - the held read is served first, and the ring takes nothing while it
       waits
   * - an immediate read and a ready ring on one pool
     - order free; a ring gets 16 words or nothing
   * - a held read and a seed on one pool
     - the held read is served first, and the seed takes nothing while the
       read waits or holds a claim
   * - a seed and a ring on one pool
     - the seed is served first; a ring take already in the take stage
       finishes, and the seed gets the next 16 words
   * - FLR of f and a seed request of f
     - a waiting request is answered RESET; a seed whose words were taken is
       delivered
   * - a seed request at its deadline and its take in the take stage
     - the take decides: a granted take is delivered, and a refused one is
       answered EMPTY
   * - zeroize or FLR and an issued grant
     - the grant finishes streaming before the sweep
   * - zeroize or FLR and a refill
     - a refill already writing commits before the sweep; later ones go to
       another function
   * - zeroize command while a zeroize runs
     - its functions are added; a function already sweeping is not
       restarted
   * - FLR and a held read of the function
     - the read completes at once, empty, with the reset flag; a read
       already past RX decode when the FLR starts completes the same way,
       unless its words were already taken (see "Resets")
   * - zeroize or FLR and a read that was to take words at once
     - the pool refuses the take, and the read completes empty with the
       reset flag
   * - FLR of f and a translation request of f outstanding
     - its completion is discarded and nothing is installed; while
       ``flr_req[f]`` is high it may also be reported as an unexpected
       completion of f
   * - PF recover and a window in the conditioner
     - a window already handed to the conditioner keeps its quarantine flag
       and completes or is dropped as before
   * - known-answer rerun and windows in the conditioner
     - windows already in a context finish and are delivered first
   * - a POOL_CFG or HRT_CFG write and traffic of that function
     - the new value applies from the next refill pick or the next arrival
   * - an error while the error queue is full
     - pending bit set, header dropped, one overflow record later
   * - several errors reported in one cycle
     - order free; they enter the queue one after another, and those that
       find it full set their pending bits
   * - a doorbell and an entry write of the same ring
     - the doorbell is checked against the producer index after the write
   * - a ring disable, bus mastering off, ATS enable fall or FLR and a ring
       write not yet taken by the TX arbiter
     - a write whose first beat is not taken, offered or not, is dropped and
       its number retires in order; a write whose first beat is taken is
       handed over whole, and is then sent unless the next row applies
   * - bus mastering off or FLR and a write, write-back or message of the
       function taken by the TX arbiter
     - withdrawn unless it has started on TX; a write or write-back is then
       dropped as in the engine, and a message stays pending
   * - an invalidation and a final lookup of the same page
     - a lookup in its first stage in the clear cycle misses and its entry is
       discarded; a numbered write is covered by the drain
   * - a clear of a request's page and its translation completion in one
       cycle
     - the completion is discarded as stale, as one handed over a cycle
       later is: nothing is installed, it is counted in ATC_UNEXP and not
       reported, and neither a success nor a fault counts. The page is
       requested again when the ring probes after the clear. RX hands over
       one TLP at a time, so only the clear of a sweep, an ATS enable fall or
       an FLR meets a completion in its cycle, and a completion ahead of an
       invalidate request on RX is installed and then cleared
   * - a translation completion in the cycle its request times out
     - the completion answers the request and the timeout does not fire. A
       timeout is taken only in a cycle without a completion, and RX is held
       while one waits
   * - ATS enable of f falling and translation requests of f
     - the last request of f is offered to the TX arbiter in the second
       cycle after ``ats_en[f]`` is first low at the port (the first cycle
       after it for bus mastering off). The arbiter's port holds more
       requests than can be outstanding, so an offered request is taken at
       once. The arbiter withdraws it unless it started before the fall
       reached the arbiter, and a request sent before that finds its
       completion stale after an ATS enable fall
   * - an SRC_EVENT write of 1 and a state change of that source in one
       cycle
     - the bit stays set
   * - an MSI-X event in the cycle its vector's message is taken
     - the pending bit stays set and a second message follows
   * - a table write and a pending message of that vector
     - the message uses the table as it is when the message is built

Resets
======

.. list-table::
   :header-rows: 1

   * - reset
     - effect
   * - ``rst_n``
     - Everything: pools empty, no held reads, rings disabled, translation
       cache invalid, sources in STARTUP, registers at reset values, consumed
       credit counts zero, error queue empty. The known-answer test runs.
       Reads outstanding at reset get no completion and TLPs not yet sent
       are lost. While reset is asserted and until it is released inside,
       ``rx_ready``, ``rx_np_ok``, ``tx_valid``, ``err_valid`` and
       ``flr_done`` are low, so no port accepts or offers a transfer. RX
       opens once the requester-ID table is built (see "Beats").
   * - FLR of function f
     - Requests to f are answered with UR; f's held reads that have not
       taken words complete with the reset flag; a seed request of f that
       waits is answered RESET; its ring stops and its unsent ring writes
       and write-backs are dropped; its translations are cleared; its pool
       is zeroized; its MSI-X state and registers return to reset values;
       its memory requests (ring writes, write-backs, messages and
       translation requests) that the TX arbiter has taken but not started
       on TX are withdrawn. Then ``flr_done[f]`` rises once every held read
       of f that has reached the tracker and every other TLP of f that the
       TX arbiter has taken have been sent. A held read whose words were
       taken before the FLR started leaves with its words. Withdrawn
       requests and the completions of requests that arrive during the FLR
       are not waited for. A completion or a window read of f still queued
       in RX decode when the FLR starts, and an invalidate completion of f
       that the TX arbiter has not yet taken, may leave after
       ``flr_done[f]``. The registers of f keep their reset
       values until ``flr_req[f]`` falls, so events of f in that time are
       not counted. A VF FLR leaves the VF's POOL_CFG and HRT_CFG, which
       are PF registers.
   * - FLR of the PF, or VF Enable falling
     - The FLR of every VF runs as well. The PF's ``flr_done`` waits for all
       of them, and requests to a VF are answered with UR until its reset
       ends. After VF Enable falls, GLB_VF bit 9 clears within 4,000
       cycles. A PF FLR also returns the global registers of the pool
       manager, the tracker, the translation cache and function control to
       reset values. The
       sources and the conditioner serve every function and are left
       running, with their registers.
   * - PF zeroize (POOL_ZERO)
     - The chosen pools are emptied and swept as described under "Pool
       manager". Nothing else changes.
   * - PF source recover (SRC_CTRL)
     - The source goes to STARTUP and its partial window is discarded.
       Windows handed to the conditioner are untouched. Its counters keep
       counting.

Error cases
===========

Checks apply in this order, and the first that fails decides the answer. A
non-posted request always gets exactly one completion. Every error is
reported once.

.. list-table::
   :header-rows: 1

   * - case
     - non-posted answer
     - posted
     - report
   * - malformed: data beats not matching Length, a request crossing a 4 KiB
       boundary, byte enables breaking the Base Specification rules
     - Cpl UR
     - dropped
     - malformed
   * - a TLP prefix
     - Cpl UR
     - dropped
     - unsupported request
   * - poisoned (EP set)
     - Cpl UR
     - dropped
     - poisoned
   * - unsupported Fmt/Type, or a message other than an invalidate request
     - Cpl UR
     - dropped
     - unsupported request
   * - function that does not exist or is in FLR
     - Cpl UR
     - dropped
     - unsupported request of that function
   * - access rule broken
     - Cpl CA
     - dropped
     - completer abort
   * - unmapped offset
     - Cpl UR
     - dropped
     - unsupported request

- The access rule is checked before the offset, because only the register
  bus tells whether a register offset is mapped.
- A 2-DW register access with a DW that no unit owns is unmapped. The DW
  that is owned is still written.
- Byte enables may have holes only in a 1-DW request and in a 2-DW request
  aligned to a QW. Other holes are malformed.
- The function of an error record is ``rx_func``, also for a function that
  does not exist.
- A non-posted request that is not a memory read (I/O, configuration,
  atomics, locked reads) gets a Cpl UR with byte count 4 and lower address 0.
- A request with a prefix is answered with the requester ID and tag of its
  header beat, and its error record logs that header beat. A prefixed
  completion or message is dropped and reported the same way.
- Translation completions and invalidate requests with EP set or a length
  that does not match their data are dropped and reported. An invalidate
  request to a function that does not exist or is in FLR is an unsupported
  request and gets no invalidate completion.
- The function check applies to requests only, so a translation completion
  for a function that does not exist or is in FLR goes to the translation
  cache with no unsupported-request report. For a function in FLR see "Where
  requests meet". For a function that does not exist the completion matches
  no request and is reported as an unexpected completion of that function,
  with its header, unless it answers a request sent before VF Enable fell
  that is still waiting, in which case it is stale.
- The Cpl UR of a malformed request may carry any byte count and lower
  address.

Errors found after RX decode reach the error port through the same queue.

.. list-table::
   :header-rows: 1

   * - case
     - error type
     - function
   * - translation completion that matches no outstanding request
     - unexpected completion, with its header
     - the completion's
   * - double-error word in a held read, a ring entry or a seed
     - corrected internal error
     - the pool's
   * - known-answer test failure
     - uncorrectable internal error
     - PF

Ring shutdowns (doorbell, base, size and the four translation faults) are
not sent to the error port. They are the driver's or the translation
agent's doing, and an AER report would reach the error handling of the whole
device, so they show only in RING_STATUS, RING_FAULT, the status write-back
and vector 1 of the VF.

Unit interfaces
===============

Units share ``clk`` and the synchronized reset ``rst_n``. Names below are
port names and the top-level nets that join them.

Register bus
------------

RX decode drives one access per cycle at most to every unit. Each unit
answers in the next cycle from flops.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``rb_valid``, ``rb_write``
     - 1, 1
     - access, write or read
   * - ``rb_func``, ``rb_addr``
     - 6, 16
     - function and byte offset in its BAR0 (bits 1:0 zero)
   * - ``rb_wdata``, ``rb_be``
     - 32, 4
     - write data and byte enables
   * - ``<unit>_rb_hit``
     - 1
     - the unit owns the register, one cycle after ``rb_valid``
   * - ``<unit>_rb_rdata``
     - 32
     - read data with the hit, zero otherwise

``ctl_flr_busy[32:0]`` from function control marks functions in FLR, and
each unit returns their registers to reset values while it is set.

Source front end to conditioner
-------------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``sfe_cnd_blk_valid``
     - 4
     - head block buffer of source s full
   * - ``sfe_cnd_blk_last``
     - 4
     - 0 block 0, 1 block 1 of its window
   * - ``sfe_cnd_blk_slot``
     - 8
     - window tag slot, 2 bits per source
   * - ``sfe_cnd_blk_seq``
     - 32
     - fill stamp, 8 bits per source, older is smaller modulo 256
   * - ``sfe_cnd_blk_data``
     - 2048
     - 512 bits per source, bit 511 the first sample
   * - ``cnd_sfe_blk_take``
     - 4
     - one-hot pulse, head block copied
   * - ``sfe_cnd_quar``
     - 16
     - quarantine flag per source and slot, index 4s + slot
   * - ``cnd_sfe_rel_valid``, ``_src``, ``_slot``
     - 1, 2, 2
     - digest of that window left the conditioner, slot free
   * - ``sfe_src_state``
     - 8
     - source states, to every unit that reports health
   * - ``sfe_health_event``
     - 1
     - pulse on a source state change (PF MSI-X vector 0)

A slot is never reused before its release. A window quarantined before its
block 0 is handed over is discarded by the front end. One quarantined later
still hands over its block 1 at once so that the context finishes and drops
it. The conditioner takes block 1 only after its block 0 has finished, takes
a block 0 only when its source's midstate is free and no other block 0 of
the source is in a context, and takes the oldest eligible block first. The
quarantine flag is read when the window's last compression ends. The
release follows the digest's acceptance or drop by two cycles. Blocks that
fill in the same cycle share a fill stamp.

Conditioner to pool manager
---------------------------

``cnd_pool_valid``, ``pool_cnd_ready``, ``cnd_pool_digest[255:0]`` (word i in
bits 32i+31:32i, in delivery byte order) and ``cnd_pool_src[1:0]``.
``cnd_kat_ok`` is bit 19 of the entropy-read header, and
``cnd_ctl_kat_fail`` pulses once per failed known-answer test.

RX decode to held-read tracker
------------------------------

A valid/ready request per entropy-window read: ``rxd_hrt_valid``,
``hrt_rxd_ready``, ``rxd_hrt_func[5:0]``, ``rxd_hrt_rid[15:0]``,
``rxd_hrt_tag[9:0]``, ``rxd_hrt_tc[2:0]``, ``rxd_hrt_attr[2:0]``,
``rxd_hrt_len[4:0]`` (1 to 16), ``rxd_hrt_la[6:0]`` (lower address),
``rxd_hrt_bc[11:0]`` (byte count) and ``rxd_hrt_arrival[11:0]``, the value of
``rxd_time[11:0]`` when the header beat was accepted. ``rxd_time`` is a
free-running cycle count from RX decode.

Held-read tracker and pool manager
----------------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``hrt_pool_req_valid``, ``pool_hrt_req_ready``
     - 1, 1
     - take request
   * - ``hrt_pool_req_func``, ``hrt_pool_req_words``
     - 6, 4
     - pool and words wanted (0 to 15)
   * - ``pool_hrt_gnt_valid``, ``pool_hrt_gnt_words``,
       ``pool_hrt_gnt_blocked``
     - 1, 4, 1
     - one grant per request, in request order, at least one cycle after
       it: min(wanted, level); a request of 0 words gets a grant of 0;
       blocked marks a grant of 0 because the pool is in FLR or zeroize
   * - ``pool_hrt_word_valid``, ``pool_hrt_word_data``, ``pool_hrt_word_bad``
     - 1, 32, 1
     - granted words in grant order after their grant, each once; bad
       marks a dropped double-error word. Grants and words are single-cycle
       pulses with no ready
   * - ``pool_hrt_nonempty``
     - 33
     - pool level above zero and pool not being zeroized
   * - ``pool_hrt_level``
     - 330
     - committed words of each pool, 10 bits per function
   * - ``hrt_pool_wait``
     - 33
     - function has a held read waiting
   * - ``hrt_pool_act_valid``, ``hrt_pool_act_func``
     - 1, 6
     - a window read of 2 DW or more arrived

DMA ring engine and pool manager
--------------------------------

``dma_pool_req_valid``, ``pool_dma_req_ready``, ``dma_pool_req_func``;
``pool_dma_gnt_valid``, ``pool_dma_gnt_ok`` (16 words or none);
``pool_dma_word_valid``, ``pool_dma_word_data[31:0]``, ``pool_dma_word_bad``;
``pool_dma_avail[32:0]`` (at least 16 words, no held read waiting or being
served, no seed waiting); ``dma_pool_ring_on[32:0]`` (ring enabled, running
and not full). ``pool_dma_req_ready`` is low in a cycle with a held-read or
seed take request. A grant is refused (``pool_dma_gnt_ok`` low) while a held
read of the function waits or has claimed words not yet taken, so a ring
take never reduces the words a read was promised.

Seed port and pool manager
--------------------------

The seed port of cm_top goes straight to the pool manager, which also reads
``sfe_src_state`` for the health rule and ``ctl_func_ok`` for the RESET rule
of "Seeds". Seed takes use the take stage and the read pipeline of the
pool SRAM with a fetch job of their own.

DMA ring engine and translation cache
-------------------------------------

One lookup port, valid/ready, carries three kinds of request. Every accepted
request is answered exactly two cycles later, in order.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``dma_atc_lk_valid``, ``atc_dma_lk_ready``
     - 1, 1
     - lookup request
   * - ``dma_atc_lk_kind``
     - 2
     - 0 probe (is the current page cached?), 1 final (number the write),
       2 prefetch (request the page if missing, answer ignored)
   * - ``dma_atc_lk_func``, ``dma_atc_lk_page``
     - 6, 52
     - function and IOVA bits 63:12
   * - ``atc_dma_an_valid``, ``atc_dma_an_hit``
     - 1, 1
     - answer; hit means a valid translation
   * - ``atc_dma_an_untr``
     - 1
     - the page is untranslated only (U set)
   * - ``atc_dma_an_addr``
     - 52
     - host page bits 63:12 (the IOVA page with ``an_untr``)
   * - ``atc_dma_an_seq``
     - 8
     - write number, with a final hit
   * - ``atc_dma_fill``
     - 33
     - one-cycle pulse: a translation of function f was installed
   * - ``atc_dma_clear``
     - 33
     - one-cycle pulse: entries of f were cleared, its requests marked
       stale or one of them withdrawn by the TX arbiter
   * - ``atc_dma_stop_valid``, ``atc_dma_stop_func``
     - 1, 6
     - second fault in a row: shut f's ring down
   * - ``atc_dma_stop_cause``, ``atc_dma_stop_page``
     - 3, 52
     - RING_STATUS cause (4 to 7) and the faulting IOVA page
   * - ``dma_atc_ring_on``
     - 33
     - ring enabled and running, so its current and next pages are kept
   * - ``dma_atc_oldest``
     - 8
     - count of numbered writes retired, modulo 256

- A miss of a probe, a final lookup or a prefetch starts a translation
  request unless one for the page is outstanding or the function's bus
  mastering is off. A probe or final hit makes the entry the ring's current
  page, and a prefetch makes the page its next page. While the ring is on,
  neither is replaced.
- The engine sends lookups only for functions whose ATS enable is high, and
  the cache answers a miss to a lookup of a function whose ATS enable is
  low. Both units act on ``ats_en`` through one register stage at the top
  level, so the fall reaches them in the same cycle.
- The cache gives write numbers from 0 after reset, one per final hit, in
  order. The engine retires numbers in the same order, when the TX arbiter
  takes the write's last beat or when the write is dropped, and a dropped
  write behind an unsent one retires after it. ``dma_atc_oldest`` is
  registered, so it lags by a cycle, which only delays a drain. An
  invalidation that recorded n as the next number to give completes its
  drain once ``(dma_atc_oldest - n) mod 256`` is below 128.
- A clear in the cycle a final lookup is in its first stage makes that
  lookup miss. A final lookup already numbered is covered by the drain.
- After a probe miss the engine waits for a fill or clear pulse of the
  function before it probes again. A clear pulse also makes it probe again
  before the next entry.

DMA ring engine, MSI-X and function control
-------------------------------------------

``dma_msix_valid``, ``dma_msix_func[5:0]``, ``dma_msix_vec``: one-cycle
event pulse, no ready. ``sfe_health_event`` is PF vector 0 and
``ctl_msix_err`` (pulse) PF vector 1. ``dma_flr_done[32:0]`` marks functions
with no ring work left in the engine (nothing staged, numbered or waiting to
be sent, apart from dropped ring writes that wait behind another function's
TLP) while ``ctl_flr_busy`` is set, and ``msix_flr_done[32:0]`` marks
functions in FLR with no message on the port to the TX arbiter. A write or
message whose first beat the arbiter has taken is finished on its port
before either rises, and the arbiter then withdraws it unless it has
started. Function control waits for both.
The pool manager reports double-error words of ring grants as it does for
held reads.

TX arbiter ports
----------------

Each producer port is a packet stream: ``<p>_txa_valid``, ``txa_<p>_ready``,
``<p>_txa_sop``, ``<p>_txa_eop``, ``<p>_txa_data[127:0]``. The first beat is a
descriptor from the descriptor layouts in the TLP include file, and the
payload beats follow.

.. list-table::
   :header-rows: 1

   * - port
     - producer
     - TLPs
   * - ``rxd``
     - RX decode
     - register completions, UR and CA
   * - ``hrt``
     - held-read tracker
     - entropy completions
   * - ``hrt_exp``
     - held-read tracker
     - expired entropy completions that took no pool words
   * - ``dma``
     - DMA ring engine
     - ring entries and write-backs (posted)
   * - ``msix``
     - MSI-X
     - messages (posted)
   * - ``atc_inv``
     - translation cache
     - invalidate completions (posted)
   * - ``atc_req``
     - translation cache
     - translation requests (non-posted, descriptor only)

The three posted ports are merged into one posted queue a whole TLP at a
time, round robin, and enqueue order is the order of that merge. The merge
passes beats straight through, so a producer's TLP counts for register-read
ordering from its first beat and is taken when its last beat is accepted.

Before the arbiter accepts a first beat, the ring engine and MSI-X may
withdraw it, and they do so in the cycle after the TLP may no longer go:

.. list-table::
   :header-rows: 1

   * - producer
     - TLP
     - withdrawn when
   * - ring engine
     - ring write
     - its ring is disabled or stopped (shutdown, bus mastering off or FLR),
       or ATS enable is low for a numbered write or high for a write staged
       untranslated
   * - ring engine
     - write-back
     - its ring is disabled, bus mastering is off or its function is in FLR
   * - MSI-X
     - message
     - its vector may not be sent

A withdrawn TLP is dropped as if it had never left the producer's queue.
Valid stays low for at least one cycle, and the TLP is never offered again.
Other producers never withdraw a beat. A withdrawal frees the posted merge,
which picks again in the next cycle. The arbiter acts on a TLP only from its
first beat accepted, so a withdrawn TLP never counts for register-read
ordering or ``txa_ctl_pending``. The withdrawal waits a cycle because the
valid of a posted producer feeds the ready of all three through the merge.
The ring engine sees ``bus_master_en`` and ``ctl_flr_busy`` through one
register and MSI-X sees them directly, so a first beat accepted in cycle n
needs bus mastering on and no FLR of its function in cycle n-2 for the ring
engine and in cycle n-1 for MSI-X.

A TLP whose first beat has been accepted is always taken whole. It starts
when its first beat enters the arbiter's output buffer, and a started TLP
is sent whole. Until then the arbiter itself withdraws the memory requests
of a function that may no longer issue them: ring writes, write-backs,
messages and translation requests. Completions and invalidate completions
are never withdrawn.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``bus_master_en``, ``ctl_flr_busy``
     - 33, 33
     - from the top and from function control, registered in the arbiter
   * - ``ats_en``
     - 33
     - registered once at the top, as for the ring engine and the cache
   * - ``txa_dma_done``, ``txa_dma_sent``
     - 1, 1
     - the oldest TLP of the ring engine that the arbiter has taken started
       on TX (sent) or was withdrawn
   * - ``txa_msix_done``, ``txa_msix_sent``
     - 1, 1
     - the same for MSI-X messages
   * - ``txa_atc_req_done``, ``txa_atc_req_sent``, ``txa_atc_req_func``,
       ``txa_atc_req_tag``
     - 1, 1, 6, 10
     - the same for translation requests, with the request's function and
       tag

A memory request of function f whose first beat is accepted in cycle a is
withdrawn if, in any cycle from a to the cycle in which it would start,
``bus_master_en[f]`` was low or ``ctl_flr_busy[f]`` high in the cycle
before, or, for a translation request, ``ats_en[f]`` is low at the arbiter.
A memory request therefore starts in cycle n only if its function had bus
mastering on and no FLR in cycle n-1. A withdrawn TLP is granted like any
other but takes no credits, or gives back those counted at its grant, and
its beats leave the port buffer without reaching TX. It counts for
register-read ordering as if it had been sent. The done pulse follows the
start or the first dropped beat by one cycle, in the producer's order, and
pulses for the ring engine and for MSI-X are at least two cycles apart.
The ring engine and MSI-X keep a record of each TLP the arbiter has taken
and apply the same rule from their own registers, so they drop the TLP at
once. The cache frees the slot of a withdrawn request when its report
arrives.

Each port takes beats into an input register and an 8-beat buffer. While
the arbiter grants nothing from a port, at most 9 beats of that port's TLPs
have been accepted, and the three posted producers share the posted port's
9 beats, so at most 4 TLPs of the ring engine or of MSI-X wait on the
arbiter.

``txa_ctl_pending[32:0]`` marks functions with a TLP accepted but not yet
sent. It leaves out the memory requests of a function with bus mastering off
or in FLR that have not started, because the arbiter withdraws them, and
every completion whose descriptor carries the FLR flag. RX decode sets that
flag when ``ctl_flr_busy`` of the request's function is high as it takes the
request's last beat, so function control never waits for the completions
of requests that arrive during an FLR.

Function control
----------------

``ctl_rid[527:0]`` holds the 33 requester IDs (function f in bits
16f+15:16f). ``ctl_func_ok[32:0]`` marks functions that exist and are not in
FLR. ``ctl_flr_busy[32:0]`` marks functions in FLR. Units report FLR
progress with ``hrt_flr_done[32:0]`` (no entry of f left) and
``pool_flr_done[32:0]`` (f's zeroize finished), and errors with
``rxd_ctl_err_valid``, ``rxd_ctl_err_func``, ``rxd_ctl_err_type``,
``rxd_ctl_err_hdr``, ``atc_ctl_err_valid``, ``atc_ctl_err_func``,
``atc_ctl_err_hdr`` (unexpected completions), ``pool_ctl_ded_valid``,
``pool_ctl_ded_func`` and ``cnd_ctl_kat_fail``. Function control takes every
report in the cycle it is offered.

RX decode to translation cache
------------------------------

Translation completions and invalidate requests go on as whole TLPs, in
arrival order, on ``rxd_atc_valid``, ``atc_rxd_ready``, ``rxd_atc_sop``,
``rxd_atc_eop``, ``rxd_atc_data[127:0]`` and ``rxd_atc_func[5:0]``.
