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
hold uncertainty, a 5% derate of the clock tree, 5.0 ns maximum and 0.5 ns
minimum input and output delays on every data port, and a driving cell and
load. Its one exception is a false path from ``rst_n`` into the two flops
of the reset synchronizer. The same file constrains the layouts of ``make
pnr`` (see :doc:`layout`).

Only data pins are timed. The synchronized reset reaches every flop of the
block as one unbuffered net before placement, so ``syn/sta.tcl`` turns off
the recovery and removal checks, which would only show the missing buffer
tree. The placed run (``SYN_PLACE=1``) and the layouts time them after the
reset net is buffered. The clock is ideal and nets have no wire load, so
these slacks are an upper bound for what a placement can reach. Setup is
checked at the slow corner (1.08 V, 125 C) and the fast corner (1.32 V,
-40 C for the cells, -55 C for the macros).

Results
-------

From ``make synth`` on the RTL of this revision, in 19 minutes on a shared
machine. Areas are in um2 and slacks in ns.

===========  ========  ======  =========  ==========  ===========  ===========
Unit         Cells     Macros  Cell area  Macro area  Setup, slow  Setup, fast
===========  ========  ======  =========  ==========  ===========  ===========
al_enc         15,703       6    313,623     376,543        +4.69        +6.18
al_gcm        136,446       0  2,175,063           0        +5.81        +9.55
al_frg          4,900       0    120,026           0        +6.19        +6.81
al_sad         35,821      13    649,700   1,963,592        +2.84        +8.76
al_ras        100,244      28  2,024,696   5,501,476        +3.15        +5.76
al_dec         19,837       5    450,262     685,755        +4.36        +6.94
al_pwr_csr     34,663       2    755,259     301,300        +4.62        +6.15
al_top              3       0        105           0        +5.54        +6.53
Total         347,617      54  6,488,733   8,828,666        +2.84        +5.76
===========  ========  ======  =========  ==========  ===========  ===========

The buffering step added 53,185 buffers, which are not in the cell counts.
No path fails. The worst path of the block starts at the 2048x64 record
macro of al_sad, whose 9.05 ns clock-to-output at the slow corner leaves
2.84 ns. At the fast corner the worst path runs from ``s_black_tdata`` into
al_ras.

Units placed alone
------------------

Every unit of the engine is also placed alone with ``make synth
SYN_PLACE=1 SYN_TOP=<unit> SYN_FILES=rtl/<list>.f``. A unit placed alone
gives its own ports the block's 5 ns port budgets and sits in a floorplan
of its own, so its macros are at the edges of a much smaller die than in
the full block. ``syn/place.tcl`` sets the macros in rows along the bottom
and top edges with their pins towards the core, and a row stacked on
another leaves a 30 um channel of standard-cell rows in front of the pins
of the row nearer the edge. After global placement ``syn/land.tcl`` moves every
landing register next to its macro, as in the layouts (see
:doc:`layout`). The clock is ideal, so hold and removal are reported before
any hold buffer, and the negative hold figures are the SRAM input hold
times. The table is from the RTL and constraints of this revision, slacks
in ns. None of the units has a path from an input to an output.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Cells after placement
     - Macros
     - Setup, slow
     - Setup, fast
     - Register to register, slow
     - Hold, slow
     - Hold, fast
     - Recovery, slow
     - Recovery, fast
     - Removal, slow
     - Removal, fast
     - Wall time
   * - al_enc
     - 15,380
     - 17,615
     - 6
     - +1.08
     - +4.67
     - +2.05
     - -0.64
     - -0.26
     - +5.58
     - +6.48
     - +1.49
     - +0.92
     - 3 min
   * - al_gcm
     - 135,370
     - 155,256
     - 0
     - +0.02
     - +3.44
     - +0.02
     - +0.38
     - +0.13
     - +4.81
     - +5.87
     - +1.91
     - +1.13
     - 23 min
   * - al_sad
     - 35,859
     - 42,616
     - 13
     - +0.63
     - +3.99
     - +0.66
     - -0.19
     - -0.07
     - +5.17
     - +6.21
     - +2.03
     - +1.19
     - 10 min
   * - al_ras
     - 100,125
     - 118,218
     - 28
     - +0.00
     - +3.66
     - +0.00
     - -0.73
     - -0.30
     - +1.58
     - +3.41
     - +1.75
     - +1.00
     - 47 min
   * - al_dec
     - 19,781
     - 22,898
     - 5
     - +0.12
     - +4.11
     - +0.67
     - -0.62
     - -0.26
     - +5.23
     - +6.19
     - +2.02
     - +1.24
     - 4 min
   * - al_pwr_csr
     - 34,188
     - 40,953
     - 2
     - +0.49
     - +4.35
     - +3.06
     - -0.02
     - -0.00
     - +4.38
     - +5.79
     - +2.03
     - +1.14
     - 5 min

Every unit passes placed alone, al_ras with no margin. Every SRAM pin of
al_ras has a register of its own, every macro output lands in a register
with nothing in front of it, and the two-port FIFOs drive every macro pin
from flops. With its 1,619 landing cells next to their macros, the worst
path of al_ras (+0.001 ns) carries the fragment key from the read pointer
of the parser's fragment queue through its buffer tree into the 64
context key registers. al_gcm has no macros, so neither the landing step
nor the channels change its placement.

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

No path fails before placement or in a unit placed alone. al_gcm passes
its placed run with +0.02 ns, so its AES round, GHASH loop and key step
still have no margin, and al_ras passes with +0.001 ns. The paths that
fail in the layouts are listed with their figures in :doc:`known_issues`.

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
al_pcl     22,184      25    516,148   4,613,181        +3.15        +6.24  1 min       ``make synth SYN_TOP=al_pcl SYN_FILES=rtl/pcl.f``
=========  ======  ======  =========  ==========  ===========  ===========  ==========  ===========================================

Both have no path from an input to an output. The al_kex figures are from
commit 7e68e3b, with the registered APB completion, whose al_kex RTL is
that of this revision, and the al_pcl figures from this revision.

