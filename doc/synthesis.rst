Synthesis and timing
====================

``make synth`` synthesizes the whole block onto IHP SG13G2 and times the
netlist at the slow and fast corners before any placement. It gives cells,
macros, area and worst setup slack for every unit and for the block, in
about a quarter of an hour, and it runs outside CI. Wire delays, the clock
tree and hold belong to the layouts of :doc:`layout`.

.. code-block:: sh

   make synth

writes ``build/syn``. With a top and a file list it takes one unit alone,
for example ``make synth SYN_TOP=al_gcm SYN_FILES=rtl/gcm.f``, which writes
``build/syn_al_gcm``. ``SYN_PLACE=1`` adds a placement of the netlist in
OpenROAD and times it again with wires estimated on the placement. That is
meant for one unit at a time, because the whole block does not get through
its placement in reasonable time on a shared machine.

Flow
----

``syn/synth.tcl`` reads the design with ``read_slang`` (``SYNTHESIS`` defined,
so every RAM above 4,096 bits, and any array built with ``FORCE_MACRO``,
becomes a PDK SRAM macro behind the wrappers) and maps it onto the
slow-corner standard cells. The seven units of al_top keep their
boundaries, and everything inside a unit is flattened, so that every figure
can be given per unit. The SRAM macros are black boxes taken from their
Liberty files. Adders and comparators get Kogge-Stone carry trees, because
the default carry logic comes out of abc as ripple chains (a 64-bit
accumulator took 9.7 ns against 4.2 ns).

``syn/sta.tcl`` then reads the netlist in OpenROAD with the standard cell
and SRAM Liberty files of both corners:

#. Cells, macros and their area are counted per unit from the LEF sizes.
   Cells that sit in al_top itself (the reset synchronizer and tie cells)
   get a row of their own.
#. ``repair_design -pre_placement`` builds buffer trees on high-fanout
   data nets. Synthesis leaves them on the driving flop alone, and a flop
   that drives 180 loads takes 8 ns at the slow corner by itself. The
   nets into the asynchronous resets, and the tie cells of flops without a
   reset, are not touched.
#. OpenSTA reports the worst setup slack of the paths that end in each
   unit, of the paths that end at al_top's output ports, and of the block.

For a unit (``SYN_TOP`` set) ``syn/report.sh`` also runs
``syn/io_paths.tcl``, which reads the unit with ``read_slang`` as
``syn/elab.tcl`` does, maps it to single-bit gates, cuts every register,
latch, SRAM macro and clock gate, and lists each input port that reaches an
output port through logic alone. The list goes to ``io_paths.rpt`` in the
run's directory, and the run fails on any pair at all. The same script can be
run without a placement, for example
``SYN_TOP=al_sad SYN_FILES=rtl/sad.f SYN_OUT=build/io yosys -c syn/io_paths.tcl``.

``syn/report.sh`` prints the table and fails on a missing or unparsed
figure and on negative setup slack at either corner.

What is timed
-------------

``syn/al_top.sdc`` sets one 12.5 ns clock with 0.25 ns setup and 0.05 ns
hold uncertainty, 5.0 ns maximum and 0.5 ns minimum input and output delays
on every data port, and a driving cell and load. Its one exception is a
false path from ``rst_n``, which only enters the reset synchronizer. The
same file constrains the layouts of ``make pnr`` (see :doc:`layout`).

Only data pins are timed. The synchronized reset reaches every flop of the
block as one unbuffered net before placement, so ``syn/sta.tcl`` turns off
the recovery and removal checks, which would only show the missing buffer
tree. The layouts time them. The clock is ideal and nets have no wire
load, so these slacks are an upper bound for what a placement can reach.
Setup is checked at the slow corner (1.08 V, 125 C) and the fast corner
(1.32 V, -40 C for the cells, -55 C for the macros).

Results
-------

From ``make synth`` on the RTL of commit 47ef2bf, in 14 minutes on a
shared machine. Areas are in um2 and slacks in ns.

===========  ========  ======  =========  ==========  ===========  ===========
Unit         Cells     Macros  Cell area  Macro area  Setup, slow  Setup, fast
===========  ========  ======  =========  ==========  ===========  ===========
al_enc         15,629       6    314,258     376,543        +4.42        +6.23
al_gcm        135,859       0  2,159,239           0        +5.70        +9.50
al_frg          4,904       0    119,917           0        +6.19        +6.81
al_sad         35,799      13    649,510   1,963,592        +2.84        +8.76
al_ras         94,186      28  1,843,463   5,501,476        +3.01        +5.66
al_dec         20,151       5    451,212     685,755        +4.40        +7.01
al_pwr_csr     34,324       2    753,724     301,300        +4.56        +6.13
al_top              3       0        105           0        +1.76        +2.05
Total         340,855      54  6,291,428   8,828,666        +1.76        +2.05
===========  ========  ======  =========  ==========  ===========  ===========

The buffering step added 52,850 buffers, which are not in the cell counts.
No path fails. The worst path of the block runs from ``penable`` through
two gates of al_pwr_csr to ``pslverr``, between the two 5 ns port budgets,
because the APB completion is decoded in the cycle of the access. The worst
path inside a unit starts at the 2048x64 record macro of al_sad, whose
9.05 ns clock-to-output at the slow corner leaves 2.84 ns.

The same run on the RTL with the registered unit boundaries and the al_ras
changes (commit 81825aa merged with 1436997 and 00fa3ab) took 16 minutes:

===========  ========  ======  =========  ==========  ===========  ===========
Unit         Cells     Macros  Cell area  Macro area  Setup, slow  Setup, fast
===========  ========  ======  =========  ==========  ===========  ===========
al_enc         15,703       6    313,623     376,543        +4.69        +6.18
al_gcm        136,436       0  2,174,889           0        +5.77        +9.53
al_frg          4,900       0    120,026           0        +6.19        +6.81
al_sad         35,833      13    649,662   1,963,592        +2.84        +8.76
al_ras         99,272      28  1,972,944   5,501,476        +3.01        +5.77
al_dec         19,481       5    450,125     685,755        +4.36        +6.94
al_pwr_csr     34,269       2    753,177     301,300        +4.57        +6.14
al_top              3       0        105           0        +1.79        +2.06
Total         345,897      54  6,434,552   8,828,666        +1.79        +2.06
===========  ========  ======  =========  ==========  ===========  ===========

al_ras grew by 5,086 cells with its changes, and the
buffering step added 53,254 buffers.

The run on the RTL with the registered APB completion of al_pwr_csr and
the al_ras landing registers and FIFOs (commit 34aa937) took 22 minutes:

===========  ========  ======  =========  ==========  ===========  ===========
Unit         Cells     Macros  Cell area  Macro area  Setup, slow  Setup, fast
===========  ========  ======  =========  ==========  ===========  ===========
al_enc         15,703       6    313,623     376,543        +4.69        +6.18
al_gcm        136,446       0  2,175,063           0        +5.81        +9.55
al_frg          4,900       0    120,026           0        +6.19        +6.81
al_sad         35,758      13    649,573   1,963,592        +2.84        +8.76
al_ras         99,843      28  2,015,637   5,501,476        +3.15        +5.75
al_dec         19,837       5    450,262     685,755        +4.36        +6.94
al_pwr_csr     34,578       2    753,421     301,300        +4.58        +6.13
al_top              3       0        105           0        +5.54        +6.53
Total         347,068      54  6,477,709   8,828,666        +2.84        +5.75
===========  ========  ======  =========  ==========  ===========  ===========

The path from ``penable`` to ``pslverr`` is gone, so the worst path of the
block is now the one from the al_sad record macro, and the buffering step
added 53,033 buffers.

Units placed alone
------------------

Before the whole block could be timed, every unit was placed alone with
``make synth SYN_TOP=<unit> SYN_FILES=rtl/<list>.f``, which now needs
``SYN_PLACE=1``. The figures below are from those placements, on older RTL
(the al_gcm, al_ras, al_sad and al_pwr_csr rows on the RTL before the last
timing changes of al_gcm, al_ras and al_sad, and the al_enc and al_dec rows
from before their checksum accumulators got a reset). A unit placed alone
gives its own ports the block's 5 ns port budgets and sits in a floorplan
of its own, so its macros are at the edges of a much smaller die than in
the full block. Hold was reported on an ideal clock, so the negative
figures are the SRAM input hold times.

In the units placed alone below, the al_enc, al_gcm, al_sad and al_dec rows
are from the RTL with registered unit boundaries, and the al_ras and
al_pwr_csr rows from the RTL with the registered APB completion and the
al_ras landing registers (the placed runs took 46 minutes for al_ras and 5
for al_pwr_csr). None of them has a path from an input to an output.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Cells after placement
     - Macros
     - Setup, slow
     - Setup, fast
     - Register to register, slow
     - Hold, fast
   * - al_enc
     - 15,404
     - 17,675
     - 6
     - +1.44
     - +4.84
     - +2.02
     - -0.24
   * - al_gcm
     - 135,370
     - 155,256
     - 0
     - +0.02
     - +3.44
     - +0.02
     - +0.13
   * - al_sad
     - 35,872
     - 43,580
     - 13
     - +0.67
     - +4.08
     - +0.67
     - -0.04
   * - al_ras
     - 99,496
     - 120,768
     - 28
     - -0.36
     - +4.00
     - -0.36
     - -0.30
   * - al_dec
     - 19,665
     - 22,695
     - 5
     - +0.07
     - +4.25
     - +1.66
     - -0.23
   * - al_pwr_csr
     - 34,188
     - 40,953
     - 2
     - +0.49
     - +4.37
     - +3.06
     - -0.00

The al_ras row is from the RTL in which every SRAM pin of the unit has a
register of its own, every macro output lands in a register with nothing
in front of it, and the two-port FIFOs drive every macro pin from flops.
Its worst path (-0.36 ns) runs from the read pointer of the parser's
fragment queue through the queue's read mux and the 64 key compares of the
context CAM into the match register. The page-table landing register
still sits 3.1 ns of wire from its macro (-0.20 ns). Before these changes it had
94,434 cells and -0.86 ns, and -1.44 ns on the port path from
``csr_init_done`` to ``s_black_tready``. Its worst path now runs from the
page-table macro through 3.6 ns of wire into the enable mux of the landing
register (-0.49 ns). The next one (-0.34 ns) ran from the beat queue read
pointer through the ingress-length check of the fragment writer into the
drop statistics register. That check was then reduced to a 3-bit add on
the last beat, and the unit has not been placed again since.

al_enc and al_dec shrank by half when their descriptor and lookahead arrays
moved into two-port macros. al_ras fell from 108,005 to 94,434 cells when
the context keys lost the protocol byte and started to load through one
clock gate per context instead of an enable mux on every flop.

S-box
-----

The AES lanes use a composite-field S-box (``al_gcm_sbox``). The byte is
mapped into GF((2^4)^2), where GF(2^4) is built on w^4 + w + 1 and the
extension on x^2 + x + 0xa. The inverse of h x + l there needs only one
GF(2^4) inversion, of h^2 0xa + h l + l^2. The map back and the affine step
are merged into one GF(2) matrix. Of the eight roots of the AES polynomial in
the composite field, 0x50 gives the fewest XORs in the two matrices. It was
checked against the former table for all 256 inputs before the swap.

============================  =============  =============
Mapped at the slow corner     Table          Composite
============================  =============  =============
One S-box                     404 cells      171 cells
One lane (20 S-boxes)         11,849 cells   7,126 cells
al_gcm                        169,296 cells  128,018 cells
al_gcm area                   2.33 mm2       2.02 mm2
============================  =============  =============

Paths fixed in the RTL
----------------------

Each row names a unit's worst path in a placed run, the change that removed
it, and the register-to-register slack at the slow corner before and after
(in ns, or the port path where one is named). The first runs used the flow
without gain buffering and Kogge-Stone trees, so part of the early gains
comes from the flow.

.. list-table::
   :header-rows: 1
   :widths: 12 34 34 20

   * - Unit
     - Failing path
     - Change
     - Before, after
   * - al_gcm
     - lane load bit through ``lane_avail`` and the arbitration into the
       enables of the 384-bit issue payload
     - The payload registers follow the arbitration in every cycle with work,
       so only the valid and lane bits wait for a free lane
       (``al_gcm_dispatch``)
     - -13.8 before sizing, gone
   * - al_gcm
     - lane load bit fanning out to about 400 load selects in front of a
       whole AES round and the key-schedule step
     - Each lane loads its state, key and round registers with the select
       behind the round logic, and round 1 runs from them in the next
       cycle (``al_gcm_lane``)
     - -1.82, +3.02 through the load bit
   * - al_gcm
     - job queue AAD and keystream queue head, through the 16-slot read mux
       and the beat XOR, into the GHASH multiply and the tag register, and
       the same from ``enc_esp_tdata``
     - Each GHASH step and its multiplicand are registered ahead of the
       multiply, and the tag is ready one cycle later (``al_gcm_comb``)
     - -0.88 (port -1.07), +0.01
   * - al_gcm
     - key S-box and round key in front of AddRoundKey into the AES state
     - The key is expanded one round ahead and every round reads its key
       from a register (``al_gcm_lane``)
     - -0.83, +0.01 on the load path through the key step
   * - al_gcm
     - issued key through the key-size select and the key S-box at load,
       with the key word sums rebuilt by synthesis into four XORs in series
     - AES-128 keys are issued with the upper half repeated
       (``al_gcm_dispatch``) and the key word sums sit in a register
       (``al_gcm_lane``)
     - -0.02, +0.00
   * - al_gcm
     - ``pwr_gcm_in_en`` to ``gcm_ijob_ready``, ``pwr_gcm_out_en`` to
       ``gcm_ojob_ready`` and the dispatcher enable to ``gcm_h_ready``,
       each through the AND of a ready with its clock enable
     - Readies and valids gated by run flags registered from busy and the
       requests, and the H request and key taken into a register ahead of
       the dispatcher (``al_gcm``)
     - -0.04 port to port, +0.02 with no port path left
   * - al_enc
     - exception plan FIFO through ``enc_read_done`` into the enables of the
       exception report registers
     - The report fields follow an exception plan at the FIFO head in every
       idle cycle, and only the busy bit waits for the done decision
       (``al_enc_read``)
     - -0.03, +0.94
   * - al_dec
     - lookahead FIFO level subtraction through ``in_ready`` into the write
       decode of 64 entries
     - Full and empty come straight from the pointers (``al_fifo``); the
       lookahead has since moved into a two-port RAM
     - -0.17, +0.11
   * - al_pwr_csr
     - ``paddr`` to ``pslverr`` through the shadow and command decode
     - The write guard is decoded in the setup phase and held in a register
       (``al_csr_apb``)
     - -3.23 port to port, gone
   * - al_pwr_csr
     - 64-bit statistics adders mapped as ripple chains
     - Kogge-Stone carry trees (``syn/synth.tcl``)
     - -2.33, +3.32
   * - al_pwr_csr
     - ``paddr`` through the 48-to-1 counter mux into ``prdata``
     - The address is registered in the setup phase and a statistics read
       has one wait state (``al_csr_apb``)
     - -1.48 port path, -4.55 on the next path below
   * - al_pwr_csr
     - ``paddr`` through one read mux over every register into the read
       register
     - Each block of eight words loads its addressed word into a register
       in the setup phase, and the block is picked in the access phase
       (``al_csr_apb``)
     - -4.55 port path, +0.20
   * - al_sad
     - inbound record macro output through the enable mux of the record
       register
     - The macro output lands in a register with no enable, one lookup
       cycle more (``al_sad_in``)
     - -0.33, +0.72
   * - al_sad
     - ``csr_cmd_dir`` into the Identification RAM address
     - Every command input is registered where it enters al_sad
       (``al_sad``)
     - -3.98 port path, gone
   * - al_sad
     - fetch handshake into the Identification flop-array read, and
       ``seq_q`` through the limit compare into the Identification write
       enables
     - The Identification word is read from the registered index, and the
       verdict is registered one phase before the writes (``al_sad_out``)
     - -3.44 port path and -1.24, gone
   * - al_sad
     - replay top SRAM output through the window base subtraction and
       compare of the ESN pre-check
     - One compare of ``seq_low + W - 1`` against the SRAM output
       (``al_sad_replay``)
     - -1.38, -1.21 on the next path below
   * - al_sad
     - replay top and window SRAM outputs through the 64-bit window test
       into the commit status
     - A register stage on the replay RAM outputs (``al_sad_replay``)
     - -1.21, +5.34 out of the replay macros
   * - al_sad
     - ``pwr_sad_en`` through the ready gating and the handshake terms of
       busy into ``sad_busy``, and into ``sad_cmt_ready``
     - Busy is decoded from registers only, and the readies are gated by a
       run flag registered from busy and the requests (``al_sad``)
     - -2.24 port to port, +0.67 with no port path left
   * - al_ras
     - new-fragment flag through the extent compare into the end check, and
       the ready-queue read mux through the merger into its deficit
     - Extent row and compare results registered, ready-queue head in a
       register, deficit a beat later, buffer and page-table read data
       registered at their macros (``al_ras_extent``, ``al_ras_merge``,
       ``al_ras_buf``)
     - -7.55 before repair, -0.66
   * - al_ras
     - 2048x64 buffer macros through 3 ns of wire and the capture enable mux
     - Each bank is two 1024x64 macros, and every macro output lands in a
       register with nothing in front of it before the 16-way select
       (``al_ras_buf``)
     - -0.68, -0.13
   * - al_ras
     - length compare of the whole-packet FIFO into the macro write data
     - The in-range select is kept a cycle ahead in a register
       (``al_ras_whole``)
     - -2.73, -0.86 (beat queue read mux and wire left)
   * - al_ras
     - beat queue read mux into the write data of a whole-packet FIFO
       macro, and a buffer landing flop far from its macro
     - Every macro pin of the unit comes straight from a register
       (``al_ras_ram``, and ``al_fifo_ram`` with ``WRITE_REG``), and the
       readers wait a cycle longer
     - -0.86, -0.49 (a page-table landing register far from its macro)

Paths still failing
-------------------

No path fails before placement. The paths that failed in the units placed
alone, and in the layouts, are listed with their figures in
:doc:`known_issues`.
al_gcm passes its placed run with +0.02 ns, so its AES round, GHASH loop
and key step still have no margin.

Companion blocks
----------------

``make synth`` takes al_kex and al_pcl alone with their file lists. al_kex
is mapped with the abc script of the stock OpenROAD flow, because the
delay-driven mapping of the default script ran for more than an hour on its
64x64 multiplier. ``SYN_ABC=stock`` or ``SYN_ABC=default`` picks the script
for any top.

=========  ======  ======  =========  ==========  ===========  ===========  ==========  ===========================================
Block      Cells   Macros  Cell area  Macro area  Setup, slow  Setup, fast  Wall time   Make target
=========  ======  ======  =========  ==========  ===========  ===========  ==========  ===========================================
al_kex     87,376       4    996,429     385,067        +2.21        +5.76  18 min      ``make synth SYN_TOP=al_kex SYN_FILES=rtl/kex.f``
al_pcl     22,144      25    515,622   4,613,181        +3.15        +6.26  6 min       ``make synth SYN_TOP=al_pcl SYN_FILES=rtl/pcl.f``
=========  ======  ======  =========  ==========  ===========  ===========  ==========  ===========================================

Both have no path from an input to an output. The al_kex figures are from
commit 7e68e3b, with the registered APB completion, and the al_pcl figures
from commit 48dc310, before al_pcl_rule lost a redundant mask of the default
rule.

