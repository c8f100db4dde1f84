Formal proofs
=============

Three properties of the engine are hard to reach in simulation: the crypto
pool returns keystream in issue order, the replay window never accepts a
sequence number twice, and the reassembly buffer never hands one page to two
owners. In al_kex the property is constant time: the sequencer issues the
same operations and RAM addresses whatever the operands. In al_pcl it is
order: a key issued after a table write or a configuration token sees it at
every stage of the lookup, a key issued before does not, and verdicts leave
in key order. We prove each of them with SymbiYosys on the real RTL. Each proof is
a small top in ``formal/`` that instantiates the RTL modules, drives their
inputs freely under a few assumptions that stand for the neighbouring units,
and checks immediate assertions. Every proof runs in ``prove`` mode, which is
k-induction with the ``smtbmc`` engine and the yices solver, so a pass holds
for runs of any length and not only up to a depth. That includes all six
tasks of the al_pcl proof, so none of them is bounded.

``make formal`` runs the proofs side by side and prints one line each. It
fails if any proof fails, stops with an error or ends undecided. The work
folders, logs and counterexample traces are in ``build/formal/<proof>``.

Results
-------

======================= =========================================== ============ ====== ========
Proof                   RTL under proof                             Size         Result Run time
======================= =========================================== ============ ====== ========
``gcm_ksq``             ``al_gcm_ksq``                              4 slots      proved 61 s
``fifo_ram`` (direct)   ``al_fifo_ram``, ``al_ram_2p``              4 entries    proved 2 s
``fifo_ram`` (staged)   ``al_fifo_ram``, ``al_ram_2p``              4 entries    proved 2 s
``ras_fifo``            ``al_ras_fifo``, ``al_fifo``, ``al_ram_2p`` 4 entries    proved 6 s
``ras_pages``           ``al_ras_pages``, ``al_ras_ram``            512 pages    proved 1 s
``sad_replay`` (commit) ``al_sad_replay``                           2 SAs        proved 411 s
``sad_replay`` (window) ``al_sad_replay``                           2 SAs        proved 99 s
``kex_seq`` (small)     ``al_kex_seq``, ``al_kex_prog``             SCALAR_W 4   proved 9 s
``kex_seq`` (full)      ``al_kex_seq``, ``al_kex_prog``             SCALAR_W 256 proved 10 s
``pcl_order`` (issue)   ``al_pcl_issue``                            no table     proved 2 s
``pcl_order`` (exact)   ``al_pcl_exact``, ``al_pcl_hash``           4 rows       proved 2 s
``pcl_order`` (trie)    ``al_pcl_trie``, ``al_pcl_trie_level``      4 nodes      proved 9 s
``pcl_order`` (rule)    ``al_pcl_rule``                             4 rules      proved 22 s
``pcl_order`` (verdict) ``al_pcl_rule``                             4 rules      proved 20 s
``pcl_order`` (config)  ``al_pcl_issue``, ``al_pcl_rule``           4 rules      proved 20 s
======================= =========================================== ============ ====== ========

The first nine are proved by induction, with k = 4 for ``gcm_ksq`` and both
``fifo_ram`` tasks, k = 8 for ``ras_fifo`` and k = 3 for the others. The run
times are from ``make formal`` runs on a shared, busy machine with up to four
proofs side by side, each row from the last run after its RTL last changed.
The ``ras_fifo`` and ``ras_pages`` rows were run alone with ``sby`` after the
free list moved to ``al_ras_fifo``.

The six ``pcl_order`` tasks are proved by induction with k = 3 for issue,
rule and verdict, k = 6 for exact and config and k = 22 for trie. Their run
times are from one run of ``run_proofs.sh`` with only these six, two side
by side, which took 47 s.

To see that the proofs can fail, we applied one-line faults to copies of the
RTL and ran the matching proof on each copy. Every fault below made its proof
fail.

================== ======================================================= ====================
Module             Fault                                                   Failing assertion
================== ======================================================= ====================
``al_gcm_ksq``     a retired slot keeps its filled flag                    ``a_filled``
``al_fifo_ram``    the prefetch issues a third read                        ``a_buffers``
``al_ras_fifo``    the words in flight leave out the landing register      ``a_settled``
``al_ras_pages``   the walker's push is always ready                       ``a_push_w``
``al_ras_pages``   the initialization walk pushes 511 pages                ``a_init_list``
``al_sad_replay``  a commit also clears the old top's bit                  ``a_row0_update``
``al_sad_replay``  the window check accepts a number 256 below the top     ``a_commit_status``
``al_sad_replay``  the commit writes back the window from the RAM output   ``a_row1_update``
``al_kex_seq``     LOOP stays in a scalar loop only while the bit is 0     ``h_pc``, ``h_count``
``al_kex_seq``     the first source slot follows the swap mask             ``a_same_slots``
``al_kex_seq``     a failed check clears the RAM at once, not at EXIT      ``h_state``
``al_kex_seq``     the clear keeps the result slots while the flag is set  ``a_same_write``
``al_pcl_issue``   a key takes ADDR_SEL from a token waiting beside it     ``a_config_addr``
``al_pcl_issue``   an ADDR_SEL token leaves the setting unchanged          ``a_config_addr``
``al_pcl_exact``   an XWRITE writes its memory one cycle late              ``a_exact_write``
``al_pcl_trie``    a TWRITE writes its level one cycle after a key reads   ``a_trie_write``
``al_pcl_rule``    every slot at the rule choice overwrites the default    ``h_ring_default``
``al_pcl_rule``    DEFAULT is chosen from the ring entry of cycle 21       ``h_ring_default``
``al_pcl_rule``    DEFAULT replaces the default rule one cycle late        ``h_ring_default``
================== ======================================================= ====================

The two al_ras_pages faults fail the induction step, so the proof ends
undecided and ``make formal`` fails. The base case at k = 3 does not get past
the 4,096-cycle initialization walk. We ran both again after the free list
moved to ``al_ras_fifo``, with the same failing assertions.

The three replay faults leave the proof undecided rather than failed,
because a commit takes four cycles and none completes within the base case
at k = 3. A bounded run of the same task to depth 8 gives a trace from reset
for each of them.

The three al_pcl_rule faults fail the induction step of the rule, verdict
and config tasks, so all three end undecided and ``make formal`` fails. The
first verdict that can show such a fault leaves 30 cycles after reset, far
beyond the base case at k = 3 or 6. A bounded run of the config task to
depth 34 that keeps only ``a_config_default`` gives a trace from reset for
each of them, failing at step 30, in 14 s. The ADDR_SEL faults fail the
config task in its base case, and the issue task catches them as well
(``a_iss_key`` in its induction step, ``a_iss_sel`` from reset). The trie
and exact faults fail their tasks from reset. The faults that delay a write
or the default rule take a few lines each, for the extra register.

The four al_kex_seq faults fail the induction step, so the proof ends
undecided, and ``make formal`` fails. A bounded run does not reach them at a
small depth, because the RAM clear after reset alone takes 128 cycles. The
``abc pdr`` engine, which searches from reset, gives a trace of 136 cycles
ending in ``a_same_write`` for the third fault and one of 175 cycles ending
in ``a_same_slots`` for the second, in 1 and 8 minutes. In simulation
``a_ct_trace`` (see below) catches the second fault in ``random_x25519``.

Keystream retirement order
--------------------------

``formal/al_fv_gcm_ksq.sv`` proves the keystream queue of one direction with
4 slots instead of 16. The lanes are replaced by a model that may finish any
issued block in any later cycle, on either write port, so results arrive in
every order that AES-128 and AES-256 blocks can produce and in many more. The
assumptions are that the dispatcher allocates only while ``ksq_free`` is
asserted, that a lane writes only an allocated slot, once, and never the
same slot on both ports, and that the combiner retires only a valid head.

A reference queue records the slots in allocation order with the value
written into each. The proof checks that the head is always the oldest
allocated slot, that ``ksq_head_valid`` is asserted exactly when that slot
has been written, that a retired block carries the value its lane wrote, that
no slot is handed out while still in use, and that ``ksq_level`` equals the
number of slots in use and never passes the depth.

The proof leaves out the dispatcher, the lanes and the two result buses of
``al_gcm``. The queue depth comes from ``AL_KSQ_DEPTH`` in ``al_defs.vh``
rather than from a parameter of ``al_gcm``, so the whole pool cannot be
built at a small size. The queue logic does not depend on the depth apart
from the pointer width.

Replay window
-------------

``formal/al_fv_sad_replay.sv`` proves the replay engine of al_sad on two SA
rows. The three RAM wrappers are replaced by ``formal/model/al_ram_1p.v``,
which keeps rows 0 and 1 in flops with the wrapper's read latency and
asserts that no other row is addressed. Its read data is valid only in the
cycle after a read and is left free in every other cycle, so the proof also
shows that the engine never relies on a macro holding its output. The
engine reads in ``PH_IDLE``, registers the words in ``PH_READ``, decides in
``PH_TEST`` and writes in ``PH_FINISH``, and the helper invariants tie the
registered words to the rows in the last two phases. Commits and
pre-checks arrive in any order with any index, sequence number and
generation. The command engine is
modelled by its rules rather than by ``al_sad_cmd`` itself: maintenance reads
and writes any of the three RAMs only while ``in_hold`` is asserted, no
commit or pre-check is in flight and no pre-check is waiting, and the valid
bits change only in the cycle after such a cycle. An install is any
maintenance write of a top or a window, with any contents.

The commit task checks every commit response against the rule applied to
the row as it stands: ``STALE`` if the SA is not valid or its generation
differs from the commit's, otherwise ``OK`` if the number is above the top,
or within 256 below the top with its bit clear, and ``REPLAY`` if not. It
also checks that a top never decreases except through an install, and it
watches one freely chosen sequence number of one SA and checks that after an
``OK`` for it no second ``OK`` follows before the next install.

The window task checks the row one cycle after every response. After an
``OK`` the top is the larger of the old top and the number, the number's bit
is set, and a move above the top clears the bits of the numbers passed over
(all of them for a move of 256 or more) and keeps every other bit. After any
other response, or without a commit, the row is unchanged. We follow one
freely chosen bit position of each row, which covers all 256. This task
takes the commit task's assertions as assumptions, because the solver did
not finish the two together within several minutes.

The proof leaves out the pre-check results (``chk_ok`` and the ESN high word
inference), the generation wrap after 256 installs and ``al_sad_cmd``
itself. The last is covered in simulation by ``a_replay_exclusive`` in
``al_sad_chk``.

Page allocator
--------------

``al_ras_pages`` has no page-count parameter, so ``formal/al_fv_ras_pages.sv``
proves it at its full 512 pages and 4,096 page-table words. Induction does
not need to walk through the 4,096 cycles of the initialization walk, but
the 512-entry free list is too large to reason about entry by entry. We
therefore split the proof in two.

The free list is an ``al_ras_fifo``, the two-port RAM FIFO that al_ras also
uses for whole packets. ``formal/al_fv_ras_fifo.sv`` proves it with 4
entries of 3 bits against a reference queue. The head is always the oldest
entry, nothing pushed while ``in_ready`` is asserted is lost, a FIFO holding
fewer entries than its depth is ready, and ``ram_level`` never exceeds the
number of entries. The FIFO holds at most its depth plus the four words of
its output queue.

Every word in the FIFO sits in one of five places, and the helper
invariants tie each place to its entries of the reference queue, oldest
first:

==================== ========================== ================================
Place                Registers                  Words held
==================== ========================== ================================
Output queue         ``u_queue.mem_q``          ``queue_level``
Landing register     ``land_q``                 1 while ``land_valid_q`` is set
Macro output         ``u_ram.rdata_q``          1 while ``read_q`` is set
Read at the macro    row ``raddr_q``            1 while ``ren_q`` is set
RAM                  rows from ``rd_ptr_q``     ``ram_level``
==================== ========================== ================================

The newest RAM word is still in ``wdata_q`` while ``wen_q`` is set. The
remaining helpers bound the output queue plus the words in flight to four,
keep ``ram_level`` at or below the depth, and show that a read at the macro
leaves at most three words in the RAM and a write at the macro at least one.
These two keep the row at the read port apart from the unread rows and from
the row being written. With these helpers the proof holds at k = 2.
``ras_fifo.sby`` runs k = 8, so the base case also covers the first eight
cycles after reset, in which the output queue fills for the first time.

The proof also checks that no read meets a write of the same row
(``a_collision``), because the macro returns undefined data for it, and that
a word in the landing register always finds room in the output queue
(``a_land``). ``fifo_filling`` feeds ``ras_pg_busy`` and ``ras_whl_busy`` and
through them the clock gate of al_ras. While it is low the FIFO is empty or
shows its head (``a_settled``), and after a cycle with it low and no push or
pop it stays low and ``out_valid`` and ``out_data`` hold (``a_quiet``). A
clock stopped while ``fifo_filling`` is low therefore never hides a stored
word. Note that a write can still be waiting in ``wdata_q`` in such a cycle.
It reaches the RAM at the first edge after the clock resumes, one edge ahead
of any read of that row.

The page allocator proof then replaces the free list by
``formal/model/al_ras_fifo.v``, which only counts entries and leaves ready,
valid, data, ``ram_level`` and ``fifo_filling`` to the solver. It assumes
three things of them, all given by the FIFO proof:

* ``ras_fl_valid`` is asserted only while the list holds an entry (``a_head``).
* ``ras_fl_page`` is the watched page exactly when the watched page is the
  oldest entry (``a_head``, because the allocator lists a page at most once).
* A list holding fewer than 512 entries is ready (``a_ready``).

``fifo_filling`` reaches only ``ras_pg_busy``, which this proof does not
check, so nothing is assumed about it. The users of the allocator take pages
after the initialization walk and return only pages they hold, and the walker
waits for ``ras_fl_push_w_ready``. We follow one freely chosen page through
the list and the users. The proof checks that a page is never handed out
while it is held, that after the walk the free count plus the pages held
equals 512, that ``ras_fl_count`` equals the entries in the list, that no
push meets a full list and that every page returned by the release reader or
the walker reaches the list.

The proof leaves out the page table contents and the rest of al_ras. That
al_ras returns only pages it owns, once, is checked in simulation by the
page owner tracking in ``al_ras_chk``. The FIFO is proved at 4 entries only.
Its logic depends on the depth through the pointer width and the
``in_ready`` compare alone.

RAM-backed FIFO
---------------

``formal/al_fv_fifo_ram.sv`` proves ``al_fifo_ram`` with 4 entries against
a reference queue, with the same four properties as ``ras_fifo``. The
staged task proves the same with ``WRITE_REG`` set, the form that al_pcl
uses, where the word in the write stage is not yet in the RAM. Run alone
with ``sby``, each task takes 1 to 2 seconds.

Constant-time sequencing of al_kex
----------------------------------

``formal/al_fv_kex_seq.sv`` instantiates two copies of al_kex_seq, each with
its own program and constant tables. The copies share the reset,
``apb_cmd_start`` and ``apb_cmd_code``. Each copy has its own RAM read data
(``ram_rdata_a``) and its own ``arith_flag_ge`` and ``arith_flag_zero``, free
in every cycle, so the scalar bits and check results of the two copies are
unrelated. A datapath model per copy answers each operation with
``mont_done`` (MUL) or ``arith_done`` (every other operation) a fixed number
of cycles after ``seq_dp_start``. The solver picks the latency, 1 to 7
cycles, in the first cycle, separately for MUL, for ADD and SUB, and for the
rest, and both copies use the same values. Commands start only while both
copies are initialized and idle, as al_kex_apb starts them. The command code
is free in every cycle, and a reset can come in any cycle.

In every cycle the two copies must drive the same values on these ports:

* ``seq_dp_start``, ``seq_dp_op``, ``seq_dp_mod`` and ``seq_dp_const``
* ``seq_dp_slot_a``, ``seq_dp_slot_b`` and ``seq_dp_slot_d``
* ``seq_ram_ren_a``, ``seq_ram_raddr_a``, ``seq_ram_wen``, ``seq_ram_waddr``
  and ``seq_ram_wdata``
* ``seq_done`` and ``seq_init_done``

``seq_dp_mask`` and ``seq_err`` are not compared. The copies may part only in
a cycle in which both execute EXIT and exactly one of them holds a failed
input check. From then on one copy clears the RAM while the other goes on,
so nothing more is compared until the next reset. Each command with input
checks has one EXIT, directly after them. The checks of a result (ZERO_RESULT,
SIG_RETRY and SIG_INVALID) end no command early. They set the error code and
the flag that masks the result, which reach the ports only as ``seq_err``
and ``seq_dp_mask``.

The induction needs the control registers of the two copies to be equal
while they run in step: state, program counter, both return addresses, BITS
step, wait flag, bit counter, kept result slots and clear row, and the two
datapath models (the helper assertions ``h_state`` to ``h_running``). Only
the scalar bits, the check flag and the error code are left out, and these
reach the ports only through ``seq_dp_mask``, ``seq_err`` and the exit
decision. With these helpers the proof holds at k = 3 (k = 2 is the
smallest that passes).

We prove the sequencer at a small loop width and at the width that ships.
``SCALAR_W`` only sets the top index of the bit counter, which stays 8 bits
wide, so both take the same few seconds.

============ ========= ===== ======================
Task         SCALAR_W  Depth Result
============ ========= ===== ======================
``small``    4         3     proved by induction
``full``     256       3     proved by induction
============ ========= ===== ======================

Note that Yosys turns the case statements of al_kex_prog and al_kex_const
into ROMs by default, and the SMT model gives a ROM free contents in the
induction step. ``kex_seq.sby`` therefore reads the RTL with
``read_slang --no-proc`` and runs ``proc -norom``, so both tables stay logic.

The proof leaves out the datapath, the RAM and al_kex_apb. It also stops
comparing after a parting exit, so a command that follows one in which only
one copy exited is not covered. Such a command starts with the bit counter
and return addresses of its predecessor, and every program sets both before
it uses them. The simulation check below compares these commands too, and
``al_kex_seq_chk`` checks the call depth. That the EXIT of each program
comes before its first scalar bit is read is a property of the program
table, which ``a_ct_exit_in_checks`` checks in simulation and the proof
does not.

Lookup order of al_pcl
----------------------

``formal/al_fv_pcl_order.sv`` builds the lookup pipeline of al_pcl, from the
issue register to the verdict, out of al_pcl_issue, al_pcl_exact,
al_pcl_trie and al_pcl_rule with 4 exact rows, 4 trie nodes and 4 rules.
Every memory is replaced by ``formal/al_fv_pcl_ram.sv``, which stores
nothing and returns any value on every read, so every hit pattern and every
walk is covered. Keys arrive at least three cycles apart, as from the
parser. A token is held until the issue register takes it, and its location
is in range, as al_pcl_csr checks before it issues one.

The harness keeps the kind and location of every slot for 26 cycles after
issue. For each memory it checks that the slot the history places at the
memory's stage is the one that reads or writes it, and that no other slot
selects it. One freely picked table token and one freely picked key are
followed by their ages. Where the key reads a memory that the token writes,
it must see the write exactly when it was issued after the token. Every key
must leave a verdict 26 cycles after its issue, and the picked key's verdict
must name the source of its rule.

The config task covers the two configuration tokens, which the harness
models in issue order. A key's ``iss_addr`` must be its destination address
if the last ADDR_SEL token issued before it carried 1, and its source
address if that token carried 0 or there was none since reset
(``a_config_addr``). A key that hits neither table must get the verdict of
the word of the last DEFAULT token issued before it, or of rule word 0 if
there was none (``a_config_default``). For example, with a DEFAULT token
issued in cycle 10 and keys in cycles 8 and 11, only the second key gets the
new rule, although the token reaches the default register 22 cycles later.

The rule unit carries each slot's kind, rule word and rule index through a
ring of 21 entries and takes them back at the rule choice in cycle 22. The
rule, verdict and config tasks need invariants that tie the ring to the
issue history, because the solver would otherwise start the induction from
a ring that disagrees with it (``g_ring[s].h_ring_*`` and ``h_ring_*``).
The entry s places behind the ring pointer holds the slot issued s cycles
ago, the default register equals the modelled default rule of 22 cycles
ago, and each DEFAULT token in the ring links two neighbouring values of
that history. The picked key's fields and default rule are followed through
the ring and the three stages behind the choice. With these invariants the
three tasks are proved at k = 3 and 6. Before, the rule and verdict tasks
were bounded runs to depth 64, which took 1 and 3.5 minutes.

The proof leaves out the parser, al_pcl_out, al_pcl_csr and the contents of
the memories. The exact row that a lookup reads is checked in simulation
only, because proving the two 105-bit hash trees equal stalls the solver.
That the CLEAR and CONFIG commands issue the ADDR_SEL and DEFAULT tokens is
checked by the al_pcl tests in simulation, which run CLEAR with both
settings of ADDR_SEL and CONFIG with permitting and discarding rules.

Assertions in simulation
------------------------

Each proved property is also a concurrent assertion in the bound checkers,
so every unit and top-level test checks it at full size.

=================== ==========================================================================
Checker             Assertions
=================== ==========================================================================
``al_gcm_chk``      ``a_oksq_occupancy``, ``a_oksq_alloc_unused``, ``a_oksq_head_order``,
                    ``a_oksq_head_filled``, ``a_oksq_value`` and the same five for the inbound
                    queue (``a_iksq_*``)
``al_sad_chk``      ``a_commit_rule``, ``a_commit_once``, ``a_commit_top``,
                    ``a_commit_window``, ``a_commit_writes``
``al_kex_ct_chk``   ``a_ct_trace``, ``a_ct_exit_in_checks``
``al_pcl_chk``      ``a_rule_write``, ``a_rule_read``, ``a_rule_select``, ``a_rule_key``,
                    ``a_verdict_order``, ``a_verdict_source``, ``a_verdict_default``,
                    ``a_key_address``, ``a_addr_sel_held``
=================== ==========================================================================

In simulation al_sad_chk keeps a shadow of every top, window and generation
from the RAM writes, and records each accepted number under its SA and
install count, so ``a_commit_once`` compares against every earlier
acceptance rather than one watched number. The page allocator properties are
already in ``al_ras_chk`` (``a_pages_total`` and the page owner checks).
al_pcl_chk models ADDR_SEL and the default rule from the tokens as they
leave the issue register, like the proof, and checks every key's address and
every default verdict against them rather than one picked key.
The two FIFO proofs, ``fifo_ram`` and ``ras_fifo``, have no counterpart in
the checkers.

The constant-time property runs in every al_kex top-level test as
``a_ct_trace`` in ``dv/checkers/al_kex_ct_chk.sv``, bound to al_kex. We
compare each command with an earlier command of the same code rather than
with a second sequencer, because a second sequencer in Verilator would need
a datapath of its own to answer its operations. The checker records, in
every engine clock cycle from the start pulse to ``seq_done``, the ports
compared in the proof (``seq_init_done`` is 1 throughout a command) and
whether an EXIT executes. The first command of
each code since reset becomes the reference, and a later command that gets
past its input checks replaces one that did not. Every later command of that
code must repeat the reference cycle for cycle, apart from ``seq_dp_mask``,
``seq_err`` and whatever follows an EXIT that only one of the two took. This
checks the whole engine, including the real latencies of al_kex_mont and
al_kex_arith. ``a_ct_exit_in_checks`` adds that no EXIT executes after the
first scalar bit has been read.
