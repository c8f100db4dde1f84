Coverage
========

We measure line and branch coverage of the RTL with Verilator's own
coverage (``--coverage-line --coverage-user``, no toggle coverage). Line
coverage in Verilator also places a point on every branch of an ``if``, an
``else`` and a ``?:``, and these points give the branch figures. The target
is 90% of lines and 90% of branches over the whole RTL after exclusions.
al_kex and al_pcl are blocks of their own and are measured and reported on
their own, with the same target (see `al_kex`_ and `al_pcl`_ below).

Flow
----

``make coverage`` runs ``dv/cov/run_cov.sh`` through ``dv/cov/cov.mk`` and
builds everything in ``build/cov``:

#. The top-level testbench is built from the same sources as
   ``dv/tb/tb.mk`` (the ``rtl/*.f`` lists, the bound checkers, the testbench
   and the reference model) with coverage on.
#. Every test in ``dv/tests/tests.txt`` runs on seed 7, eight at a time,
   and each writes its own file ``build/cov/dat/top-<test>.dat``.
#. The unit testbenches of csr, dec, frg, gcm, ras and sad are built from
   copies of their Makefiles in ``build/cov/unit`` with the coverage options
   added, and run on seed 7 beside the top-level tests. The sad and ras
   builds also bind ``dv/cov/al_sad_cov.sv`` and ``dv/cov/al_ras_cov.sv``,
   which hold some cover points of the plan (see below). The unit Makefiles
   do not know about these files, so the flow clears a unit's build whenever
   its bind file or cover file changes.
#. ``verilator_coverage`` merges all files into ``build/cov/merged.dat``.
   ``dv/cov/cov_report.py`` keeps the points in ``rtl/``, sums them over
   instances and parameter sets, applies ``dv/cov/exclusions.txt`` and
   prints the table and the cover points. A line counts as covered when any
   point that spans it was hit.
#. The remaining points go to ``build/cov/rtl.dat`` and are annotated into
   ``build/cov/annotated``, where a missed line starts with ``%000000``.
   ``build/cov/missed.txt`` lists the missed lines and branches by file and
   line.

The run fails when a tool, a source or a coverage file is missing, when a
build or a test fails (a test listed in ``dv/tests/known_failures.txt``
still has to write its coverage file), when either total is below 90%, when
an exclusion matches nothing or matches a point that was hit, or when a
cover point of the plan is missing, never hit or listed wrongly (see
below).

Verilator keeps the counters inside the model, and no testbench writes them.
The flow therefore binds ``al_cov_dump`` (``dv/cov/al_cov_dump.sv``) into
the top module of every build. Its final block calls a DPI function that
writes the counters to the file named by ``+verilator+coverage+file+`` or
by ``AL_COV_FILE``, and a testbench that builds one model per test gets one
numbered file per model. The enc unit testbench deletes its models without
calling ``final()``, so it cannot write coverage and is left out. al_enc is
measured by the top-level tests alone.

A clean run took under nine minutes on eight shared cores, about five of
them in the top-level build, and a run with the builds up to date took
five. The coverage set-up function that Verilator
generates has over 20,000 calls, so the flow splits functions
(``--output-split-cfuncs 1000``) to keep gcc from spending many minutes on
it.

Results
-------

Measured with ``make coverage`` (``make -f dv/cov/cov.mk coverage``) on
seed 7, every top-level test and the seven unit testbenches, after
exclusions.

.. list-table::
   :header-rows: 1
   :widths: 14 20 12 20 12 12

   * - Unit
     - Lines hit
     - Lines
     - Branches hit
     - Branches
     - Excluded
   * - enc
     - 457 of 457
     - 100.00%
     - 166 of 166
     - 100.00%
     - 0
   * - gcm
     - 365 of 365
     - 100.00%
     - 155 of 156
     - 99.36%
     - 1
   * - frg
     - 152 of 152
     - 100.00%
     - 40 of 40
     - 100.00%
     - 2
   * - sad
     - 418 of 421
     - 99.29%
     - 200 of 200
     - 100.00%
     - 0
   * - ras
     - 881 of 889
     - 99.10%
     - 344 of 354
     - 97.18%
     - 2
   * - dec
     - 388 of 388
     - 100.00%
     - 170 of 170
     - 100.00%
     - 2
   * - csr
     - 370 of 370
     - 100.00%
     - 109 of 110
     - 99.09%
     - 0
   * - common
     - 62 of 62
     - 100.00%
     - 29 of 29
     - 100.00%
     - 1
   * - top
     - none
     - n/a
     - none
     - n/a
     - 0
   * - Total
     - 3,093 of 3,104
     - 99.65%
     - 1,213 of 1,225
     - 99.02%
     - 8

al_top holds only instances and continuous assignments, which carry no
line or branch points, so the top row is empty.

Exclusions
----------

Every exclusion is a line of ``dv/cov/exclusions.txt`` with its reason. A
pattern names the point by its source text rather than its line number, so
edits above it do not move it. Points inside an excluded arm go with it.
There are two classes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Class
     - Reason
   * - ``default`` arms of state registers (al_dec_check, al_dec_parse,
       al_frg_emit, al_frg_plan, al_gcm_comb, al_ras_drop)
       and the empty ``default`` of the context operation code in
       al_ras_ctx
     - Each register is reset to a named state and only ever loaded with
       named states (checked against every assignment), and the fragment
       writer never drives operation code 3. The arms stay in the RTL as a full
       case for synthesis.
   * - Two-entry shift of the prefetch buffer in al_fifo_ram
     - A read is issued only while the buffered and pending entries, after
       this cycle's pop, stay below two. A read therefore returns into a
       buffer that holds at most one entry, and the branch for two is
       unreachable.

Uncovered areas
---------------

All remaining misses are stall and rare-event paths. The largest, with the
test that would reach them:

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Unit
     - Missed
     - Test that would cover it
   * - ras
     - Fragment lookup with no free and no evictable context
       (``F_WAIT`` in al_ras_frag), page pool exhausted
       (``AL_ST_RAS_NO_ROOM``), a fragment with no payload after its
       header, and a poison decision while the walker is busy
     - A ras unit test that opens 64 datagrams and holds them open while
       more fragments arrive, one that fills the 8 KB page pool with
       incomplete datagrams, and a zero-length fragment
   * - ras
     - Lost grants in the walker (``W_START``, ``W_ROW``, ``W_PUSH``,
       ``W_END``) and in the allocator, and a full output queue in the
       release path at its header and flush beats
     - Timeouts and poisoning of many contexts while fragments stream and
       black out (through al_dec) is stalled
   * - ras
     - Saturation of the whole-packet beat counter in al_ras_whole, and a
       stalled exception port during the drop snapshot in al_ras_drop
     - A black packet longer than the counter's range, and a drop while
       the exception queue is full
   * - ras
     - The range flag of al_ras_whole once the beat counter has saturated
       (the same long packet as above)
     - A black packet longer than the counter's range
   * - sad
     - A command whose pulse is first seen in the cycle after the
       initialization walk ends, which is answered BUSY (al_sad_cmd)
     - A sad unit test that writes SA_CMD in the exact cycle the
       initialization ends
   * - enc
     - al_sad not ready for an SA fetch (``ST_FETCH`` in al_enc_setup)
     - A top-level test that keeps al_sad busy with commands while red
       traffic flows, or the enc unit testbench once it calls ``final()``
   * - gcm
     - Output FIFO full at the third tail beat (``ST_TAIL2`` in al_gcm_comb)
     - Red out stalled while packets with an odd region length finish
   * - csr
     - A report beat past ``MAX_BEATS``, which al_csr_exc drops
     - A csr unit test whose exception source sends a longer report. The
       units never send one, so this may become an exclusion once that is
       shown

Cover points
------------

The test plan's cover points are ``cover property`` statements at the end of
``dv/checkers/al_top_chk.sv``. They look at al_top's ports and at the wires
between its units, and Verilator counts each one in every cycle in which it
holds (``--coverage-user``). ``dv/cov/cover_points.txt`` lists them by name.
The run fails when a listed point is not in the coverage data, when a point
that must be hit was never hit, when an excluded point was hit, and when a
known gap is still at zero or has been hit, so the list is kept up to date.

A drop reason counts when the drop channel or the note channel of its unit
names its counter, because both increment it.

The unit testbenches of al_sad and al_ras reach command statuses and
reassembly drops that no top-level test sends, so the same points are also
bound to the ports of those two units (``dv/cov/al_sad_cov.sv`` and
``dv/cov/al_ras_cov.sv``) under the same names. The report adds up the hits
of every point of one name. The table gives both counts, from one run of
``make coverage`` on seed 7.

The loss of an exception report happens inside al_pwr_csr, and no wire of
al_top shows it. We therefore cover the host reading a nonzero EXC_LOST
counter, which the testbench does at the end of every test.

.. list-table::
   :header-rows: 1
   :widths: 26 46 14 14

   * - Name
     - Stands for
     - Top-level hits
     - Unit hits
   * - ``c_drop_out_malformed``
     - OUT_MALFORMED counted
     - 11
     - n/a
   * - ``c_drop_out_oversize``
     - OUT_OVERSIZE counted
     - 8
     - n/a
   * - ``c_drop_out_sa_invalid``
     - OUT_SA_INVALID counted
     - 62
     - n/a
   * - ``c_drop_out_sa_expired``
     - OUT_SA_EXPIRED counted
     - 7
     - n/a
   * - ``c_drop_out_df``
     - OUT_DF counted
     - 196
     - n/a
   * - ``c_drop_out_length``
     - OUT_LENGTH counted
     - 39
     - n/a
   * - ``c_drop_ras_malformed``
     - RAS_MALFORMED counted
     - 26
     - 222
   * - ``c_drop_ras_not_esp``
     - RAS_NOT_ESP counted
     - 152
     - 92
   * - ``c_drop_ras_frag_off``
     - RAS_FRAG_OFF counted
     - 201
     - 59
   * - ``c_drop_ras_duplicate``
     - RAS_DUPLICATE counted
     - 2
     - 10
   * - ``c_drop_ras_overlap``
     - RAS_OVERLAP counted
     - 1
     - 9
   * - ``c_drop_ras_too_many``
     - RAS_TOO_MANY counted
     - 1
     - 5
   * - ``c_drop_ras_too_large``
     - RAS_TOO_LARGE counted
     - 2
     - 1
   * - ``c_drop_ras_end``
     - RAS_END counted
     - 6
     - 12
   * - ``c_drop_ras_evicted``
     - RAS_EVICTED counted
     - 351
     - 372
   * - ``c_drop_ras_timeout``
     - RAS_TIMEOUT counted
     - 100
     - 137
   * - ``c_drop_ras_no_room``
     - RAS_NO_ROOM counted
     - 0 (excluded)
     - 0 (excluded)
   * - ``c_drop_ras_poisoned``
     - RAS_POISONED counted
     - 35
     - 114
   * - ``c_drop_dec_short``
     - DEC_SHORT counted
     - 62
     - n/a
   * - ``c_drop_dec_length``
     - DEC_LENGTH counted
     - 4
     - n/a
   * - ``c_drop_dec_no_sa``
     - DEC_NO_SA counted
     - 22
     - n/a
   * - ``c_drop_dec_replay``
     - DEC_REPLAY counted
     - 41
     - n/a
   * - ``c_drop_dec_icv``
     - DEC_ICV counted
     - 124
     - n/a
   * - ``c_drop_dec_pad``
     - DEC_PAD counted
     - 12
     - n/a
   * - ``c_drop_dec_next_header``
     - DEC_NEXT_HEADER counted
     - 14
     - n/a
   * - ``c_drop_dec_dummy``
     - DEC_DUMMY counted
     - 8
     - n/a
   * - ``c_drop_dec_inner``
     - DEC_INNER counted
     - 15
     - n/a
   * - ``c_drop_dec_stale``
     - DEC_STALE counted
     - 41
     - n/a
   * - ``c_drop_dec_replay_commit``
     - DEC_REPLAY_COMMIT counted
     - 133
     - n/a
   * - ``c_cmd_ok``
     - SA command answered OK
     - 386
     - 1,667
   * - ``c_cmd_busy``
     - SA command answered BUSY (during initialization)
     - 0
     - 14
   * - ``c_cmd_dup_spi``
     - SA command answered DUP_SPI
     - 1
     - 144
   * - ``c_cmd_table_full``
     - SA command answered TABLE_FULL
     - 0
     - 3
   * - ``c_cmd_not_valid``
     - SA command answered NOT_VALID
     - 4
     - 221
   * - ``c_cmd_bad_arg``
     - SA command answered BAD_ARG
     - 4
     - 242
   * - ``c_commit_stale_install``
     - Commit answered STALE for an SA whose last inbound command was a successful install, so an install landed between the packet's lookup and its commit
     - 41
     - n/a
   * - ``c_commit_replay``
     - Commit answered REPLAY
     - 133
     - n/a
   * - ``c_fetch_expired``
     - Outbound fetch answered EXPIRED
     - 7
     - n/a
   * - ``c_fetch_reserve_many``
     - Outbound fetch answered OK with a count above 1 (pre-fragmentation)
     - 88
     - n/a
   * - ``c_fetch_reserve_max``
     - Outbound fetch answered OK with a count of 10, the most pieces
     - 1
     - n/a
   * - ``c_black_abort``
     - Black frame leaves with ``m_black_tuser`` on its ``tlast`` beat
     - 48
     - n/a
   * - ``c_lanes_all_busy``
     - All eight bits of ``gcm_lane_busy`` high in one cycle
     - 3,256,886
     - n/a
   * - ``c_jobs_both_dirs``
     - ``enc_job_valid`` and ``dec_job_valid`` high together, so outbound and inbound jobs wait for the pool at once
     - 140
     - n/a
   * - ``c_exc_lost``
     - The host reads a nonzero low word of the EXC_LOST counter
     - 1
     - n/a
   * - ``c_top_ras_evicted``
     - RAS_EVICTED counted at the top level (bound from the testbench)
     - 351
     - n/a
   * - ``c_apb_stat_wait``
     - a statistics read in its wait state
     - 6,946
     - n/a
   * - ``c_pwr_cmd_waits``
     - an SA command held until the SA store's clock runs
     - 332
     - n/a
   * - ``c_pwr_enc_woken``
     - the enc domain woken from a stopped clock
     - 8,605
     - n/a
   * - ``c_pwr_gcm_out_woken``
     - the gcm out domain woken from a stopped clock
     - 18,093
     - n/a
   * - ``c_pwr_frg_woken``
     - the frg domain woken from a stopped clock
     - 13,852
     - n/a
   * - ``c_pwr_sad_woken``
     - the sad domain woken from a stopped clock
     - 44,755
     - n/a
   * - ``c_pwr_gcm_in_woken``
     - the gcm in domain woken from a stopped clock
     - 12,122
     - n/a
   * - ``c_pwr_ras_woken``
     - the ras domain woken from a stopped clock
     - 7,840
     - n/a
   * - ``c_pwr_dec_woken``
     - the dec domain woken from a stopped clock
     - 3,647
     - n/a
   * - ``c_pwr_stats_woken``
     - the stats domain woken from a stopped clock
     - 45,214
     - n/a
   * - ``c_pwr_lane_woken``
     - an AES lane woken from a stopped clock
     - 34,908
     - n/a

Excluded point
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Point
     - State
     - Reason
   * - ``c_drop_ras_no_room``
     - excluded
     - With 512 pages and at most 37 pages a datagram, a fragment that is
       short of pages either evicts an open datagram or waits for completed
       ones to leave, so the no-room drop is never taken (see
       :doc:`known_issues`). The ras unit test ``no_room_own_only`` runs the
       nearest reachable case and does not hit it either.

Further cover properties
~~~~~~~~~~~~~~~~~~~~~~~~

Beyond the plan, we recommend these cover properties in the unit checkers:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Checker
     - Cover property
   * - ras
     - Eviction of the oldest open context, each poison reason (overlap,
       17th fragment, end beyond 9,472 bytes, conflicting last fragment),
       exact duplicate, timeout, 64 contexts open
   * - sad
     - Install into the second hash choice, replay window shift by more
       than its width, ESN high-half carry, sequence limit reached with ESN
       off and on
   * - enc
     - DF drop with an exception, SA fetch stall, descriptor queue full
   * - gcm
     - AES-256 and AES-128 jobs in flight together, H update while jobs are
       queued, odd region tail
   * - frg
     - Fragmented packet at each MTU, last fragment of one beat
   * - dec
     - Each drop reason at its precedence, commit FIFO nearly full
   * - csr
     - Exception queue overflow inside al_csr_exc, statistic high word
       latched, command while busy
   * - top
     - Reset asserted mid-packet in each direction, both directions at
       line rate at once

al_kex
------

``make coverage`` measures al_kex after the IPsec engine, with
``dv/cov/run_kex_cov.sh``, and fails if either run fails. The script
builds the al_kex testbench from the sources and options of
``dv/kex/kex.mk`` with the coverage options added and ``al_cov_dump``
bound to al_kex, runs every test of ``dv/kex/tests.txt`` on seed 7 and
reports with ``cov_report.py``, all in ``build/cov/kex``. The report counts
only ``rtl/kex`` and the common wrappers that al_kex uses
(``--units kex,common``), applies ``dv/cov/kex_exclusions.txt`` and checks
the ``c_kex_`` points of ``dv/cov/cover_points.txt`` (``--plan-prefix``).
The IPsec report leaves those points out (``--plan-skip-prefix``). The
al_kex unit testbenches are not part of the run, because the top-level
tests already reach every line.

The figures below are from a ``make coverage`` run inside ``.ci/run`` on a
clean clone, on the RTL with the landing registers of al_kex_arith and the
reworked accumulator of al_kex_mont. The al_kex part took 74 s on the
shared, busy machine, of which the build took 28 s.

.. list-table::
   :header-rows: 1
   :widths: 14 20 12 20 12 12

   * - Unit
     - Lines hit
     - Lines
     - Branches hit
     - Branches
     - Excluded
   * - kex
     - 763 of 763
     - 100.00%
     - 152 of 152
     - 100.00%
     - 3
   * - common
     - 16 of 16
     - 100.00%
     - 8 of 8
     - 100.00%
     - 0
   * - Total
     - 779 of 779
     - 100.00%
     - 160 of 160
     - 100.00%
     - 3

The common row holds al_rst_sync, al_clk_gate, al_ram_2p and
al_sram_2p_macro as al_kex builds them.

Exclusions
~~~~~~~~~~

The three exclusions are ``default`` arms that no reachable value selects,
kept so that synthesis sees a full case.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Arm
     - Reason
   * - ``reg_value`` in al_kex_apb
     - ``reg_index_q`` has three bits and the case lists all eight
       registers.
   * - ``seq_state_q`` in al_kex_seq
     - The register is reset to ``ST_INIT`` and loaded only with the five
       named states, so codes 5 to 7 never occur.
   * - Past the table in al_kex_prog
     - The program counter stays inside the table, which
       ``a_pc_in_range`` in al_kex_seq_chk and ``a_pc_range`` in al_kex_chk
       check.

Cover points
~~~~~~~~~~~~

The al_kex test plan's cover points are ``cover property`` statements in
``dv/checkers/al_kex_cov_chk.sv`` and, for the constant-time check,
``dv/checkers/al_kex_ct_chk.sv``. Both are bound to al_kex in every build of
its testbench. A command ends in the cycle of ``seq_done``, and an EXIT is
taken when it executes with a nonzero error code. The hits are from the run
above.

.. list-table::
   :header-rows: 1
   :widths: 30 56 14

   * - Name
     - Stands for
     - Hits
   * - ``c_kex_x25519_done``
     - X25519 ended with NONE
     - 22
   * - ``c_kex_keygen_done``
     - P256_KEYGEN ended with NONE
     - 12
   * - ``c_kex_ecdh_done``
     - P256_ECDH ended with NONE
     - 7
   * - ``c_kex_sign_done``
     - ECDSA_SIGN ended with NONE
     - 11
   * - ``c_kex_verify_valid``
     - ECDSA_VERIFY ended with NONE (valid signature)
     - 8
   * - ``c_kex_clear_done``
     - CLEAR ended
     - 16
   * - ``c_kex_err_key_range``
     - a command ended with KEY_RANGE
     - 26
   * - ``c_kex_err_nonce_range``
     - a command ended with NONCE_RANGE
     - 3
   * - ``c_kex_err_point_invalid``
     - a command ended with POINT_INVALID
     - 6
   * - ``c_kex_err_zero_result``
     - a command ended with ZERO_RESULT
     - 3
   * - ``c_kex_err_sig_retry``
     - a command ended with SIG_RETRY
     - 2
   * - ``c_kex_err_sig_range``
     - a command ended with SIG_RANGE
     - 3
   * - ``c_kex_err_sig_invalid``
     - a command ended with SIG_INVALID
     - 3
   * - ``c_kex_exit_keygen``
     - P256_KEYGEN left at its EXIT after a failed input check
     - 20
   * - ``c_kex_exit_ecdh``
     - P256_ECDH left at its EXIT
     - 6
   * - ``c_kex_exit_sign``
     - ECDSA_SIGN left at its EXIT
     - 6
   * - ``c_kex_exit_verify``
     - ECDSA_VERIFY left at its EXIT
     - 6
   * - ``c_kex_start_busy``
     - a CTRL write refused because a command runs
     - 21
   * - ``c_kex_start_init``
     - a CTRL write refused during initialization
     - 4
   * - ``c_kex_start_unknown``
     - a CTRL write refused while idle, so for its unknown code
     - 18
   * - ``c_kex_window_busy``
     - a window access refused because a command runs
     - 56
   * - ``c_kex_window_init``
     - a window access refused during initialization
     - 14
   * - ``c_kex_window_gated``
     - a window access set up with the engine clock stopped, completed with its extra wait state
     - 235
   * - ``c_kex_start_gated``
     - a command started by a CTRL write with the engine clock stopped
     - 5
   * - ``c_kex_back_to_back``
     - a start within 8 cycles of the previous ``seq_done``
     - 8
   * - ``c_kex_irq``
     - ``irq`` high (cycles)
     - 17,489,611
   * - ``c_kex_reset_busy``
     - ``rst_n`` asserted while a command runs
     - 1
   * - ``c_kex_access_first_cycle``
     - ``psel`` high in the first cycle after the internal reset
     - 3
   * - ``c_kex_ct_compared``
     - a whole command compared by ``a_ct_trace`` with an earlier one of its code
     - 59
   * - ``c_kex_ct_parted``
     - a command parted from its reference at an EXIT that only one of them took
     - 7

al_pcl
------

``make coverage`` measures al_pcl last, with ``dv/cov/run_pcl_cov.sh``,
and fails if any of the three runs fails. ``make -f dv/cov/cov.mk
coverage-pcl`` runs the al_pcl part alone. ``dv/cov/cov.mk`` includes
``dv/pcl/pcl.mk`` and hands its sources to the script (the RTL of
``rtl/pcl.f``, the bound checkers, the clock-enable probe and the
testbench), so the coverage build cannot drift from the one ``make
pcl-test`` runs. The script adds the coverage options, ``al_cov_dump`` and
the cover module ``dv/cov/al_pcl_cov.sv``, runs every test of
``dv/pcl/tests.txt`` on seed 7 and reports with ``cov_report.py``, all in
``build/cov/pcl``. It counts ``rtl/pcl`` and the common wrappers that
al_pcl builds (``--units pcl,common``), applies
``dv/cov/pcl_exclusions.txt`` and checks the ``c_pcl_`` points of
``dv/cov/cover_points.txt``. The unit testbenches of al_pcl_exact and
al_pcl_trie are not part of the run.

Results
~~~~~~~

The figures below are from ``make -f dv/cov/cov.mk coverage-pcl`` with two
jobs, on the RTL of commit 48dc310 and the 23 top-level tests of the
testbench at that time. Every test passed. The run took 71 s, of which the
build took 63 s. It still fails, because ``c_pcl_desc_near_full`` was never
hit (see below).

.. list-table::
   :header-rows: 1
   :widths: 14 20 12 20 12 12

   * - Unit
     - Lines hit
     - Lines
     - Branches hit
     - Branches
     - Excluded
   * - pcl
     - 733 of 733
     - 100.00%
     - 246 of 248
     - 99.19%
     - 4
   * - common
     - 76 of 76
     - 100.00%
     - 34 of 34
     - 100.00%
     - 0
   * - Total
     - 809 of 809
     - 100.00%
     - 280 of 282
     - 99.29%
     - 4

The common row holds al_rst_sync, al_clk_gate, al_ram_1p, al_ram_2p, the
two SRAM macro models, al_fifo and al_fifo_ram as al_pcl builds them.

Exclusions
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Place
     - Reason
   * - ``row_mask`` in al_pcl_hash, its body and its reduction branch
     - The function only computes the ``MASK`` localparams of the XOR
       network, so it runs while the design is elaborated and never in
       simulation.

The two-entry shift of al_fifo_ram, which the IPsec run excludes, is not
excluded here. The packet FIFO starts from random state in the cycles
before the first reset, and the run above reached the branch there, in
every test, which would fail an exclusion. After the first reset it was
never taken.

Uncovered areas
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Unit
     - Missed
     - Test that would cover it
   * - cmd
     - The ADDR_SEL token of a CLEAR held back for a cycle because a key
       took the issue slot (``PHASE_SELECT`` in al_pcl_cmd)
     - Several CLEARs under back-to-back 20-byte packets, so that a key
       falls on the cycle in which the token is offered
   * - out
     - The byte count of a packet event saturating at 16,383
       (``bytes_next`` in al_pcl_out)
     - A packet longer than 16,383 bytes, forwarded and dropped, with the
       byte counter checked
   * - plan
     - ``c_pcl_desc_near_full``, because a packet of more than one beat
       fills the 64-beat FIFO before it fills the descriptor queue
     - ``m_axis`` stalled with a permitted packet at the head, then more
       than 62 packets of one beat (malformed, 8 bytes or fewer)

Cover points
~~~~~~~~~~~~

The points are ``cover property`` statements in ``dv/cov/al_pcl_cov.sv``,
which is bound to al_pcl in the coverage build only. They look at the
ports of al_pcl and at the unit ports listed in :doc:`pcl_units` as they
are wired in the top (for example ``par_desc_data``, ``iss_kind`` and
``out_evt_reason``), never at registers inside a unit. Points on the
datapath are sampled on the gated clock ``gclk``, so a held output of a
stopped unit counts once. Points on the APB port are sampled on ``clk``.

A command counts when its CMD write completes without ``pslverr``, and a
result counts when a STATUS read shows DONE with BUSY clear, which the
testbench does after every command. For the refusals, the module keeps
the LOC register as the host wrote it, the init pass (from reset until
``csr_run`` first rises) and whether a STATUS read has shown the engine
idle since the last accepted command. A refused CMD write with a legal
code then counts as an init refusal during the init pass, as a LOC
refusal when the engine was seen idle and a LOC field of the code is out
of range, and as a busy refusal when the fields are in range. TWRITE is
left out of the busy point, because its level-6 CHILD_VALID check depends
on DATA, which read commands also load. The testbench turns cover points
off while the internal reset is held, so the reset point keeps the state
from before the reset and counts in each of the seven cycles after it.

.. list-table::
   :header-rows: 1
   :widths: 30 56 14

   * - Name
     - Stands for
     - Hits
   * - ``c_pcl_malformed_version``
     - a malformed packet whose version is not 4
     - 89
   * - ``c_pcl_malformed_ihl``
     - a malformed packet of version 4 with IHL below 5
     - 107
   * - ``c_pcl_malformed_short``
     - a packet with a good header that ends before its key is complete
     - 2,088
   * - ``c_pcl_options``
     - a key with ports from a packet with IHL above 5
     - 298
   * - ``c_pcl_fragment``
     - a key with the non-initial fragment bit set
     - 1,008
   * - ``c_pcl_hit_exact``
     - a looked-up packet whose rule came from an exact hit
     - 6,939
   * - ``c_pcl_hit_prefix``
     - a looked-up packet whose rule came from a prefix hit
     - 2,584
   * - ``c_pcl_hit_default``
     - a looked-up packet that got the default rule
     - 5,739
   * - ``c_pcl_drop_malformed``
     - a malformed packet dropped
     - 2,284
   * - ``c_pcl_drop_discard``
     - a packet dropped by an exact or prefix rule with PERMIT 0
     - 978
   * - ``c_pcl_drop_default``
     - a packet dropped by the default rule
     - 1,864
   * - ``c_pcl_drop_sa``
     - a packet dropped by SA_CHECK
     - 979
   * - ``c_pcl_drop_proto``
     - a packet dropped by PROTO_CHECK
     - 1,173
   * - ``c_pcl_err_unmapped``
     - an access to an unmapped address refused
     - 44
   * - ``c_pcl_err_read_only``
     - a write to ID, STATUS, DEFAULT_RULE or a counter refused
     - 5
   * - ``c_pcl_err_code``
     - a CMD write with code 0 or 11 to 15 refused
     - 6
   * - ``c_pcl_err_loc``
     - a CMD write refused on an idle engine for a LOC field out of range
     - 20
   * - ``c_pcl_err_cmd_busy``
     - a CMD write with its fields in range refused while a command runs
     - 1
   * - ``c_pcl_err_init``
     - a CMD write with a legal code refused during the init pass
     - 90
   * - ``c_pcl_err_staging_busy``
     - a write to KEY0 to KEY3, LOC or DATA refused while a command runs
     - 6
   * - ``c_pcl_cmd_xinsert``
     - XINSERT accepted
     - 1,361
   * - ``c_pcl_cmd_xdelete``
     - XDELETE accepted
     - 43
   * - ``c_pcl_cmd_xread``
     - XREAD accepted
     - 45
   * - ``c_pcl_cmd_xwrite``
     - XWRITE accepted
     - 275
   * - ``c_pcl_cmd_tread``
     - TREAD accepted
     - 84
   * - ``c_pcl_cmd_twrite``
     - TWRITE accepted
     - 35,756
   * - ``c_pcl_cmd_rread``
     - RREAD accepted
     - 5
   * - ``c_pcl_cmd_rwrite``
     - RWRITE accepted
     - 947
   * - ``c_pcl_cmd_clear``
     - CLEAR accepted
     - 11
   * - ``c_pcl_cmd_config``
     - CONFIG accepted
     - 95
   * - ``c_pcl_result_inserted``
     - a command completed with INSERTED
     - 1,339
   * - ``c_pcl_result_updated``
     - a command completed with UPDATED
     - 12
   * - ``c_pcl_result_full``
     - a command completed with FULL
     - 10
   * - ``c_pcl_result_deleted``
     - a command completed with DELETED
     - 42
   * - ``c_pcl_result_not_found``
     - a command completed with NOT_FOUND
     - 1
   * - ``c_pcl_key_after_write``
     - a key in the issue register in the cycle after a write token (XWRITE, XCLEAR, TWRITE, RWRITE, DEFAULT or ADDR_SEL)
     - 1,002
   * - ``c_pcl_clear_traffic``
     - a key issued between the first and the last XCLEAR token of a CLEAR
     - 268
   * - ``c_pcl_addr_sel_change``
     - ``iss_addr_sel`` taking a new value
     - 2
   * - ``c_pcl_desc_near_full``
     - ``out_desc_room`` low, so fewer than two free descriptor slots
     - 0
   * - ``c_pcl_fifo_full_stalled``
     - the packet FIFO full while ``m_axis`` holds a beat that is not taken (cycles)
     - 11,452
   * - ``c_pcl_wake_packet``
     - the datapath clock started by ``s_axis_tvalid`` after it had stopped
     - 47
   * - ``c_pcl_wake_cmd``
     - the datapath clock started by a CMD write after it had stopped
     - 13
   * - ``c_pcl_reset_mid_packet``
     - ``rst_n`` asserted with a packet part way through ``s_axis`` or ``m_axis`` (seven counts a reset)
     - 21
   * - ``c_pcl_access_first_cycle``
     - ``psel`` high in the first cycle after the internal reset
     - 26
