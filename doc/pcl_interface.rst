al_pcl interface specification
==============================

al_pcl is the inbound policy classifier. It checks every decrypted inner
IPv4 packet against the gateway's inbound policy before the packet reaches
the LAN. It looks the packet's flow up in an exact table and one of its
addresses in a longest-prefix table, applies the rule that wins, and either
forwards the packet unchanged with the rule's class or drops it and counts
the reason. The host changes the tables while traffic runs, and no packet is
ever classified against a half-written change. It is a block of its own on
one clock with one reset, usable alone or behind the red out port of
Alliston-IPsec. This page specifies everything that can be seen at its
ports and registers.

Ports
-----

All ports are on ``clk`` (80 MHz). ``rst_n`` is asynchronous and active low.

================== ===== ==== ==============================================================
Signal             Width Dir  Meaning
================== ===== ==== ==============================================================
clk                1     in   clock
rst_n              1     in   asynchronous reset, active low
s_axis_tvalid      1     in   packets in, AXI4-Stream
s_axis_tready      1     out
s_axis_tdata       64    in
s_axis_tkeep       8     in
s_axis_tlast       1     in
s_axis_tuser       9     in   bits 7:0 SA index, bit 8 protected flag
m_axis_tvalid      1     out  permitted packets out, AXI4-Stream
m_axis_tready      1     in
m_axis_tdata       64    out
m_axis_tkeep       8     out
m_axis_tlast       1     out
m_axis_tuser       17    out  bits 7:0 SA index, bit 8 protected flag, bits 16:9 class
psel               1     in   APB4 slave
penable            1     in
pwrite             1     in
paddr              12    in   byte address, bits 1:0 ignored
pwdata             32    in
pstrb              4     in   ignored, every write is a whole word
prdata             32    out
pready             1     out
pslverr            1     out  valid with ``pready`` in the access phase
irq                1     out  level, high while IRQ_STATUS and IRQ_ENABLE share a set bit
================== ===== ==== ==============================================================

Streams
~~~~~~~

Both streams carry IPv4 packets without a link header, as Alliston-IPsec's
red ports do. Byte 0 of a beat is ``tdata[7:0]`` and is the first byte on
the wire, so the version and IHL byte of a packet is in ``tdata[7:0]`` of
its first beat. ``tkeep`` is contiguous from bit 0, has at least one bit
set, and only the last beat of a packet may have bytes missing. A source
holds ``tvalid`` and its payload steady until ``tready``. ``s_axis_tuser``
is sampled on the first beat of each packet. Behind Alliston-IPsec the SA
index is the engine's ``m_red_tuser`` and the protected flag is 1. A
packet that did not arrive through an SA has the flag at 0.

A permitted packet leaves on ``m_axis`` with exactly the bytes and
``tkeep`` it arrived with, and ``m_axis_tuser`` holds its SA index and
protected flag as they arrived and the class of its rule on every beat.
Packets leave in the order they arrived. A dropped packet does not appear
on ``m_axis`` at all. The ingress length of a packet is the number of
bytes ``tkeep`` marks in it, and every byte counter counts ingress lengths.
A packet is at most 16,383 bytes long, as at the ports of Alliston-IPsec.
A longer packet is classified and forwarded or dropped as any other, but
PERMIT_BYTES counts it as 16,383 bytes.

Classification
--------------

The key
~~~~~~~

The parser reads the IPv4 header and the four bytes after it as the beats
go by. With the header's bytes numbered from 0, it takes

=================== =============================== ==================================
Field               Bytes                           Note
=================== =============================== ==================================
version, IHL        0                               version in bits 7:4, IHL in 3:0
fragment offset     6 and 7                         low 13 bits, big-endian
protocol            9
source address      12 to 15                        big-endian, byte 12 most significant
destination address 16 to 19
source port         4·IHL and 4·IHL + 1             big-endian
destination port    4·IHL + 2 and 4·IHL + 3         big-endian
=================== =============================== ==================================

A packet with a fragment offset of zero is a first fragment or a whole
packet. Ports are taken only for TCP (6), UDP (17) and SCTP (132) in such
a packet. For every other protocol, and for every packet with a nonzero
offset (a non-initial fragment), both ports are zero. The non-initial
fragment bit of the key is 1 exactly when the offset is nonzero. The key
is these 105 bits, most significant first:

======== ====== =====================
Bits     Width  Field
======== ====== =====================
104:73   32     source address
72:41    32     destination address
40:33    8      protocol
32:17    16     source port
16:1     16     destination port
0        1      non-initial fragment
======== ====== =====================

The key needs bytes 0 to 19, and bytes 4·IHL to 4·IHL + 3 as well when it
takes ports. Options are allowed, so with IHL 15 the ports are bytes 60 to
63. The parser checks nothing else: the total length, the checksum and the
TTL are not looked at, and the packet leaves unchanged.

Malformed packets
~~~~~~~~~~~~~~~~~

A packet is malformed, and dropped without a lookup, when its version is
not 4, its IHL is below 5, or it ends before the last byte its key needs.
It is counted in DROP_MALFORMED and in no other counter. A malformed packet
keeps its place in the packet order, so the packets around it are not
affected.

Tables and precedence
~~~~~~~~~~~~~~~~~~~~~

Every key is looked up in two tables at once, and the rule is picked in
this order:

#. An exact hit: an entry of the exact table holds the whole key. Its rule
   index selects a rule of the rule table.
#. A prefix hit: the walk of the prefix table for the packet's address
   finds an entry with a rule. The rule of the deepest such entry on the
   walk is used.
#. Otherwise the default rule, which is held in a register and not in the
   rule table.

The prefix table works on the source address while STATUS.ADDR_SEL is 0
and on the destination address while it is 1. The bit changes only with
CLEAR.

Rules
~~~~~

A rule is one 32-bit word, in the rule table (1,024 rules, index 0 to
1023), in the DATA register and in DEFAULT_RULE:

======= ============ ==============================================================
Bits    Field        Meaning
======= ============ ==============================================================
7:0     CLASS        class given to a permitted packet in ``m_axis_tuser``
15:8    SA           SA index the packet must have arrived on, with SA_CHECK
23:16   PROTO        protocol the packet must carry, with PROTO_CHECK
24      PERMIT       1 forwards the packet, 0 discards it
25      SA_CHECK     the packet must be protected and its SA index must equal SA
26      PROTO_CHECK  the key's protocol must equal PROTO
31:27   reserved     written as zero, read as zero
======= ============ ==============================================================

SA_CHECK is the check of RFC 4301, section 5.2, that a packet arrived on
the SA its policy names. A looked-up packet gets the first of these
outcomes that applies:

=============================================================== ================
Condition                                                       Counted in
=============================================================== ================
PERMIT is 0 and the rule came from an exact or a prefix hit     DROP_DISCARD
PERMIT is 0 and the rule is the default rule                    DROP_DEFAULT
SA_CHECK is 1 and the packet is not protected or its SA differs DROP_SA
PROTO_CHECK is 1 and the protocol differs                       DROP_PROTO
otherwise the packet is forwarded with CLASS                    PERMIT_PKTS
=============================================================== ================

Every looked-up packet also counts once in HIT_EXACT, HIT_PREFIX or
HIT_DEFAULT by the source of its rule, whether it is forwarded or dropped.

Fragments
~~~~~~~~~

Fragments are matched statelessly, as RFC 4301, section 7 allows. A
first fragment has its ports and is classified like a whole packet. A
non-initial fragment has the fragment bit set and zero ports, so an exact
entry for a flow with ports never matches it. To admit the non-initial
fragments of a flow that only an exact entry permits, the host adds a
second exact entry with the same addresses and protocol, zero ports and the
fragment bit set. An exact entry with the bit clear and zero ports matches
real packets with ports 0 and 0 (and packets of protocols without ports),
never fragments. The prefix table and the default rule treat a non-initial
fragment like any packet of its address, and PROTO_CHECK uses its protocol
field.

Exact table
-----------

The exact table has two banks of 512 rows, and every row has two ways, so
it holds 2,048 entries. An entry holds a valid bit, a whole key and a rule
index. A key can sit only in row h0(key) of bank 0 or row h1(key) of
bank 1, and a lookup compares all four entries of those two rows with the
key. Where more than one entry holds the key, the first in the order bank 0
way 0, bank 0 way 1, bank 1 way 0, bank 1 way 1 gives the rule.

The hash of bank b is the remainder of the key, read as a polynomial over
GF(2) with bit i the coefficient of x^i, divided by g_b:

* g0 = x^9 + x^4 + 1
* g1 = x^9 + x^6 + x^4 + x^3 + 1

The remainder has degree below 9, and its coefficients are the row number.
For example, in C:

.. code-block:: c

   /* key[0] holds bits 63:0, key[1] bits 104:64 */
   unsigned pcl_hash(const uint64_t key[2], unsigned poly)
   {
       unsigned rem = 0;
       for (int i = 104; i >= 0; i--) {
           unsigned bit = (key[i / 64] >> (i % 64)) & 1;
           rem = (rem << 1) | bit;
           if (rem & 0x200)
               rem ^= 0x200 | poly;
       }
       return rem;
   }

with ``poly`` 0x011 for bank 0 and 0x059 for bank 1.

Prefix table
------------

The prefix table is a trie of seven levels over the 32-bit address. Level 0
has 256 entries indexed by address bits 31:24. Levels 1 to 6 have 256 nodes
of 16 entries, and level L uses address bits 27-4L to 24-4L as the nibble
within a node, so level 6 uses bits 3:0. An entry has a child flag, a child
node (the node of the next level that the walk enters), a rule flag and a
rule index. The walk starts at the level-0 entry of the address, remembers
the rule of every entry it passes that has one, and enters the child node
while the entry has one. The last remembered rule is the prefix hit. A
level-6 entry never has a child.

A prefix P/len belongs to level 0 when len is at most 8 and to level
ceil((len - 8) / 4) otherwise. It covers 2^(8 - len) entries of level 0,
or 2^(8 + 4L - len) entries of one node at its level L, and the entries it
covers hold its rule, unless a longer prefix of the same level covers the
entry too. The tables keep no prefixes, so this expansion is the host's
work. Because the walk keeps the deepest rule, a shorter prefix at an upper
level stays in force under the nodes below it.

Host procedures
~~~~~~~~~~~~~~~

The host keeps a shadow of the prefix table: for every entry, its child
and the prefix whose rule it holds, and a list of free nodes for each of
levels 1 to 6. It changes the table only as follows, one TWRITE at a time.

To add P/len with rule r (or change the rule of P/len), at level L:

#. Walk P's path from level 0 to level L - 1. Where an entry on the path
   has no child, take a free node n of the next level, write all 16 of
   its entries empty (DATA 0), and only then write the entry with child n,
   keeping its rule fields. A node just freed may be taken at once.
#. Write every entry of level L that P covers and whose rule is absent or
   belongs to a prefix no longer than len: rule r, child fields kept.

To delete P/len:

#. Write every entry of level L that holds P's rule with the rule of the
   longest remaining prefix of level L that covers the entry, or with no
   rule if there is none. Child fields are kept.
#. From level L up to level 1, while the node on P's path holds no rule
   and no child in any of its entries, write the entry of the level above
   that links it without its child, keeping its rule fields, and put the
   node on the free list.

A key reads one entry per level, so it always sees each single TWRITE
completely or not at all. Every write above changes the result of the walk
only for the addresses of the entry it writes, and only from the old to the
new answer, so each packet gets either the old or the new verdict of its
own address while a prefix is added or deleted. A prefix needs at most one
node per level, so any 256 prefixes fit.

An exact INSERT that returns FULL is resolved by the host's bounded cuckoo
walk, which needs a shadow of the exact table. The host searches
breadth-first, up to six moves deep, for a chain of entries in which each
key can move to a free way of its row in the other bank, starting from the
four entries of the new key's rows. It then performs the chain from its
end: each key is first written into its new place with XWRITE, and only
then is its old place overwritten by the key before it in the chain, the
last being the new key. Every key is in the table at least once, with the
same rule, at every moment, so no packet changes its verdict during a move.
With this walk 1,024 random flows fit in the table.

Commands
--------

The host writes the staging registers (KEY0 to KEY3, LOC, DATA) and then
starts a command by writing its code to CMD while STATUS.INIT and
STATUS.BUSY are 0. Only one command runs at a time. Every table and
configuration change travels through the lookup pipeline in order with the
keys, so each packet is classified against the tables entirely before or
entirely after each write.

==== ======== =========================== ========================= ======================
Code Command  Uses                        Does                      Results
==== ======== =========================== ========================= ======================
1    XINSERT  KEY0-3, DATA.RULE           see below                 INSERTED, UPDATED, FULL
2    XDELETE  KEY0-3                      invalidates every entry   DELETED, NOT_FOUND
                                          that holds the key
3    XREAD    LOC.BANK, LOC.WAY,          copies the entry into     OK
              LOC.INDEX (row)             KEY0-3 and DATA
4    XWRITE   LOC.BANK, LOC.WAY,          writes the entry, with no OK
              LOC.INDEX, KEY0-3, DATA     check of its hash
5    TREAD    LOC.LEVEL, LOC.INDEX        copies the entry to DATA  OK
6    TWRITE   LOC.LEVEL, LOC.INDEX, DATA  writes the entry          OK
7    RREAD    LOC.INDEX                   copies the rule to DATA   OK
8    RWRITE   LOC.INDEX, DATA             writes the rule           OK
9    CLEAR    CMD.ADDR_SEL                empties level 0, sets     OK
                                          ADDR_SEL, empties the
                                          exact table
10   CONFIG   DATA                        sets the default rule     OK
==== ======== =========================== ========================= ======================

XINSERT looks the key up in its two rows. If entries hold the key, every
one of them gets the new rule index (UPDATED). Otherwise the key goes into
the first free entry in the order bank 0 way 0, bank 0 way 1, bank 1 way 0,
bank 1 way 1 (INSERTED). If all four are taken nothing is written (FULL).
XDELETE writes every entry that holds the key with VALID 0 and RULE 0 and
keeps its key bits, which XREAD then returns.

For the trie, LOC.INDEX is the entry number 0 to 255 at level 0, and
node · 16 + nibble at levels 1 to 6. CLEAR empties all 256 level-0 entries
first, then sets ADDR_SEL to CMD bit 8, then invalidates all 2,048 exact
entries. CLEAR and the initialization pass write every level-0 entry and
every exact entry as all zeros. Since an exact hit wins, a key issued while
CLEAR runs gets either its verdict from before CLEAR or the one after it.
Levels 1 to 6 and the rule table are not touched, because no walk reaches a
node once level 0 is empty. CONFIG replaces the default rule for every key
issued after it.

A command completes with ``pslverr``, and changes nothing at all, when

* STATUS.BUSY or STATUS.INIT is 1 in its setup phase,
* its code is 0 or 11 to 15,
* a LOC field it uses is out of range: a row above 511, a level above 6,
  a level-0 index above 255, a rule index above 1023, or a TWRITE at level
  6 with CHILD_VALID set.

Fields a command does not use are ignored.

A command's result is in STATUS.RESULT and IRQ_STATUS.DONE is set when it
completes. The result codes are:

==== ==========
Code Result
==== ==========
0    OK
1    INSERTED
2    UPDATED
3    FULL
4    DELETED
5    NOT_FOUND
==== ==========

STATUS.BUSY is 1 from the cycle after the CMD write's access
phase until the command completes. A command completes within these
numbers of cycles of that access phase, with any traffic at ``s_axis``:

=============================================== =========
Command                                         Cycles
=============================================== =========
XWRITE, TWRITE, RWRITE, CONFIG                  8
XREAD, TREAD, RREAD                             40
XINSERT, XDELETE                                48
CLEAR                                           1,200
=============================================== =========

The key of a packet is complete at the beat that carries the last byte it
needs. A packet whose key is complete before the CMD write's access phase
is classified without any of the command's changes. A packet whose first
beat ``s_axis`` accepts after the cycle in which STATUS.BUSY falls is
classified with all of them. Any other packet sees each of the command's
writes either entirely or not at all.

Registers
---------

Registers are 32 bits at word addresses. Every access completes without a
wait state: ``pready`` is high in the first cycle of the access phase.
``pready``, ``pslverr`` and ``prdata`` come from flops loaded at the end of
the setup phase, so a read returns the register as it was in the setup
phase, and the checks that refuse a write use the state of the setup phase.
Writes take effect at the end of the access phase. Reads of an unmapped
address, and writes to an unmapped or read-only address, complete with
``pslverr``, read as zero and change nothing. Bits outside a register's
fields read as zero and are ignored on writes.

======= ============ ==== ======== =================================================
Address Register     Type Reset    Fields
======= ============ ==== ======== =================================================
0x000   ID           RO   50430100 block identifier
0x004   CMD          RW   0        3:0 CODE, 8 ADDR_SEL (CLEAR only); a write starts
                                   the command, a read returns the last accepted write
0x008   STATUS       RO   1        0 INIT, 1 BUSY, 2 DONE, 3 CLK_ON, 4 ADDR_SEL,
                                   11:8 RESULT
0x00C   IRQ_STATUS   W1C  0        0 DONE, set when a command completes
0x010   IRQ_ENABLE   RW   0        0 DONE
0x014   HYST         RW   32       7:0 idle cycles before the datapath clock stops
0x018   DEFAULT_RULE RO   0        the rule word set by the last CONFIG
0x020   KEY0         RW   0        source address
0x024   KEY1         RW   0        destination address
0x028   KEY2         RW   0        31:16 source port, 15:0 destination port
0x02C   KEY3         RW   0        7:0 protocol, 8 non-initial fragment
0x030   LOC          RW   0        11:0 INDEX, 18:16 LEVEL, 20 WAY, 24 BANK
0x034   DATA         RW   0        entry or rule word, below
0x100   counters     RO   0        ten 64-bit counters, below
======= ============ ==== ======== =================================================

STATUS.DONE is 1 from a command's completion until the next command
starts, and STATUS.RESULT reads 0 from the start of a command until it
completes. STATUS.CLK_ON is 1 while the datapath clock runs. A write to KEY0
to KEY3, LOC or DATA while STATUS.BUSY is 1 in its setup phase completes
with ``pslverr`` and changes nothing. A read command writes its result into
the staging registers when it completes. DATA keeps bits 31 and 26:0 of a
write, and bits 30:27 read as zero. A write to HYST applies at once: the
clock stops when the idle count reaches the new value. If a write to IRQ_STATUS meets a
completion in the same cycle, DONE is set.

DATA holds one of three layouts, by command:

================ ====================================================
Command          DATA fields
================ ====================================================
XREAD, XWRITE    9:0 RULE, 31 VALID
XINSERT          9:0 RULE
TREAD, TWRITE    9:0 RULE, 15 RULE_VALID, 23:16 CHILD, 31 CHILD_VALID
RREAD, RWRITE    the rule word
CONFIG           the rule word
================ ====================================================

An invalid exact entry, and an entry whose flags are 0, read back with the
other fields as last written.

Counters
~~~~~~~~

Counter n is at 0x100 + 8·n (bits 31:0) and 0x104 + 8·n (bits 63:32). A
read of a low word returns bits 31:0 and stores bits 63:32 of the same
counter in one snapshot register, and a read of any high word returns the
snapshot, so the host reads the low word first. Counters reset to zero,
wrap at 2^64, and count a packet when its last beat leaves ``m_axis`` or is
dropped, and are up to date 4 cycles after that.

== =============== ==========================================
n  Counter         Counts
== =============== ==========================================
0  PERMIT_PKTS     packets forwarded
1  PERMIT_BYTES    ingress bytes of forwarded packets
2  HIT_EXACT       looked-up packets whose rule came from an exact hit
3  HIT_PREFIX      looked-up packets whose rule came from a prefix hit
4  HIT_DEFAULT     looked-up packets that got the default rule
5  DROP_MALFORMED  malformed packets
6  DROP_DISCARD    dropped by an exact or prefix rule with PERMIT 0
7  DROP_DEFAULT    dropped by the default rule with PERMIT 0
8  DROP_SA         dropped by SA_CHECK
9  DROP_PROTO      dropped by PROTO_CHECK
== =============== ==========================================

Reset and initialization
------------------------

``rst_n`` is released inside the block through a two-stage synchronizer, so
the internal reset ends at the second rising clock edge after ``rst_n``
rises. While the internal reset is held, ``s_axis_tready``,
``m_axis_tvalid``, ``pready`` and ``irq`` are low. An APB access whose
setup phase lies in the internal reset is decoded in the first cycle after
it, so ``pready`` rises at the third rising clock edge after ``rst_n``
rises and the access completes at the fourth. Every register returns to its
reset value: the default rule discards (rule word 0), ADDR_SEL is 0 and the
counters are zero. A packet in flight when ``rst_n`` falls is lost without
being counted. A reset cuts a packet that is leaving ``m_axis``, with no
``tlast``, and a sink that is not reset takes the next packet as the rest
of it. The red out of Alliston-IPsec behaves the same way, so al_pcl behind
it is reset with the engine.

The tables are SRAM and keep their contents through a reset, so after
every reset the classifier empties level 0 and the exact table, in that
order, before it accepts anything. STATUS.INIT is 1 from the end of the
internal reset until that pass ends, at most 1,200 cycles later. While it
is 1, ``s_axis_tready`` is low and a CMD write completes with ``pslverr``;
every other register can be accessed. Levels 1 to 6 and the rule table are
not cleared, because nothing reaches them until the host writes them.

Flow control and timing
-----------------------

The classifier takes one beat per cycle in and sends one beat per cycle
out. Packets wait in a packet FIFO of 64 beats while they are classified,
and a permitted packet is sent cut-through, from its first beat, as soon as
its verdict is known. A dropped packet is read out of the FIFO at one beat
per cycle without being sent. ``s_axis_tready`` falls only when the FIFO is
full (so a stall at ``m_axis`` reaches ``s_axis`` only through a full
FIFO), when 64 packets are waiting, and while the datapath clock wakes.
Table changes never stall ``s_axis``. A packet stops waiting when its first
beat enters the output stage, which holds the beat on ``m_axis`` and the
one behind it, so up to 65 packets that have not started on ``m_axis`` can
be inside the block. A dropped packet behind the last beat of a held packet
is read out and counted while ``m_axis`` is stalled.

The targets, each measured by ``make test``, are:

* one beat per cycle in and out for any mix of packets of 20 bytes and
  more, with ``m_axis_tready`` always high,
* the first beat of a packet with a 20-byte header leaves at most 48 cycles
  after it was accepted, on a running classifier with nothing else queued,
* a packet at a gated classifier leaves at most 8 cycles later than at a
  running one.

Power
-----

The parser, the lookup pipeline, the tables, the FIFO and the output run on
a clock that the block gates. It runs while a packet is in the block,
during initialization, while a command runs and while a command's token is
in the lookup pipeline, and for HYST more cycles after the last of these.
With HYST at 0 and no packet in the block, it runs for at most 25 cycles
after STATUS.BUSY falls. A ``s_axis_tvalid`` or a CMD write wakes it. While
it is stopped, ``s_axis_tready`` is low. With HYST at 0 the clock stops in
the cycle after the block becomes idle. The registers and counters run on
``clk`` itself. A table's SRAM is selected only in cycles in which it is
read or written.
