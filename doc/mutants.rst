Mutants
=======

The mutant flow puts one-line faults into the RTL, one at a time, and
checks that a test notices each of them. The faults sit on lines that were
drawn once at random, 30 across al_enc, al_gcm, al_frg, al_sad, al_ras,
al_dec and the CSR block, 10 across the units of al_kex and 10 across those
of al_pcl. Half of each draw is in control logic. They are kept in ``dv/mutants/mutants.tsv``,
whose rows were committed before their first run. ``make mutants`` runs the
whole table.

Drawing the table
-----------------

``dv/mutants/draw.py`` reads the RTL of the seven units from a commit, not
from the working tree. The common wrappers and ``al_top`` are left out. A
candidate line is an assignment, a continuation line of one, or the condition
of an ``if`` or ``case``. Declarations, port lists, instances, comments,
``begin``/``end`` and the reset branch of a register are skipped, because the
reset values of data registers are don't-cares and would only add equivalent
mutants.

Each line is called control or data. Conditions are control, and so is an
assignment to a one-bit signal or to a name with a part such as ``state``,
``valid``, ``ready``, ``last``, ``cnt``, ``ptr``, ``en``, ``push``, ``pop`` or
``slot``. Everything else is data. Each class gets 15 rows, shared among the
units in proportion to their candidate lines (largest remainder).

All candidates, sorted by file and line, are shuffled once with
``shuf --random-source``. The random source is 1 MiB of SHA-256 counter
output from a phrase fixed in the script, so the draw can be repeated with
the same tools. The script walks the shuffled list and takes a line if its
unit and class still have room and one of the operators below applies. The
first operator in the list that applies is used, at its first place in the
expression. Operators inside index brackets and ``+``/``-`` between two
constants are skipped, so a fault does not change a width.

#. ``==`` to ``!=``
#. ``!=`` to ``==``
#. ``&&`` to ``||``
#. ``||`` to ``&&``
#. ``<`` to ``<=``
#. ``<=`` to ``<`` (comparisons only)
#. ``>`` to ``>=``
#. ``>=`` to ``>``
#. binary ``+`` to ``-``
#. binary ``-`` to ``+``
#. ``1'b1`` to ``1'b0`` or back
#. ``~x`` to ``x``
#. ``!x`` to ``x`` for a one-bit ``x``
#. the right-hand term of a binary ``&`` or ``|`` dropped

The table was drawn from commit 5544299 and can be drawn again with
``dv/mutants/draw.py --commit 5544299 --table <file>``. Once the table
exists, the script only adds rows (``--add N``), from a different phrase.
A row may leave the table only if it does not build or its line is gone.
The al_kex rows have a phrase of their own (see `al_kex`_), and a later
draw of either block counts only that block's rows in its phrase.

Running it
----------

``dv/mutants/run.sh`` takes each row, exports the committed tree with
``git archive HEAD`` into ``build/mutants/<id>``, applies the fault by exact
text and builds and runs the row's test with ``SEED=7``. The build target
is the test target with ``test`` replaced by ``build``, so a unit row builds
with ``make -C dv/unit/<unit> build`` and an al_kex top-level row with
``make -f dv/kex/kex.mk kex-build``. The drawn line
number is tried first. If other work has moved the line, the text is
accepted where it is unique in the file, and otherwise the row is reported
as "line gone". Rows run as many at a time as the machine has cores, al_ras
first because its build takes longest. A build is limited to 1,200 s and a
run to 900 s of wall-clock
time.

A row is killed when its test fails, whether by a testbench check, a bound
assertion or the testbench's cycle watchdog. The runner stops a test at its
first ``FAIL`` or ``FAILED`` line or assertion message, because the
remaining cases cannot change the verdict. A build error or a wall-clock time-out is not a kill.

``run.sh`` prints one line per row and a totals line, and it exits non-zero
when a survivor has no waiver, when more than two survivors are waived, or
when a row that did not build, timed out or lost its line is not explained
in ``dv/mutants/waivers.txt``. A waived survivor with an eqy config in
``dv/mutants/eqy/`` only counts as waived while ``dv/mutants/prove.sh``
proves it equivalent. ``MUTANT_OVERLAY`` lays working-tree files over each
export, which is how a new test can be tried on its survivor before it is
committed.

Results
-------

The run on 8 cores gave 29 killed and 1 survived, the survivor waived as
equivalent. It took 306 s, eqy included, on a machine shared with other
builds (load average about 12).

.. list-table::
   :header-rows: 1
   :widths: 6 6 22 8 20 38

   * - Row
     - Unit
     - Line
     - Class
     - Fault
     - Killed by
   * - m01
     - enc
     - al_enc_emit.v:152
     - control
     - ``==`` to ``!=``
     - unit enc, case random
   * - m02
     - enc
     - al_enc_ingress.v:164
     - control
     - ``!x`` to ``x``
     - unit enc, assertion a_slots
   * - m03
     - enc
     - al_enc_ingress.v:276
     - data
     - ``1'b0`` to ``1'b1``
     - unit enc, case random
   * - m04
     - enc
     - al_enc_read.v:181
     - data
     - ``+`` to ``-``
     - unit enc, assertion a_tail_place
   * - m05
     - enc
     - al_enc_setup.v:454
     - control
     - ``1'b0`` to ``1'b1``
     - unit enc, case directed
   * - m06
     - enc
     - al_enc_setup.v:522
     - data
     - ``+`` to ``-``
     - unit enc, assertion a_hdr_esp
   * - m07
     - gcm
     - al_gcm_comb.v:170
     - data
     - ``+`` to ``-``
     - unit gcm, case directed
   * - m08
     - gcm
     - al_gcm_comb.v:268
     - data
     - ``1'b0`` to ``1'b1``
     - unit gcm, case directed
   * - m09
     - gcm
     - al_gcm_comb.v:271
     - data
     - ``1'b0`` to ``1'b1``
     - unit gcm, case directed
   * - m10
     - gcm
     - al_gcm_dispatch.v:115
     - control
     - AND term dropped
     - unit gcm, checker (H result without a request)
   * - m11
     - gcm
     - al_gcm_ksq.v:68
     - data
     - ``==`` to ``!=``
     - unit gcm, assertion a_iksq_head_filled
   * - m12
     - frg
     - al_frg_emit.v:118
     - control
     - ``&&`` to ``||``
     - unit frg, assertion a_frame_total
   * - m13
     - frg
     - al_frg_plan.v:79
     - data
     - ``+`` to ``-``
     - unit frg, case checksum_carry
   * - m14
     - sad
     - al_sad_cmd.v:445
     - control
     - ``==`` to ``!=``
     - unit sad, assertion a_out_exclusive
   * - m16
     - sad
     - al_sad_replay.v:304
     - data
     - ``-`` to ``+``
     - unit sad, case replay
   * - m17
     - sad
     - al_sad_replay.v:320
     - control
     - ``&&`` to ``||``
     - unit sad, case replay
   * - m19
     - ras
     - al_ras_merge.v:115
     - control
     - ``==`` to ``!=``
     - unit ras, case reset_and_init (cycle watchdog)
   * - m20
     - ras
     - al_ras_parse.v:248
     - control
     - ``||`` to ``&&``
     - unit ras, case directed_checks
   * - m21
     - ras
     - al_ras_release.v:219
     - control
     - ``&&`` to ``||``
     - unit ras, case reset_and_init
   * - m22
     - ras
     - al_ras_release.v:336
     - data
     - ``+`` to ``-``
     - unit ras, assertion a_push_by_owner
   * - m23
     - ras
     - al_ras_release.v:368
     - control
     - ``+`` to ``-``
     - unit ras, assertion a_rel_slot_held
   * - m25
     - dec
     - al_dec_check.v:228
     - data
     - ``1'b0`` to ``1'b1``
     - unit dec, case basic
   * - m26
     - dec
     - al_dec_feed.v:180
     - control
     - ``&&`` to ``||``
     - unit dec, case basic
   * - m27
     - dec
     - al_dec_feed.v:261
     - data
     - ``1'b0`` to ``1'b1``
     - survives, waived as equivalent
   * - m28
     - dec
     - al_dec_parse.v:259
     - control
     - ``!=`` to ``==``
     - unit dec, case basic
   * - m29
     - csr
     - al_csr_apb.v:211
     - control
     - ``1'b0`` to ``1'b1``
     - unit csr, case registers
   * - m30
     - csr
     - al_csr_stats.v:208
     - data
     - OR term dropped
     - unit csr, case stats_random
   * - m31
     - enc
     - al_enc_ingress.v:351
     - data
     - ``1'b0`` to ``1'b1``
     - unit enc, case directed
   * - m32
     - ras
     - al_ras_buf.v:56
     - control
     - ``==`` to ``!=``
     - unit ras, case reset_and_init
   * - m33
     - ras
     - al_ras_drop.v:154
     - data
     - ``1'b0`` to ``1'b1``
     - unit ras, case directed_checks

Rows m15 (al_sad_replay), m18 (al_ras_ctx) and m24 (al_ras_walk) left
the table when the replay register stage and the overlapped fragment setup
removed their lines. ``draw.py --add 3`` drew m31 to m33 in their place from
commit a53f2a7, one control and two data rows, so the table keeps
30 rows and 15 of each class.

Line numbers are those of commit 5544299, and for m31 to m33 those of the
commit they were drawn from. The runner finds m19 and m21 to
m23 a few lines further down in later commits.

The first run left two survivors. m13 drops the second end-around carry of
the fragment checksum in al_frg. Random headers reach that carry about once
in 65,536, so we added the unit case ``checksum_carry``. It picks packet IDs
whose RFC 1624 checksum update carries twice and checks every frame against
the testbench's own reference fragmentation. m27 is the waiver below.

Waivers
-------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Row
     - Reason
   * - m27
     - The flush beat of an odd-IHL packet carries its last four ESP bytes in
       the lower half with ``tkeep`` 0x0F. The fault fills the upper half
       with ones instead of zeros. Bytes under a low ``tkeep`` carry no data
       on an internal stream, and al_gcm frames the packet from the job
       length. ``dv/mutants/eqy/m27.eqy`` compares al_dec_feed before and
       after the fault through a wrapper that zeroes the ESP bytes under a
       low ``tkeep``, and ``tkeep`` while ``tvalid`` is low. The ESP data
       and keep registers are unmatched and start from the same value in
       both designs, and eqy proves every output equal (sat, then sby
       k-induction of depth 4). A fault that changes a kept byte fails the
       same proof.

al_kex
------

al_kex got its own draw of 10 rows, m34 to m43, with
``dv/mutants/draw.py --kex --add 10`` from commit 83806cb and the phrase
``alliston-kex-mutants-1``. Its units are single files of ``rtl/kex``:
al_kex_apb, al_kex_seq, al_kex_prog, al_kex_mont, al_kex_mul64,
al_kex_arith, al_kex_ram and the top al_kex. The constant tables
(al_kex_const and al_kex_modulus) are left out like the common wrappers.
The candidate rules, the operators and the largest-remainder shares are
those above, five rows for each class.

============ ============= ========== =========================================
Unit         Control lines Data lines Test of its rows
============ ============= ========== =========================================
kex_apb      42            32         ``make -C dv/unit/kex_apb test``
kex_seq      56            24         ``make -C dv/unit/kex_seq test``
kex_prog     2             11         ``make -C dv/unit/kex_seq test``
kex_mont     30            40         ``make -C dv/unit/kex_mont test``
kex_mul64    4             6          ``make -C dv/unit/kex_mont test``
kex_arith    40            19         ``make -C dv/unit/kex_arith test``
kex_ram      0             2          ``make -C dv/unit/kex_arith test``
kex          0             0          ``make -f dv/kex/kex.mk kex-test``
============ ============= ========== =========================================

Each unit's rows run on the unit testbench that contains it. al_kex_prog is
run by the sequencer testbench, al_kex_mul64 by the multiplier testbench and
al_kex_ram by the arithmetic testbench. No instruction line of the program
table is a candidate, because its case labels are sums, which the label rule
does not take, and it has no operator of the list anyway. The 13 candidates
of al_kex_prog are in its encoding functions and its entry table. al_kex
itself holds only instances and declarations. The shares came out as one control and one data row for
al_kex_apb, two control and one data for al_kex_seq, one control and two
data for al_kex_mont and one of each for al_kex_arith.

.. list-table::
   :header-rows: 1
   :widths: 6 10 20 8 18 18 20

   * - Row
     - Unit
     - Line
     - Class
     - Fault
     - Test
     - Result
   * - m34
     - kex_apb
     - al_kex_apb.v:262
     - data
     - ``1'b0`` to ``1'b1``
     - unit kex_apb
     - killed
   * - m35
     - kex_apb
     - al_kex_apb.v:305
     - control
     - ``!=`` to ``==``
     - unit kex_apb
     - killed
   * - m36
     - kex_seq
     - al_kex_seq.v:160
     - control
     - ``~x`` to ``x``
     - unit kex_seq
     - killed
   * - m37
     - kex_seq
     - al_kex_seq.v:292
     - control
     - ``==`` to ``!=``
     - unit kex_seq
     - killed
   * - m38
     - kex_seq
     - al_kex_seq.v:361
     - data
     - ``1'b0`` to ``1'b1``
     - unit kex_seq
     - killed
   * - m39
     - kex_mont
     - al_kex_mont.v:132
     - data
     - ``-`` to ``+``
     - unit kex_mont
     - survived, proved equivalent by eqy (waived)
   * - m40
     - kex_mont
     - al_kex_mont.v:308
     - control
     - ``||`` to ``&&``
     - unit kex_mont
     - killed
   * - m41
     - kex_mont
     - al_kex_mont.v:320
     - data
     - ``1'b0`` to ``1'b1``
     - unit kex_mont
     - killed
   * - m42
     - kex_arith
     - al_kex_arith.v:228
     - control
     - AND term dropped
     - unit kex_arith
     - killed
   * - m43
     - kex_arith
     - al_kex_arith.v:274
     - data
     - ``1'b0`` to ``1'b1``
     - unit kex_arith
     - killed

The rows were written to the table and committed before any of them was
run. In their first run (``dv/mutants/run.sh m34 ... m43``, three jobs,
198 s on the busy machine) nine were killed by their unit testbenches. m39
changes ``x - PH_RED_FIRST[1:0]`` into ``x + PH_RED_FIRST[1:0]``, and
``PH_RED_FIRST`` is 8, so both subtract zero and the row survived as an
equivalent mutant. ``dv/mutants/eqy/m39.eqy`` compares al_kex_mont before
and after the fault, with al_kex_mul64, which is the same in both, read as a
black box, and proves them equal in about a minute. The waiver line for m39
is in ``dv/mutants/waivers.txt`` and counts only while that proof passes.
With m27 it is the second and last waiver the rules allow.

al_pcl
------

al_pcl got its own draw of 10 rows, m44 to m53, with
``dv/mutants/draw.py --pcl --add 10`` from commit 48dc310 and the phrase
``alliston-pcl-mutants-1``. Each of the eleven files of ``rtl/pcl`` is a
unit of its own, named after the file (``pcl_parse`` for al_pcl_parse.v,
``pcl`` for the top al_pcl.v). The candidate rules, the operators and the
largest-remainder shares are those above, five rows for each class.

A row runs on the fastest test that contains its unit. al_pcl_exact and
al_pcl_hash are in the exact-table testbench, al_pcl_trie and
al_pcl_trie_level in the trie testbench. The exact-table testbench drives
the issue bus itself and has no al_pcl_issue, so the issue stage runs under
the top-level tests with every other unit. ``run.sh`` builds a top-level
row with ``make -f dv/pcl/pcl.mk pcl-build``.

============== ============= ========== =========================================
Unit           Control lines Data lines Test of its rows
============== ============= ========== =========================================
pcl_parse      36            30         ``make -f dv/pcl/pcl.mk pcl-test``
pcl_issue      9             9          ``make -f dv/pcl/pcl.mk pcl-test``
pcl_hash       1             6          ``make -C dv/unit/pcl_exact test``
pcl_exact      19            28         ``make -C dv/unit/pcl_exact test``
pcl_trie_level 32            15         ``make -C dv/unit/pcl_trie test``
pcl_trie       9             9          ``make -C dv/unit/pcl_trie test``
pcl_rule       35            28         ``make -f dv/pcl/pcl.mk pcl-test``
pcl_out        39            20         ``make -f dv/pcl/pcl.mk pcl-test``
pcl_cmd        46            69         ``make -f dv/pcl/pcl.mk pcl-test``
pcl_csr        52            62         ``make -f dv/pcl/pcl.mk pcl-test``
pcl            7             0          ``make -f dv/pcl/pcl.mk pcl-test``
============== ============= ========== =========================================

The shares came out as one control row each for al_pcl_parse, al_pcl_rule,
al_pcl_out, al_pcl_cmd and al_pcl_csr, and one data row each for
al_pcl_parse, al_pcl_exact, al_pcl_rule, al_pcl_cmd and al_pcl_csr. Note
that ``count_q`` in m51 is a data line, because the control words are
looked for only after the first part of a name.

.. list-table::
   :header-rows: 1
   :widths: 6 10 20 8 18 18 20

   * - Row
     - Unit
     - Line
     - Class
     - Fault
     - Test
     - Result
   * - m44
     - pcl_parse
     - al_pcl_parse.v:127
     - data
     - ``&&`` to ``||``
     - top level
     - not run yet
   * - m45
     - pcl_parse
     - al_pcl_parse.v:137
     - control
     - ``&&`` to ``||``
     - top level
     - not run yet
   * - m46
     - pcl_exact
     - al_pcl_exact.v:225
     - data
     - ``1'b0`` to ``1'b1``
     - unit pcl_exact
     - not run yet
   * - m47
     - pcl_rule
     - al_pcl_rule.v:167
     - data
     - AND term dropped
     - top level
     - not run yet
   * - m48
     - pcl_rule
     - al_pcl_rule.v:185
     - control
     - ``||`` to ``&&``
     - top level
     - not run yet
   * - m49
     - pcl_out
     - al_pcl_out.v:241
     - control
     - ``1'b0`` to ``1'b1``
     - top level
     - not run yet
   * - m50
     - pcl_cmd
     - al_pcl_cmd.v:299
     - control
     - ``==`` to ``!=``
     - top level
     - not run yet
   * - m51
     - pcl_cmd
     - al_pcl_cmd.v:337
     - data
     - ``==`` to ``!=``
     - top level
     - not run yet
   * - m52
     - pcl_csr
     - al_pcl_csr.v:323
     - control
     - ``==`` to ``!=``
     - top level
     - not run yet
   * - m53
     - pcl_csr
     - al_pcl_csr.v:466
     - data
     - ``==`` to ``!=``
     - top level
     - not run yet

The rows are committed before any of them runs, and their first run takes
only them (``dv/mutants/run.sh m44 m45 ... m53``). Both waivers of the
table are taken by m27 and m39, so a survivor here needs a new test.
