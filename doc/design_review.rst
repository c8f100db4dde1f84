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

Review of the RTL
-----------------

The landed RTL was read unit by unit as for a tape-out review, with a clean
run of ``.ci/run``, and the findings below were sent back. The power control
work that followed added its own cases, which are listed here too. Figures
from ``make synth`` are for a unit placed alone.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The dispatcher's lane pick drove the lane load, which selected the
       round-1 inputs of a whole AES round and the key-schedule step in the
       same cycle, so the pick, its fan-out to about 400 mux inputs per lane
       and a full round formed one path (-1.82 ns at the slow corner).
     - high
     - The issue bus ends in each lane's state, key and round registers,
       whose load select sits behind the round logic, and round 1 runs from
       them in the next cycle. The last round writes a result register, so a
       lane takes its next block during its last round and still needs 10 or
       14 cycles a block. Only the latency grows, by one cycle.
     - unit/gcm (all tests); ``make throughput`` (lanes busy unchanged);
       ``make synth SYN_PLACE=1 SYN_TOP=al_gcm`` (+3.02 ns through the load bit)
   * - An APB read of a statistic went from paddr through the 48-to-1
       counter mux into prdata in one cycle and missed timing by 1.48 ns
       under the 5 ns input budget.
     - high
     - paddr is decoded into registers in the setup phase, and a
       statistics read has exactly one wait state in which the counter is
       copied into the read register. Since then the plain registers are
       read from eight block registers loaded in the setup phase, and the
       registers that events change are read live in the access phase.
     - registers; every top-level test (the APB driver checks the wait
       states of every access); unit/csr:stats_random;
       unit/csr:apb_reset_release
   * - The replay top and window SRAMs deliver their data 5.3 ns after the
       clock, and the 64-bit window test of a commit missed the commit status
       by 1.21 ns at the slow corner.
     - high
     - A register stage on the macro outputs. The replay engine takes four
       cycles a request and serves one at a time, so a lookup or commit
       behind a commit of the same SA reads after its write without
       forwarding. Every RAM output of al_sad is now used only in the cycle
       after its read.
     - replay; replay_commit_recheck; replay_install_sweep;
       replay_back_to_back; rekey_in; esn_window_wrap; ras_replay_merge;
       unit/sad:replay; the sad_replay proofs; ``make model``;
       ``make synth SYN_PLACE=1 SYN_TOP=al_sad`` (+5.34 ns out of the replay macros)
   * - The al_enc descriptor slots (64 x 69 bits) and end records (64 x 27
       bits), and the al_dec lookahead FIFO (64 x 88 bits), were flop arrays
       above the 4,096-bit limit.
     - medium
     - All three sit behind al_ram_2p, which maps a 64-word array onto 64x32
       and 64x22 two-port macros. In al_enc the head record sits in flops
       and the macro's output register holds the next one, and a record
       written into an empty queue goes straight to the head. In al_dec a
       one-beat input register sits in front of the RAM and a two-beat
       prefetch behind it. Neither read latency costs a cycle.
     - tput_64 to tput_load10; unit/enc:slots; unit/enc:small_rate;
       unit/dec:throughput; unit/dec:small; ``make synth`` of al_enc
       (37,457 to 15,309 cells) and al_dec (38,470 to 19,784 cells)
   * - No top-level test evicted a context, and the top-level cover point
       for the evicted drop was reached only by the al_ras unit test.
     - medium
     - All fragments of 64 jumbo datagrams in one random order with short
       datagrams among them, random flow on all four streams and red
       traffic, checked against the model, then one timeout and a workload
       that needs all 512 pages. Top-level cover point c_top_ras_evicted.
     - ras_exhaust
   * - The throughput sweep ran at a black MTU of 1,492 only.
     - medium
     - Rows at the 1,024-byte MTU with both sides fragmenting, for 1024,
       1280 and 1518-byte frames and the mix.
     - tput_1024_m1024; tput_1280_m1024; tput_1518_m1024; tput_mix_m1024
   * - Several lint waivers in al_enc, al_dec and al_sad had no reason on
       the line above them.
     - low
     - Every waiver has its reason on the line above it.
     - ``make lint``
   * - Yosys reported conflicting drivers on a loop variable that two
       combinational blocks of al_sad_spi shared.
     - low
     - Each loop has its own variable.
     - ``make elab``
   * - A gated unit's valid, pop or pulse held by stopped flops would act in
       every cycle of a free-running neighbour, and an idle unit could still
       select a RAM while its hysteresis kept the clock running.
     - high
     - Every unit reports busy for everything it holds, including the
       valids and pulses it drives, its readies are ANDed with its
       registered enable, and its RAM selects follow its work. al_enc keeps
       only its ingress write side on the free-running clock.
     - pwr_stress_hyst0; pwr_stress_force; the gated-domain assertions in
       al_top_chk and the unit checkers; every unit testbench with a random
       hysteresis that includes 0
   * - A beat between the al_dec lookahead RAM and its prefetch stage shows
       in neither the RAM level nor the output valid, so a busy taken from
       those two dropped for a cycle while the beat was still inside.
     - medium
     - A count of the beats held from take to pop feeds busy.
     - unit/dec:power
   * - csr_cmd_valid is a pulse without a ready, so an SA command sent
       while the SA store's clock was stopped would be lost.
     - high
     - The command stays pending and wakes the SA store, and the pulse goes
       out only in a cycle in which its enable is high.
     - unit/csr:cmd_gated; rekey_in; mode_update
   * - With PWR_HYST7 at 0, an exception report queued or lost did not wake
       the statistics domain, so its EXC_REPORTS or EXC_LOST increment was
       lost while the statistics clock was stopped.
     - medium
     - Increments pass one register on the free-running clock, wake the
       domain as they arrive and keep it busy while held, and the wake
       includes exception reports queued or lost.
     - unit/csr:stats_gated; unit/csr:power_random
   * - The lane average, red-in backpressure at 10% load and the wake bound
       were not measured.
     - medium
     - Figures from the top checker's enable counts and from the same
       packet sent warm and from a stopped engine, plus stress with every
       hysteresis at 0 and with the power registers rewritten in traffic.
     - pwr_load10; pwr_wake; pwr_registers; pwr_stress_hyst0;
       pwr_stress_force (``make power``)
   * - al_ras was never placed or timed. Its first placed run had -7.55 ns
       from the fragment writer's new-fragment flag through the extent
       compare, and -6.76 ns from the ready-queue read mux through the
       merger into its deficit.
     - high
     - The paths were pipelined: the extent row and the compare results
       are registered, the ready-queue head sits in a register, the deficit
       is updated a beat later, bank and page-table read data are
       registered at the macros, and the short-stream compare runs after
       ``tlast``. The figure left is in :doc:`known_issues`.
     - ``make synth SYN_PLACE=1 SYN_TOP=al_ras SYN_FILES=rtl/ras.f`` (-7.55 ns to
       -0.66 ns over four runs)
   * - al_ras set up each fragment after the one before, about 17 cycles
       for a 1,020-byte fragment at the 1,024-byte MTU, so back-to-back
       fragments could not keep the inbound rate.
     - medium
     - al_ras_setup looks up, checks and reserves the next fragment while
       al_ras_frag writes the current one. The parser's beat queue is 32
       beats deep, and for the same datagram the writer's pending row is
       forwarded to the setup and the context stays pinned across the
       handover.
     - tput_1024_m1024; tput_1280_m1024; tput_1518_m1024; tput_mix_m1024;
       unit/ras:fragment_rate; unit/ras:back_to_back_rules

Key-exchange engine
-------------------

The plan of al_kex was reviewed the same way before its RTL, by one
reviewer covering ordinary operation, limits and errors, and the budgets.
The reviewer recomputed the budgets and found them sound (about 582,000 to
625,000 cycles per P-256 command against 800,000, about 201,000 to 217,000
for X25519 against 240,000, and 27 to 30 of the 32 slots for verify). The
faults below were fixed in the plan. ``kex:<test>`` names a top-level test
of al_kex from ``dv/kex/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - After the RAM clear the engine clock stops with its hysteresis. The
       host then writes d and u through the operand window, but the RAM
       sits in the gated domain and sees no clock edge, so the writes are
       lost and key generation runs on d = 0. A test that writes inside
       the hysteresis passes and hides it.
     - high
     - A window access starts the engine clock in its setup phase and holds
       ``pready`` low for one cycle while the clock starts, and the
       hysteresis keeps it running through a burst.
     - kex:k1_gated_window; kex:hyst; unit/kex_apb:window_gated
   * - p256 and n lie close to 2^256. With a = p - 1 and b = 1 the sum is p
       without a carry, so a correction chosen by the carry alone returns p
       instead of 0. With a = b = p - 1 the sum carries, so a choice by the
       borrow alone returns the wrapped sum. The multiplier's result before
       its final subtraction is below 2m and can set bit 256. Random tests
       meet this about once in 2^32 additions.
     - medium
     - An addition takes the corrected value when the sum carried or the
       correction did not borrow. The multiplier compares all 257 bits of
       its result with the modulus.
     - unit/kex_arith:corners; unit/kex_mont:k2 (results in [m, 2^256)
       and with bit 256 set); kex:k2_cases (an ADD inside ECDH and
       ECDSA_SIGN reaching a + b = m and a = b = m - 1); kex:k2_corners
   * - RFC 7748's repeated-call vectors need 1,000 and 1,000,000 X25519
       calls, about 2x10^8 and 2x10^11 cycles, far past the time of CI.
     - low
     - The 1,000-call vector runs outside CI. The million-call vector is
       not run.
     - ``make kex-x25519-1000``; kex:x25519_rfc and kex:x25519_dh in CI

Policy classifier
-----------------

The plan of al_pcl was reviewed the same way before its RTL, by one
reviewer covering ordinary operation, limits and errors, and the budgets.
The reviewer recomputed the budgets and found them sound: the verdict 27 to
30 cycles after the key against 40, the first beat out near cycle 36
against 48, a 64-beat FIFO against about 53 beats of delay, keys at least
three cycles apart for packets of 20 bytes and more, and an enabled
fraction near 11% at 10% load against 15%. ``pcl:<test>`` names a
top-level test of al_pcl from ``dv/pcl/tests.txt`` and ``pcl-chain:<test>``
one of the chained al_top and al_pcl tests.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A malformed runt between two good packets had no place in the
       verdict order. Its immediate drop paired with the first packet's
       FIFO slot, so the good packet was dropped, the runt reached the LAN
       and the third packet left with the wrong class. Giving runts issue
       slots instead let a stream of runts starve the command tokens, and a
       long ``m_axis`` stall overflowed a small verdict queue before
       ``s_axis`` saw backpressure.
     - high
     - The parser pushes one descriptor per packet in arrival order,
       holding the malformed mark or a pending lookup, and only real keys
       take issue slots. The descriptor queue holds 64 and the verdict
       queue 22. ``s_axis_tready`` falls when the packet FIFO or the
       descriptor queue is full, which keeps the verdict queue within its
       22, because every queued verdict has a packet of at least three
       beats in the 64-beat FIFO.
     - pcl:runts_command; pcl:stall_runts; the queue assertions of
       ``dv/checkers/al_pcl_out_chk.sv``
   * - Two banks of one-entry rows are cuckoo hashing with buckets of one,
       which fails above half load. About 69 rows per bank are no flow's
       choice at 1,024 flows, and a bank-0-first insert reports FULL near
       180 random flows.
     - high
     - Rows of two entries (2,048 slots) with four keys compared per
       lookup, the host's bounded cuckoo walk in :doc:`pcl_interface`, and
       DELETE clears every copy of the key.
     - pcl:flows_1024 (1,024 random flows placed and each looked up);
       pcl:exact_ops (FULL, the walk and moves between banks under
       traffic)
   * - The prefix-address bit and the default rule bypassed the token
       order. Switching the bit mid-table walked destinations through
       source prefixes, and a default change could reach keys issued
       before an earlier prefix write, giving verdicts under neither
       policy.
     - medium
     - Both change only through command tokens in order with the keys.
       Each key carries its address from issue, and the bit changes only
       with CLEAR.
     - pcl:default_after_prefix; pcl:clear_traffic (with and without an
       address-bit change); the ordering proof of ``make formal``
   * - Non-initial fragments have zero ports, so fragments of a flow
       permitted only by an exact entry missed and were discarded by the
       default, and an exact entry with zero ports would also admit real
       packets with ports 0 and 0.
     - medium
     - A non-initial-fragment bit in the key. Fragments are matched
       statelessly as RFC 4301, section 7 allows, by the rule stated in
       :doc:`pcl_interface`.
     - pcl-chain:pcl_chain_fragment_entry and
       pcl-chain:pcl_chain_no_fragment_entry (al_top with inner
       pre-fragmentation into al_pcl); pcl:fragments
   * - CLEAR's 512 tokens in no stated order could clear an exact row
       before the level-0 entry that covers the same flow, so a key issued
       mid-CLEAR got a discard from neither the old tables nor the cleared
       ones.
     - low
     - CLEAR empties all of level 0 first, then the exact table.
     - pcl:clear_traffic (every packet's verdict the one before or after
       the CLEAR)
