al_pcl units
============

al_pcl is built from seven modules. The constants are in
``rtl/include/al_pcl_defs.vh``. Everything except al_pcl_csr runs on the
gated datapath clock ``gclk``; al_pcl_csr runs on ``clk``. Every module
takes the internal reset ``rst_n`` from the synchronizer in the top.

::

   s_axis -> al_pcl_parse --key--> al_pcl_issue --issue bus--+--> al_pcl_exact --+
                 |   |                  ^                     +--> al_pcl_trie  --+--> al_pcl_rule --verdict--> al_pcl_out -> m_axis
                 |   +--descriptor------|---------------------+--> (sideband)  --+                              ^
                 +--beats--> packet FIFO (al_fifo_ram) -------|-----------------------------------------------+
                                         | tokens, returns
                                     al_pcl_csr <--> APB, irq, clock enable

=================  =====  ==============================================================
Module             Clock  Contents
=================  =====  ==============================================================
al_pcl             both   reset synchronizer, al_clk_gate, packet FIFO, wiring
al_pcl_parse       gclk   header parse, key, malformed checks, FIFO write, descriptors
al_pcl_issue       gclk   issue register: keys first, tokens in free slots, ADDR_SEL
al_pcl_exact       gclk   hashes, four entry memories, compares, probe and read returns
al_pcl_trie        gclk   seven levels, walk, deepest rule, read returns
al_pcl_rule        gclk   sideband delay, rule memory, default rule, checks, verdict
al_pcl_out         gclk   descriptor and verdict queues, forward or drop, packet events
al_pcl_csr         clk    APB, registers, command engine, init pass, counters, irq,
                          clock enable and hysteresis
=================  =====  ==============================================================

Clock crossing between csr and the datapath
-------------------------------------------

Both clocks come from one clock, so there is no synchronizer. al_pcl_csr
drives the registered enable ``csr_clk_en`` into al_clk_gate. The gated
clock has a rising edge at the end of cycle t exactly when ``csr_clk_en``
is 1 during cycle t. So:

* a handshake from csr into the datapath (a token, ``s_axis`` through the
  parser's ready) counts only in a cycle where ``csr_clk_en`` is 1, and
  csr and the top AND it into the ready;
* an output of the datapath is fresh in cycle t only if the gated clock
  rose at the start of cycle t. csr keeps ``csr_tick`` (``csr_clk_en``
  delayed by one cycle) and takes a pulse from the datapath (a return, a
  packet event) only while ``csr_tick`` is 1.

Datapath outputs that csr reads as levels (busy flags, ADDR_SEL) hold
their value while the clock is stopped.

Ports
-----

Widths are named in the defines file. Signals are listed by group.

al_pcl_parse
~~~~~~~~~~~~

=================== ======================= === =====================================================
Signal              Width                   Dir Meaning
=================== ======================= === =====================================================
s_axis_*            as the top              in  tvalid, tdata, tkeep, tlast, tuser
par_s_ready         1                       out ``s_axis_tready`` of the top
csr_run             1                       in  init done and clock enabled (from csr, a flop)
par_fifo_valid      1                       out beat into the packet FIFO
par_fifo_data       PCL_FIFO_W              out {tlast, tkeep, tdata}
fifo_in_ready       1                       in
par_key_valid       1                       out one-cycle pulse, at most one per packet and never
                                                in two cycles less than 3 apart
par_key             PCL_KEY_W               out
par_key_sa          PCL_SA_W                out SA index of the packet
par_key_prot        1                       out protected flag of the packet
par_desc_valid      1                       out one descriptor per packet, in the cycle after the
                                                beat that completes its key or shows it malformed
par_desc_data       PCL_DESC_W              out
out_desc_room       1                       in  at least two free descriptor slots (a flop)
par_busy            1                       out a packet is part way in
=================== ======================= === =====================================================

The parser pushes each beat into the FIFO in the cycle it accepts it, and
``par_s_ready`` is ``fifo_in_ready && csr_run`` and, on the first beat of a
packet, ``out_desc_room``. The key and the descriptor of a packet are
pushed together, from flops, in the cycle after the beat that completes
the key. A malformed packet pushes only its descriptor, in the cycle after
the beat that shows it malformed, so at most one cycle after its last
beat.

al_pcl_issue
~~~~~~~~~~~~

=================== ======================= === =====================================================
Signal              Width                   Dir Meaning
=================== ======================= === =====================================================
par_key_valid ...   as above                in  key, SA, protected flag
csr_tok_valid       1                       in  a token waits
csr_tok_kind        PCL_KIND_W              in
csr_tok_loc         PCL_LOC_W               in
csr_tok_data        PCL_TOK_DATA_W          in
iss_tok_ready       1                       out the token is taken this cycle (no key this cycle)
iss_kind            PCL_KIND_W              out issue register, PCL_KIND_NONE when empty
iss_key             PCL_KEY_W               out key of a KEY, or the key field of an XPROBE token
iss_addr            PCL_ADDR_W              out address picked for a KEY by ADDR_SEL at issue
iss_sa              PCL_SA_W                out
iss_prot            1                       out
iss_loc             PCL_LOC_W               out
iss_data            PCL_TOK_DATA_W          out
iss_addr_sel        1                       out the current ADDR_SEL
iss_busy            1                       out the issue register holds a key or token
=================== ======================= === =====================================================

A key always takes the slot. A token is taken only in a cycle without a
key, and csr holds it steady until then. An ADDR_SEL token sets
``iss_addr_sel`` to ``csr_tok_data[0]`` and also enters the issue register
(the other units ignore it). The issue register is the cycle-0 reference of
PCL_LAT_LOOKUP.

Token kinds and their payload on ``iss_loc`` and ``iss_data``:

============== ================================= ==========================================
Kind           Location                          Data
============== ================================= ==========================================
XPROBE         none                              key in the entry's key field
XREAD          bank, way, index (row)            none
XWRITE         bank, way, index (row)            exact entry
XCLEAR         index (row), all four ways        none
TREAD          level, index                      none
TWRITE         level, index                      trie entry in bits 19:0
RREAD          index                             none
RWRITE         index                             rule word in bits 31:0
DEFAULT        none                              rule word in bits 31:0
ADDR_SEL       none                              bit 0
============== ================================= ==========================================

al_pcl_exact
~~~~~~~~~~~~

=================== ======================= === =====================================================
Signal              Width                   Dir Meaning
=================== ======================= === =====================================================
iss_*               as above                in  issue bus
exa_hit             1                       out in cycle PCL_LAT_LOOKUP after the slot's issue
exa_rule            PCL_RULE_IDX_W          out 0 without a hit
exa_ret_valid       1                       out one-cycle pulse for an XPROBE or XREAD
exa_ret_match       4                       out XPROBE: entry holds the key, bit 2·bank + way
exa_ret_free        4                       out XPROBE: entry is invalid
exa_ret_row0        PCL_EXACT_ROW_W         out XPROBE: h0 of the key
exa_ret_row1        PCL_EXACT_ROW_W         out XPROBE: h1 of the key
exa_ret_entry       PCL_EXACT_ENTRY_W       out XREAD: the entry
exa_busy            1                       out a slot is in the unit, after the issue register
=================== ======================= === =====================================================

Parameter ``ROWS`` (default PCL_EXACT_ROWS) sets the rows of a bank, for
the unit testbench and the proof. The hash then keeps the low bits.

al_pcl_trie
~~~~~~~~~~~

=================== ======================= === =====================================================
Signal              Width                   Dir Meaning
=================== ======================= === =====================================================
iss_*               as above                in  issue bus
tri_hit             1                       out in cycle PCL_LAT_LOOKUP after the slot's issue
tri_rule            PCL_RULE_IDX_W          out 0 without a hit
tri_ret_valid       1                       out one-cycle pulse for a TREAD
tri_ret_entry       PCL_TRIE_ENTRY_W        out
tri_busy            1                       out a slot is in the unit
=================== ======================= === =====================================================

Parameter ``NODES`` (default PCL_TRIE_NODES) sets the nodes per level.

al_pcl_rule
~~~~~~~~~~~

=================== ======================= === =====================================================
Signal              Width                   Dir Meaning
=================== ======================= === =====================================================
iss_*               as above                in  issue bus, delayed inside to PCL_LAT_LOOKUP
exa_hit, exa_rule   as above                in
tri_hit, tri_rule   as above                in
rul_vd_valid        1                       out one verdict per KEY, in key order
rul_vd_data         PCL_VERDICT_W           out
rul_ret_valid       1                       out one-cycle pulse for an RREAD
rul_ret_word        PCL_RULE_W              out
rul_busy            1                       out a slot is anywhere after the issue register up to here
=================== ======================= === =====================================================

Parameter ``RULES`` (default PCL_RULES). A DEFAULT token replaces the
default rule at the stage where the rule is chosen. The verdict of a key
leaves at most 8 cycles after PCL_LAT_LOOKUP.

al_pcl_out
~~~~~~~~~~

=================== ======================= === =====================================================
Signal              Width                   Dir Meaning
=================== ======================= === =====================================================
par_desc_valid      1                       in
par_desc_data       PCL_DESC_W              in
out_desc_room       1                       out
rul_vd_valid        1                       in
rul_vd_data         PCL_VERDICT_W           in
fifo_out_valid      1                       in  packet FIFO read side
fifo_out_data       PCL_FIFO_W              in
out_fifo_ready      1                       out
m_axis_*            as the top              out tvalid, tdata, tkeep, tlast, tuser; tready in
out_evt_valid       1                       out one-cycle pulse per packet, after its last beat
out_evt_malformed   1                       out
out_evt_hit         PCL_HIT_W               out
out_evt_reason      PCL_REASON_W            out PCL_REASON_NONE for a forwarded packet
out_evt_bytes       14                      out ingress bytes of the packet, saturating at 16,383
out_busy            1                       out a descriptor or verdict is queued
=================== ======================= === =====================================================

The descriptor queue holds PCL_DESC_DEPTH entries. The verdict queue never
holds more than PCL_VERDICT_DEPTH, because every queued verdict belongs to
a packet with at least three beats in the FIFO, and it is built 32 deep
since al_fifo needs a power of two. A verdict leaves its queue when the first beat of its
packet leaves the FIFO.

al_pcl_csr
~~~~~~~~~~

=================== ======================= === =====================================================
Signal              Width                   Dir Meaning
=================== ======================= === =====================================================
APB                 as the top              in  psel, penable, pwrite, paddr, pwdata, pstrb
APB                 as the top              out prdata, pready, pslverr
irq                 1                       out
s_axis_tvalid       1                       in  wake
csr_clk_en          1                       out registered enable of al_clk_gate
csr_run             1                       out init done AND ``csr_clk_en``, both flops
csr_tok_*           as above                out token to the issue stage
iss_tok_ready       1                       in
iss_addr_sel        1                       in
exa_ret_*           as above                in  taken while ``csr_tick``
tri_ret_*           as above                in
rul_ret_*           as above                in
out_evt_*           as above                in
par_busy            1                       in  activity for the clock enable
iss_busy            1                       in
fifo_busy           1                       in  the packet FIFO is not empty
exa_busy, tri_busy  1                       in
rul_busy, out_busy  1                       in
=================== ======================= === =====================================================

The clock enable is the OR of ``s_axis_tvalid``, a pending CMD or init
pass, every busy flag, and a hysteresis count of HYST cycles after they
all fall, registered once.
