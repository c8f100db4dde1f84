Alliston-IPsec interface specification
======================================

Alliston-IPsec is an inline ESP tunnel engine. Plain IPv4 packets from the
LAN (the red side) leave toward the modem (the black side) as ESP tunnel
packets under AES-GCM, fragmented to the SA's MTU where needed, and ESP
packets from the modem are checked, decrypted and leave on the red side as
the inner IPv4 packets. This page specifies everything that can be seen at
the ports and registers. The numbers and rules needed to verify the block
are given here once.

Ports
-----

All ports are on ``clk`` (80 MHz). ``rst_n`` is asynchronous and active low.

================== ===== ====== =================================================
Signal             Width Dir    Meaning
================== ===== ====== =================================================
clk                1     in     clock
rst_n              1     in     asynchronous reset, active low
s_red_tdata        64    in     red in, inner IPv4 packets from the LAN MAC
s_red_tkeep        8     in
s_red_tlast        1     in
s_red_tvalid       1     in
s_red_tready       1     out
s_red_tuser        8     in     outbound SA index, valid on every beat
m_red_tdata        64    out    red out, inner IPv4 packets to the LAN MAC
m_red_tkeep        8     out
m_red_tlast        1     out
m_red_tvalid       1     out
m_red_tready       1     in
m_red_tuser        8     out    inbound SA index that authenticated the packet
s_black_tdata      64    in     black in, outer IPv4 packets from the modem MAC
s_black_tkeep      8     in
s_black_tlast      1     in
s_black_tvalid     1     in
s_black_tready     1     out
m_black_tdata      64    out    black out, outer IPv4 packets to the modem MAC
m_black_tkeep      8     out
m_black_tlast      1     out
m_black_tvalid     1     out
m_black_tready     1     in
m_black_tuser      1     out    with tlast, the frame is aborted and the MAC discards it
m_exc_tdata        64    out    exception reports to the host
m_exc_tkeep        8     out
m_exc_tlast        1     out
m_exc_tvalid       1     out
m_exc_tready       1     in
psel               1     in     APB4 slave on clk
penable            1     in
pwrite             1     in
paddr              12    in     byte address, bits 1:0 ignored
pwdata             32    in
pstrb              4     in     ignored, every write is a whole word
prdata             32    out
pready             1     out    low while reset is held internally and in the wait state of a
                                 statistics read
pslverr            1     out
irq                1     out    level, high while any unmasked status bit is set
================== ===== ====== =================================================

Streams
~~~~~~~

Every stream port is AXI4-Stream with 64-bit data. Byte 0 of a beat is
``tdata[7:0]`` and is the first byte on the wire, so an IPv4 header starts
with its version and IHL byte in ``tdata[7:0]`` of the first beat. ``tkeep``
is contiguous from bit 0, and only the last beat of a packet may have bytes
missing. A source holds ``tvalid`` and its payload steady until ``tready``.
The streams carry IPv4 packets without a link header. Both MACs may insert
idle cycles anywhere and may hold ``tready`` low for any time. A frame at any
stream port is at most 16,383 bytes long.

The ingress length of a packet is the number of bytes accepted for it at its
input port. All byte counters count ingress lengths.

Reset and initialization
------------------------

There is one clock domain and one reset. While ``rst_n`` is low and during
the initialization that follows its release, no stream input asserts
``tready``, no stream output asserts ``tvalid`` and ``irq`` is low. The
reset is released inside the block through a two-stage synchronizer, so the
internal reset ends at the second rising clock edge after ``rst_n`` rises.
Every control register, statistic, queue and SA returns to its reset state:
all 512 SAs are invalid, every queue is empty, and counters are zero. The
engine then clears its SA memories and its reassembly page table, which
takes about 4,100 cycles, and sets ``STATUS.INIT_DONE``. From that cycle on
the stream inputs may accept beats. APB accesses work normally during
initialization, but an SA command written then completes at once with
status BUSY. A packet that was in flight when reset was asserted is lost
without being counted, because the counters are reset too.

``pready`` is low while the internal reset is asserted and in the one cycle
after it ends, so it rises at the third rising clock edge after ``rst_n``
rises. An APB access whose access phase starts earlier waits until then. From
then on accesses have the wait states given under Registers.

A reset cuts a packet that is leaving a stream output, with no ``tlast``,
and a sink that is not reset takes the next packet as the rest of it. The
stream neighbours (both MACs, al_pcl behind red out and the host's
exception sink) must therefore be reset with the engine.

Outbound path
-------------

A red packet is an IPv4 packet whose SA index is ``s_red_tuser``. Red in
never stalls the red MAC at the rated load, because packets are absorbed by
a 2 KB ingress FIFO and a descriptor queue. ``s_red_tready`` is low only
while the FIFO or the descriptor queue is full.

The rated load is a 2.5 Gb/s Ethernet line in each direction, counted on
the red side, so black in carries the ESP packets of that red traffic. A
frame of F bytes (64 to 1,518) carries an IPv4 packet of F - 18 bytes at
the port and takes F + 20 bytes of line time, with preamble and inter-frame
gap. For example, 64-byte frames bring a 46-byte packet every 21.5 cycles.

Checks and drops
~~~~~~~~~~~~~~~~

The engine checks each red packet at its start and drops it whole, consumed
to its ``tlast``, when a check fails. The first failing check in this
order gives the one counter that counts it:

=== ==================== ==========================================================
#   Counter              Condition
=== ==================== ==========================================================
1   OUT_MALFORMED        the stream ends inside the inner header, or the version is
                         not 4, IHL is below 5, the header checksum is wrong, or the
                         total length is below IHL * 4
2   OUT_OVERSIZE         total length above 9,198 bytes
3   OUT_SA_INVALID       the SA is not valid
4   OUT_SA_EXPIRED       the SA has no sequence numbers left for the packet
5   OUT_DF               the encapsulated packet does not fit the SA's MTU, would be
                         post-fragmented, and the outer DF bit (after the DF
                         policy) is set, or, with PREFRAG and a 20-byte inner
                         header, the inner DF bit is set; an exception report
                         is sent
6   OUT_LENGTH           the stream ends before the inner total length
=== ==================== ==========================================================

An expired packet also raises IRQ_STATUS.SA_EXPIRED and sends an exception
report. A stream longer than the inner
total length is normal, because the MAC keeps Ethernet padding on short
frames, and the bytes beyond the total length are discarded.

A stream that ends before its total length (check 6) is found only at its
``tlast``, after the packet has started to leave. The engine still completes
every ESP packet of that inner packet to its announced length, and sets
``m_black_tuser`` on the last beat of every black frame of it that had not
yet ended when the short end was seen. Frames that had already left form an
incomplete datagram that the far end discards. The packet counts once, under
OUT_LENGTH, and no filler ever leaves in a frame without the abort mark.

Encapsulation
~~~~~~~~~~~~~

Each accepted inner packet of length L becomes one ESP packet in an outer
IPv4 header:

=================== ========== ===================================================
Field               Bytes      Value
=================== ========== ===================================================
outer IPv4 header   20         see below
SPI                 4          the SA's SPI
sequence number     4          low 32 bits of the packet's 64-bit sequence number
IV                  8          the whole 64-bit sequence number, big-endian
inner packet        L          encrypted
padding             P          bytes 1, 2, ..., P, with P = (2 - L) mod 4, encrypted
pad length          1          P, encrypted
next header         1          4, encrypted
ICV                 16         GCM tag
=================== ========== ===================================================

The encrypted region is ``L + P + 2`` bytes, and the ESP length is
``L + P + 34``. GCM follows RFC 4106. The nonce is the SA's 4-byte salt
followed by the IV. The AAD is the SPI and the 32-bit sequence number with
ESN off (8 bytes), or the SPI, the high 32 bits and the low 32 bits of the
sequence number with ESN on (12 bytes). The key is AES-128 or AES-256 as the
SA's mode says.

The outer header has version 4 and IHL 5, the inner packet's TOS byte, total
length ``20 + ESP length``, the SA's next Identification value, flags and
offset as below, the SA's TTL, protocol 50, a correct checksum, and the SA's
tunnel source and destination addresses. The DF policy of the SA sets the
outer DF bit: COPY takes the inner DF bit, SET sets it and CLEAR clears it.

Sequence numbers and Identification values are taken per ESP packet. The
first ESP packet after an install carries the sequence number written in
SA_SEQ and Identification 0, and each later ESP packet of that SA takes the
next value of each (Identification wraps at 2^16). The numbers are taken
when the SA is fetched, after checks 1 and 2. A packet dropped as OUT_DF
uses up one sequence number and one Identification value, and one dropped
as OUT_LENGTH uses up those of all its ESP packets, while one dropped as
OUT_SA_INVALID or OUT_SA_EXPIRED takes none. With ESN off an SA can
send sequence numbers up to 2^32 - 1, and with ESN on up to 2^64 - 1. A
packet that would need a number beyond that is dropped as OUT_SA_EXPIRED,
and so is every later packet until the SA is installed again.

Fragmentation
~~~~~~~~~~~~~

Each SA has an MTU from 1,024 to 9,198 bytes. Fragmentation happens either
on the outer packet after encryption (post-fragmentation, SA_MODE.PREFRAG
clear) or on the inner packet before it (pre-fragmentation, PREFRAG set).

Post-fragmentation. An outer packet of total length T that is larger than
the MTU M leaves as fragments with ``F = (M - 20) & ~7`` payload bytes each,
the last one carrying the rest. Each fragment has a copy of the outer header
with its own total length, MF set on all but the last fragment, the fragment
offset in 8-byte units, DF clear and a new checksum. All fragments of a
packet have the same Identification. For example, a 1,500-byte inner packet
has P = 2 and an ESP length of 1,536, so T = 1,556. At M = 1,492 it leaves
as fragments of 1,492 bytes (offset 0, MF set) and 84 bytes (offset 184).

Pre-fragmentation. An inner packet with a 20-byte header that does not fit
the MTU once encapsulated is split into inner fragments with
``(M - 76) & ~7`` payload bytes each. Every fragment has a copy of the inner
header with its own total length, MF, offset and checksum, and becomes its
own ESP packet with its own sequence number and Identification. An inner
packet that is already a fragment keeps its offset base, and its last piece
keeps the original MF bit. Such a packet with inner DF set is dropped as
OUT_DF. An inner packet with options that needs fragmentation is
post-fragmented instead and counted in OUT_OPTIONS_POST, and the outer DF
rule of post-fragmentation applies to it. The fragment offset of a piece is
kept to 13 bits, so it wraps past 8,191 units as the IPv4 field does.

Outbound ordering
~~~~~~~~~~~~~~~~~

Black frames leave in the order of their red packets, and the fragments of
one packet leave in offset order. Two packets of one SA always get
consecutive sequence numbers in their red order, even back to back.

Inbound path
------------

Outer checks
~~~~~~~~~~~~

Each black packet is checked on its outer header. A failing packet is
dropped whole, consumed to its ``tlast``, and counted once under the first
failing check:

=== ==================== ==========================================================
#   Counter              Condition
=== ==================== ==========================================================
1   RAS_MALFORMED        the stream ends inside the header, or the version is not
                         4, IHL is below 5, the checksum is wrong, or the total
                         length is below IHL * 4 or above 9,472
2   RAS_NOT_ESP          the protocol is not 50; an exception report is sent
3   RAS_FRAG_OFF         the packet is a fragment (MF set or offset not zero)
                         and CTRL.RAS_EN is clear
=== ==================== ==========================================================

Bytes beyond the total length are discarded. A stream that ends before its
total length is passed on marked short and is dropped by the ESP checks
below. Fragments with CTRL.RAS_EN set are reassembled, and the reassembled
datagram is then handled as an unfragmented packet whose ingress length is
the sum of its accepted fragments.

ESP checks
~~~~~~~~~~

The ESP packet starts after the outer header (IHL * 4 bytes) and its length
is the total length less IHL * 4. The engine looks the SPI up among the
valid inbound SAs, checks the sequence number against the SA's replay
window, decrypts, and then makes the checks below. A packet is delivered
only if all of them pass. A failing packet is counted once, under the first
entry of this table that applies, whatever the order in which the hardware
found them:

=== ======================= =======================================================
#   Counter                 Condition
=== ======================= =======================================================
1   DEC_SHORT               the black stream ended before its total length
2   DEC_LENGTH              the ESP length is below 36 or above 9,452 bytes, or
                            the ESP length less 32 is not a multiple of 4
3   DEC_NO_SA               no valid inbound SA has the SPI; an exception report is
                            sent
4   DEC_REPLAY              the sequence number is at or below the window's top
                            less 256, or within the window and already received
5   DEC_ICV                 the ICV differs from the computed tag
6   DEC_PAD                 the pad length is larger than the encrypted region
                            less 2, or the padding bytes are not 1, 2, 3 and so on
7   DEC_DUMMY               the next header is 59, a dummy packet
8   DEC_NEXT_HEADER         the next header is neither 4 nor 59
9   DEC_INNER               the inner header is not version 4 with IHL 5 or more
                            and a correct checksum, the inner total length is
                            below IHL * 4, or it differs from the encrypted
                            region less the pad length less 2
10  DEC_STALE               the SA was deleted or installed again after the
                            packet's lookup
11  DEC_REPLAY_COMMIT       the final replay check at acceptance fails
=== ======================= =======================================================

A delivered packet leaves on red out as the inner packet alone, with
``m_red_tuser`` set to the SA index. Note that DEC_REPLAY and
DEC_REPLAY_COMMIT describe one rule applied twice. A packet whose sequence
number is made stale by another packet of the same SA while both are in
flight is counted under either of the two, depending on their timing, and a
testbench must accept both. With ESN on, the inferred high word depends on
the top that the pre-check saw. A packet in flight while another packet of
the same SA moves the top by more than the window can therefore be counted
under DEC_ICV instead of one of the two, or the other way round.

Anti-replay
~~~~~~~~~~~

Each inbound SA has a 256-bit window below its top, the highest sequence
number accepted so far. An install sets the top to SA_SEQ and marks it as
received, so with SA_SEQ = 0 the first acceptable number is 1. A packet is
accepted only if its sequence number is above the top, or is above the top
less 256 and not yet received. While the top is below 256, every number from
0 up to the top is within the window. The check is made once before decryption and
made again, together with the update, when the packet has passed every other
check. The window moves only for packets that pass the ICV check, and no
sequence number is ever accepted twice. With ESN on, the high 32 bits of the
sequence number are inferred from the top as in RFC 4303, Appendix A, and
are confirmed by the ICV. A number whose inferred high word would fall below
0 or above 2^32 - 1 fails the replay check.

Reassembly
~~~~~~~~~~

With CTRL.RAS_EN set, outer fragments are reassembled before the ESP
checks. Up to 64 datagrams can be open at once, keyed on source,
destination, protocol and Identification, each with up to 16 fragments and
at most 9,472 bytes. Payloads are held in 512 pages of 256 bytes. The rules
seen at the ports are these:

- An exact duplicate of a stored fragment, one with the same offset and
  length whatever its MF bit, is dropped (RAS_DUPLICATE). This check is
  made before the poisoning rules below, except in a datagram that is
  already poisoned.
- Any other overlap poisons the datagram: its pages are freed at once and
  later fragments of it are dropped (RAS_POISONED) until it times out. The
  overlapping fragment counts in RAS_OVERLAP.
- A fragment without payload is stored as an empty extent at its offset.
  An empty extent overlaps a fragment that has bytes on both sides of that
  offset.
- A 17th fragment (RAS_TOO_MANY) or a fragment that ends past 9,472 bytes
  (RAS_TOO_LARGE) poisons the datagram in the same way.
- The ingress length of a datagram, the sum over its stored fragments, is
  at most 16,383 bytes. Only bytes beyond the fragments' total lengths can
  take it further. A fragment that would do so is dropped (RAS_TOO_LARGE)
  and the datagram can no longer complete. The next fragment of it poisons
  it and counts in RAS_TOO_LARGE, and without one it times out. Note that a
  fragment of it that arrives while the dropped fragment is still being
  received is dropped the same way without poisoning the datagram.
- Once the last fragment (MF clear) has fixed the end, a fragment past it, an
  MF fragment that reaches it, or a second last fragment with another end
  poisons the datagram (RAS_END). A last fragment that arrives after a
  stored fragment ending beyond it does the same.
- A fragment that breaks more than one of these rules counts in the first
  of RAS_TOO_LARGE, RAS_END, RAS_OVERLAP and RAS_TOO_MANY.
- A datagram is complete when its bytes received equal the length fixed by
  its last fragment. From then on a fragment with the same key starts a new
  datagram, so it can never change one that is waiting to leave, and a
  complete datagram never times out.
- A datagram that is older than RAS_TIMEOUT ticks of RAS_PRESCALE cycles is
  dropped and its fragments count in RAS_TIMEOUT. Its age counts the ticks
  since its first fragment was looked up, which is four cycles after the
  last beat of that fragment's header when no other fragment is in
  progress, so it becomes too old between RAS_TIMEOUT and RAS_TIMEOUT + 1
  ticks after the lookup. A datagram with n stored fragments is then
  dropped, and all n are counted, at most 74 + n cycles after the tick that
  made it too old (90 cycles with 16 fragments). Only fragments in progress
  and other datagrams being dropped or leaving can delay it further. A
  RAS_PRESCALE of 0 counts as 1, and a RAS_TIMEOUT of 0 drops a datagram
  within one tick of its first fragment.
- When a datagram is poisoned, evicted or timed out, each fragment it had
  stored counts once in RAS_POISONED, RAS_EVICTED or RAS_TIMEOUT, and its
  ingress bytes go to RAS_DROP_BYTES. A poisoned datagram that later times
  out counts nothing more.
- A fragment whose stream ends before its total length is stored with its
  declared extent. The reassembled datagram then leaves marked short and
  is dropped as DEC_SHORT.
- When a fragment needs pages and completed datagrams still hold pages, black
  in is stalled until they have left. Only when no completed datagram holds
  pages and pages are still short is the oldest open datagram that holds
  pages evicted (RAS_EVICTED), and if none can be evicted the fragment is
  dropped (RAS_NO_ROOM).
- Datagrams are aged in the order in which their first fragment arrived. A
  fragment of a new datagram that finds all 64 contexts taken evicts the
  oldest open or poisoned datagram. An evicted open datagram counts its
  stored fragments in RAS_EVICTED, and an evicted poisoned one counts
  nothing more. The datagram whose fragment is being stored is never the
  one evicted.
- A fragment occupies the pages of the 256-byte slots of the datagram that
  its bytes fall in, so datagram byte *o* is in slot *o* / 256.
- Reassembled datagrams leave with a new 20-byte header (MF clear, offset 0,
  new total length and checksum). They are merged with unfragmented packets
  by a byte-fair round-robin, but a ready datagram is overtaken by at most
  128 unfragmented packets. At that limit it leaves next and the borrowed
  bytes are carried in the round-robin's deficit, so one SA is never
  reordered by more than its replay window.

Once the traffic stops, every page is back on the free list within
RAS_TIMEOUT + 1 ticks and the drop times given above.

Inbound ordering
~~~~~~~~~~~~~~~~

Unfragmented packets leave red out in their black order. Reassembled
datagrams leave in completion order and are merged with unfragmented packets
by a byte-fair round-robin.

Registers
---------

Registers are 32 bits at word addresses. Bits outside a register's fields
read as zero and writes to them are ignored. Unlisted addresses read as zero and
respond with ``pslverr``. Writes to read-only registers are ignored without
error. Registers are read and written in the access phase of the transfer.

A read of a statistics address (0x400 to 0x57C) has exactly one wait state:
``pready`` is low in the first cycle of the access phase and high in the
second, where ``prdata`` and ``pslverr`` are valid. Every other access,
read or write, listed or not, has no wait state. A statistics read returns
the counter as it was at the end of the wait state. A statistics read whose
access phase starts while ``pready`` is still low after reset has its wait
state in the first cycle after ``pready`` would have risen, so it waits one
cycle longer than any other access.

The address is decoded in the setup phase. ``pready`` and ``pslverr`` are
flops loaded at the end of the cycle before, and ``prdata`` comes from
registers picked by flops, so no APB output depends on an APB input in the
same cycle. A shadow or SA_CMD write is still judged on SA_CMD_STATUS.BUSY
in the cycle that completes it, and STATUS, IRQ_STATUS, SA_CMD_STATUS and
PWR_EN are read in that cycle.

=========== ================ ==== ===========================================================
Address     Name             Type Contents
=========== ================ ==== ===========================================================
0x000       ID               RO   0x414C0100
0x004       CTRL             RW   bit 0 RAS_EN, reassembly on (reset 0)
0x008       STATUS           RO   bit 0 INIT_DONE, bit 1 CMD_BUSY
0x00C       IRQ_STATUS       W1C  bit 0 CMD_DONE, bit 1 EXC_QUEUED, bit 2 EXC_LOST,
                                  bit 3 SA_EXPIRED
0x010       IRQ_MASK         RW   same bits, 1 enables the source onto ``irq`` (reset 0)
0x014       RAS_TIMEOUT      RW   bits 15:0, reassembly timeout in ticks (reset 1,000)
0x018       RAS_PRESCALE     RW   bits 15:0, clock cycles per tick (reset 8,000)
0x040-0x05C SA_KEY0-SA_KEY7  RW   key bytes 4n to 4n+3, byte 4n in bits 31:24; AES-128 uses
                                  SA_KEY0 to SA_KEY3
0x060       SA_SALT          RW   salt, first byte in bits 31:24
0x064       SA_SPI           RW   SPI
0x068       SA_TUN_SRC       RW   outer source address
0x06C       SA_TUN_DST       RW   outer destination address
0x070       SA_MODE          RW   SA mode word, see below
0x074       SA_SEQ_LO        RW   starting sequence number, low word
0x078       SA_SEQ_HI        RW   starting sequence number, high word
0x07C       SA_CMD           WO   bits 1:0 operation, bit 8 direction (1 inbound),
                                  bits 23:16 SA index; a write starts the command, and
                                  a read returns 0 without ``pslverr``
0x080       SA_CMD_STATUS    RO   bit 0 BUSY, bit 1 DONE, bits 6:4 status code
0x0A0       PWR_FORCE        RW   bits 7:0 keep a clock domain running, bit 8 keep every
                                  AES lane running (reset 0)
0x0A4       PWR_EN           RO   bits 7:0 clock domains running now, bits 15:8 AES lanes
                                  running in the cycle before the access phase
0x0A8       PWR_LANE_HYST    RW   bits 7:0, idle cycles a lane keeps running (reset 2)
0x0B0-0x0CC PWR_HYST0-7      RW   bits 15:0, idle cycles clock domain n keeps running
                                  (reset 32)
0x400-0x57C statistics       RO   48 counters of 64 bits, counter n at 0x400 + 8n (low
                                  word) and 0x404 + 8n (high word)
=========== ================ ==== ===========================================================

All shadow registers (0x040 to 0x078) reset to zero.

Power control
~~~~~~~~~~~~~

The engine stops the clock of every part that has nothing to do. The clock
domains, numbered as the bits of PWR_FORCE and PWR_EN and the index of
PWR_HYST, are 0 the outbound encapsulator, 1 the outbound crypto path, 2
the outer fragmenter, 3 the SA store, 4 the inbound crypto path, 5
reassembly, 6 the decapsulator and 7 the statistics. A domain runs while it
has work, while something is offered to it, and for PWR_HYST cycles after
that. A packet at ``s_red_tvalid`` or ``s_black_tvalid`` starts every
domain of its direction at once. Each of the eight AES lanes runs while it
holds a block and for PWR_LANE_HYST cycles after.

Power control is invisible at the ports except in timing. ``s_red_tready``
never waits for a wake. The first byte of a packet that arrives while every
domain is stopped leaves at most 24 cycles later than it would from a running
engine, in each direction. Setting a PWR_FORCE bit keeps its domain running and changes
nothing else. The values of PWR_HYST and PWR_LANE_HYST change only power,
never what leaves the engine, and 0 is a legal value in every one of them.
Statistics read through APB are exact whatever the domains are doing. Addresses are also
given in ``sw/al_regs.h``.

SA mode word
~~~~~~~~~~~~

===== ========= ===================================================================
Bits  Field     Meaning
===== ========= ===================================================================
0     AES256    1 for AES-256, 0 for AES-128; changed only by an install
1     ESN       extended sequence numbers; changed only by an install
2     PREFRAG   1 fragments the inner packet before encryption, 0 the outer after it
4:3   DF        0 COPY, 1 SET, 2 CLEAR; 3 is refused
15:8  TTL       outer TTL
29:16 MTU       1,024 to 9,198, others are refused
===== ========= ===================================================================

The inbound direction uses AES256 and ESN only. MTU must still be in range.

SA commands
~~~~~~~~~~~

The host writes the shadow registers and then SA_CMD. The command takes the
shadow values of that cycle, and SA_CMD_STATUS.BUSY is set until it
completes, at which point DONE and the status code are set and
IRQ_STATUS.CMD_DONE is raised. DONE and the code stay until the next
command starts, which clears DONE. MODE ignores the AES256 and ESN bits of
SA_MODE and keeps the SA's own. A write to SA_CMD or to a shadow register
while BUSY is set is ignored and answered with ``pslverr``.

========= ====== ===============================================================
Operation Code   Effect
========= ====== ===============================================================
INSTALL   1      writes the whole SA, computes H, sets the SA valid and resets its
                 state (outbound: sequence from SA_SEQ and Identification 0;
                 inbound: top from SA_SEQ and an empty window); always a new key,
                 and a rekey when the SA was valid
MODE      2      rewrites MTU, DF, PREFRAG and TTL of a valid SA and keeps its
                 key, sequence numbers, Identification and replay window
DELETE    3      makes the SA invalid and, inbound, removes its SPI
========= ====== ===============================================================

======= ============ ==================================================================
Code    Status       Meaning
======= ============ ==================================================================
0       OK           done
1       BUSY         the engine was still initializing; nothing changed
2       DUP_SPI      inbound install with an SPI that another valid SA has; nothing
                     changed
3       TABLE_FULL   inbound install whose SPI has both its buckets (of 256, four
                     ways each) full of other SAs; nothing changed, and the host
                     picks another SPI
4       NOT_VALID    MODE or DELETE on an SA that is not valid; nothing changed
5       BAD_ARG      MTU outside 1,024 to 9,198, DF policy 3 or operation 0; nothing
                     changed
======= ============ ==================================================================

When more than one status applies, the command gets the first of BUSY,
BAD_ARG, NOT_VALID, DUP_SPI and TABLE_FULL. DELETE does not look at the
shadow registers. A refused command changes nothing, so a rekey that is
refused leaves the old SA running. An inbound install may reuse the SPI that the same SA had.

Commands against traffic
~~~~~~~~~~~~~~~~~~~~~~~~

Commands are applied between two packets of the SA. Every packet sees the SA
wholly before or wholly after a command:

- Outbound, a packet whose SA was fetched before an install is sent under the
  old key and sequence numbers, and the first packet fetched after it starts
  at SA_SEQ under the new key. Packets already in the crypto lanes finish
  with the key they started with.
- A MODE command changes the MTU, DF policy, fragmentation and TTL of
  packets fetched after it, and the sequence numbers continue without a gap
  or a repeat.
- Outbound packets fetched after a DELETE are dropped as OUT_SA_INVALID.
- Inbound, a packet that was looked up before an install or a delete of its
  SA is dropped as DEC_STALE when it reaches acceptance, even if it passed
  its ICV check, so an old-key packet never moves the new SA's window.

Two inbound packets of one SA in flight together are accepted in their
black order. The final check of each sees the window as left by the ones
before it.

Statistics
~~~~~~~~~~

Each counter is 64 bits and counts up from zero after reset. Reading the low
word latches the high word of the same counter, and the next read of any high
word returns the latched value, so software reads the low word first.
Counters never wrap in practice and are cleared only by reset. A low-word
read returns the value at that cycle, including any increment of the
same cycle's events that has already been added, and the latched high word
belongs to the same value.

== ======================== ================================================
n  Counter                  Counts
== ======================== ================================================
0  OUT_RX_PKTS              red packets accepted
1  OUT_RX_BYTES             their ingress bytes
2  OUT_TX_PKTS              red packets sent complete on black out
3  OUT_TX_BYTES             their ingress bytes
4  OUT_TX_FRAMES            black frames sent, not counting aborted ones
5  OUT_DROP_BYTES           ingress bytes of red packets counted in 6 to 11
6  OUT_MALFORMED            see the outbound checks
7  OUT_OVERSIZE
8  OUT_SA_INVALID
9  OUT_SA_EXPIRED
10 OUT_DF
11 OUT_LENGTH
12 OUT_OPTIONS_POST         packets of PREFRAG SAs post-fragmented because of
                            inner options
13 reserved                 reads as zero without error, also 14 and 15
16 IN_RX_PKTS               black packets accepted
17 IN_RX_BYTES              their ingress bytes
18 IN_TX_PKTS               inner packets accepted for red out
19 IN_TX_BYTES              ingress bytes of the delivered packets
20 RAS_DROP_BYTES           ingress bytes of packets counted in 22 to 33
21 DEC_DROP_BYTES           ingress bytes of packets counted in 34 to 44
22 RAS_MALFORMED            see the outer checks
23 RAS_NOT_ESP
24 RAS_FRAG_OFF
25 RAS_DUPLICATE            reassembly drop reasons
26 RAS_OVERLAP
27 RAS_TOO_MANY
28 RAS_TOO_LARGE
29 RAS_END
30 RAS_EVICTED
31 RAS_TIMEOUT
32 RAS_NO_ROOM
33 RAS_POISONED
34 DEC_SHORT                see the ESP checks
35 DEC_LENGTH
36 DEC_NO_SA
37 DEC_REPLAY
38 DEC_ICV
39 DEC_PAD
40 DEC_NEXT_HEADER
41 DEC_DUMMY
42 DEC_INNER
43 DEC_STALE
44 DEC_REPLAY_COMMIT
45 EXC_REPORTS              exception reports queued
46 EXC_LOST                 exception reports dropped because the queue or the
                            unit's staging was full
47 RAS_REASSEMBLED          datagrams reassembled
== ======================== ================================================

In each direction, once the engine is idle, the accepted bytes equal the
delivered bytes plus the dropped bytes: OUT_RX_BYTES = OUT_TX_BYTES +
OUT_DROP_BYTES, and IN_RX_BYTES = IN_TX_BYTES + RAS_DROP_BYTES +
DEC_DROP_BYTES. While reassembly is off the packet counters balance in the
same way.

Exception reports
-----------------

A report is a packet on the exception port. Reports are queued in a 4 KB
FIFO, and a report that does not fit is dropped whole and counted in
EXC_LOST, so the exception port never stalls traffic. The queue takes one
64-bit beat per cycle and holds two reports of each unit while they wait to
enter it, so a burst of more than two reports from one unit within a few
cycles of each other also loses the later ones, counted in EXC_LOST. Each queued report
raises IRQ_STATUS.EXC_QUEUED, and each lost one IRQ_STATUS.EXC_LOST.

==== ===============================================================================
Beat Contents
==== ===============================================================================
0    bits 7:0 reason (the counter number), bit 8 direction (1 inbound), bits 23:16
     SA index (0 if unknown), bits 47:32 the packet's IPv4 total length field, bits
     55:48 the number of snapshot bytes that follow (0 to 64)
1    bits 31:0 SPI (0 if none)
2    the 64-bit sequence number (0 if none)
3-10 the first bytes of the packet as received, in stream order, up to 64 and
     never beyond its total length or its last received byte; ``tkeep`` of the
     last beat marks only these bytes
==== ===============================================================================

Reports of one unit leave in the order of their packets. Reports of
different units are queued in the order in which they complete, which is
free between units. Reports are sent for OUT_DF, OUT_SA_EXPIRED, RAS_NOT_ESP
and DEC_NO_SA. For outbound reports the snapshot is the inner packet, and
for inbound reports the outer packet. Outbound reports carry the SA's SPI
and sequence 0. A DEC_NO_SA report carries SA 0, the SPI and the 32-bit
sequence number from the packet, and a RAS_NOT_ESP report carries zeros in
all three. A packet that is counted under another reason sends no report, so
a short stream with an unknown SPI counts as DEC_SHORT without a report.

Interrupt
---------

``irq`` is high while ``IRQ_STATUS & IRQ_MASK`` is not zero. A status bit is
set by its event and cleared by writing 1 to it. An event in the same cycle
as the clearing write leaves the bit set.
