Design review
=============

The plan was reviewed before any RTL was written by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the same kind
followed. Each fault below was fixed in the plan before the RTL, and the
last column names the test that covers it: a top-level test from
``dv/tests/tests.txt``, a unit test (``unit/<unit>:<test>``) or a model
run. An entry marked *not written* has no test yet and is also listed in
:doc:`known_issues`.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Back-to-back 64-byte frames on one SA ran the SA fetch, the job and
       the first AES-256 keystream in series, about 34 cycles a packet
       against 21.5, so red in backed up in both directions.
     - high
     - Header parse at the ingress FIFO's write side into a descriptor
       queue, a setup stage that works ahead, four-entry job queues, and
       a 64-beat lookahead FIFO in al_dec.
     - red_backpressure; unit/enc:small_rate; unit/gcm:throughput_64_frames
   * - An unfragmented 9,198-byte ESP packet is larger than a
       store-and-forward whole-packet FIFO of 1,024 beats, so black in
       hung.
     - high
     - The whole-packet path is cut-through. al_ras trims and marks short
       streams, and al_dec completes them with filler and drops them once.
     - peer_inbound; black_short_long; unit/ras:jumbo_cut_through
   * - Eviction, timeout, completion and release could act on one context
       together, freeing pages twice.
     - high
     - One context state in flops behind one arbitrated port, a pinned
       context while it is written, completion ahead of timeout, one free
       walk.
     - unit/ras:timeout_during_write, unit/ras:evict_during_write, the page
       ownership assertions of al_ras_chk
   * - Changing the MTU or DF policy needed an install, which reset the
       sequence number and repeated nonces under one key.
     - high
     - A MODE command rewrites only the mode fields and keeps key,
       sequence, window and generation.
     - mode_update
   * - Byte counters mixed inner, outer and fragment bytes, and two units
       wrote the inbound dropped-byte counter.
     - medium
     - All byte counters count ingress bytes, each packet carries its
       ingress length, and al_ras and al_dec have their own counters.
     - the conservation check at the end of every top-level test
   * - A 40-byte red packet in a minimum Ethernet frame was taken as a
       length error, and a short stream could send filler under a valid
       ICV.
     - high
     - Longer streams are trimmed. A short stream completes its ESP
       packets with the abort mark on black out and counts once.
     - red_short_long; unit/enc:random; unit/frg:abort_marking
   * - The commit checked only the window bit, so after a large jump a
       reordered or copied old packet was accepted.
     - high
     - The commit repeats the whole check in its read-modify-write.
     - replay; replay model runs (``make model``)
   * - Fragments [0,1480) MF, [2000,2480) last, then [2480,3000) MF
       reached the byte total with a hole and leaked pages.
     - high
     - End-consistency rules poison such a context.
     - unit/ras:fragment_rules (all six orders)
   * - 64 open 9,198-byte datagrams need 2,304 pages against 512, so the
       stated reassembly test could not pass with a full permutation.
     - high
     - The test draws from a window of at most eight open datagrams, and
       the full permutation is the exhaustion case.
     - unit/ras:reassembly_64, unit/ras:buffer_exhaustion
   * - With the ingress FIFO inside gated al_enc, a packet after a long gap
       met tready low while the unit woke.
     - medium
     - The FIFO's write side sits in its own module for the free-running
       clock, and red tready depends on FIFO and descriptor space only.
     - red_backpressure (wake case *not written*, power control)
   * - 256 inbound SAs in 128 four-way buckets overflow a bucket, and
       SPIs from captures cannot be chosen again.
     - medium
     - Two-choice hashing over 256 buckets of four ways.
     - unit/sad:table
   * - The plan claimed that light traffic stays on two lanes, but each
       packet's prefill spreads over up to eight.
     - low
     - The claim was corrected.
     - unit/gcm:light_load (0.69 lanes busy at 10% load)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A 100-byte black frame whose total length says 60,000 made al_dec
       post a 60,000-byte job. The commit FIFO filled before the packet's
       end, and the inbound path hung until reset.
     - high
     - al_ras drops whole packets longer than 9,472 bytes as malformed,
       and al_dec drops an ESP length outside 36 to 9,452 bytes before any
       job is posted.
     - black_bogus_length
   * - The byte-fair merge let hundreds of small packets of one SA overtake
       waiting jumbo datagrams of the same SA, pushing them below the
       replay window.
     - high
     - A ready datagram is overtaken by at most 128 whole packets, and the
       borrowed bytes stay in the deficit. The limit counts for every ready
       datagram from the moment it became ready, not only for the head of
       the ready queue.
     - ras_replay_merge; unit/ras:overtake_limit; unit/ras:overtake_queue
   * - Red in could accept 42 minimum frames while only four descriptors
       existed, so packets and SA indices came apart when black out
       stalled.
     - high
     - 64 descriptor slots, and red tready includes descriptor space.
     - black_out_stall; unit/enc:slots
   * - With completed datagrams still holding pages, a new fragment evicted
       a live datagram that would have completed.
     - high
     - Black in stalls while completed datagrams hold pages, and eviction
       happens only when none does.
     - unit/ras:completed_hold_pages, unit/ras:open_evicted_when_short
   * - A deleted SA left its SPI in the table, and a refused rekey had
       already overwritten the live SA.
     - high
     - Delete and replacement remove the old SPI, and an install checks
       for a duplicate and a free way before it writes anything.
     - delete_reinstall; rekey_refused; unit/sad:table
