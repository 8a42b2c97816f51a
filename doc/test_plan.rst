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
       pool_starve, pool_ring_cap, pool_flr_pair, pool_reset
     - refill shares against an SV model, caps, level after commit, zeroize
       races, single and double errors, the review cases R1, R3 and R5
   * - source front end
     - sfe_basic, sfe_faults, sfe_recover, sfe_full, sfe_reset, sfe_cutoffs
     - packing against the noise log, detection within the SciPy bounds,
       quarantine, recover, drops, the cutoff table recomputed
   * - held-read tracker
     - hrt_random, hrt_order, hrt_deadline, hrt_burst, hrt_busy, hrt_flr,
       hrt_reset
     - one completion per read, oldest first, deadline, 32 reads at once,
       busy, FLR
   * - RX decode and function control
     - rxd_smoke, rxd_smoke_rinit
     - every row of the error table, register bus, rx_np_ok, requester IDs,
       FLR sequences, error queue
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

Planned
=======

These cases wait for the DMA ring engine, the translation cache and MSI-X.

- Ring writes: 16-word entries only, a double error inside a staged entry
  (DR7), an immediate read racing a ready ring, ring data before write-back
  before MSI-X.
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
