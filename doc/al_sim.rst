Capture replay with al_sim
==========================

``al_sim`` runs the Verilator model of ``al_top``, built with ``--assert`` and
every bound checker in ``dv/checkers``, on packet captures. It installs the
SAs of an SA file over APB, sends a red capture into red in and a black
capture into black in at the same time, and writes what the block sent on
black out, red out and the exception port, together with all 48 counters.

.. code-block:: sh

   make sim-build
   build/sim/al_sim --red-in lan.pcap --black-in wan.pcap --sa sa.txt --out-dir run/

The build goes to ``build/sim``. At least one of the two captures must be
given.

==================== ========================================================
Option               Meaning
==================== ========================================================
``--sa``             SA file, described below
``--out-dir``        folder for the results, created if missing
``--red-in``         capture fed into red in
``--black-in``       capture fed into black in
``--seed``           0 (default) drives every stream at full rate; any other
                     value gives random idle cycles on both inputs and random
                     ``tready`` low on all three outputs, each in about one
                     cycle in four
``--expect-aborts``  number of aborted black frames that are not an error
                     (default 0)
``--watchdog``       cycles without a stream transfer before a hang is
                     reported (default 200,000)
``--max-cycles``     limit on the whole run (default 50,000,000)
==================== ========================================================

SA file
-------

The SA file is plain text with one item a line. A ``#`` starts a comment.
Each ``sa`` line is installed with one INSTALL command, in file order, and a
refused install stops the run.

.. code-block:: text

   # dir index spi        key (hex)                        salt     256 esn pre df   ttl mtu  tunnel src  tunnel dst    seq
   sa  out 0    0x00001000 000102030405060708090a0b0c0d0e0f a0a1a2a3 0   0   0   copy 64  1492 192.0.2.1   198.51.100.1  1
   sa  in  0    0x00002000 101112131415161718191a1b1c1d1e1f b0b1b2b3 0   0   0   copy 64  1500 198.51.100.1 192.0.2.1    0
   route 10.1.0.0/16 0
   default 0
   ras on

===================== ================================================================
Field of ``sa``       Contents
===================== ================================================================
direction             ``out`` or ``in``
index                 SA index, 0 to 255
SPI                   decimal or ``0x`` hexadecimal
key                   16 bytes in hex for AES-128, 32 bytes for AES-256, byte 0 first
salt                  4 bytes in hex, first byte first
AES-256 flag          ``0`` or ``1``, must match the key length
ESN flag              ``0`` or ``1``
PREFRAG flag          ``0`` or ``1``
DF policy             ``copy``, ``set`` or ``clear``
TTL                   outer TTL, 0 to 255
MTU                   1,024 to 9,198 (others are refused by the block)
tunnel source         dotted IPv4 address
tunnel destination    dotted IPv4 address
starting sequence     SA_SEQ, decimal or ``0x`` hexadecimal, up to 64 bits
===================== ================================================================

Inbound SAs use only the SPI, key, salt, AES-256 and ESN flags, the MTU
range and the starting sequence, which becomes the top of the replay window.

The outbound SA index of each red packet is taken from its inner
destination address. The ``route PREFIX/LENGTH INDEX`` lines are tried in
file order and the first match wins. A packet that matches none goes to the
index of the ``default INDEX`` line, and without one the run stops with an
error. ``ras on`` sets CTRL.RAS_EN before the traffic starts (it is off
otherwise).

Captures
--------

Captures are classic pcap files with microsecond or nanosecond timestamps in
either byte order. pcapng is not read. The link type may be raw IP (101, or
12 and 14 as some systems write it), IPv4 (228) or Ethernet (1). From
Ethernet records the 14-byte header and up to two VLAN tags are stripped,
and records that are not IPv4 are skipped and counted. The Ethernet padding
of short frames stays in the stream, as it does from a real MAC, so the
engine sees a stream longer than the IPv4 total length. Packets are sent in
capture order and the capture timestamps are not used.

Run and results
---------------

The run resets the block, waits for STATUS.INIT_DONE, checks the ID
register, installs the SAs and then streams both captures. It ends when
both inputs are sent, no output has moved for 20,000 cycles, and the byte
counters of both directions balance (accepted bytes equal delivered plus
dropped bytes). Note that a datagram that never completes holds its bytes
in al_ras until the reassembly timeout, which is 8,000,000 cycles after
reset. A capture with lost fragments therefore needs a ``--watchdog``
larger than that, or it ends as a hang.

=================== ============================================================
File                Contents
=================== ============================================================
black_out.pcap      every black frame that was not aborted, LINKTYPE_RAW
red_out.pcap        every red out packet, LINKTYPE_RAW
frames.txt          one line per output frame: port, cycle, length, the abort
                    mark for black frames and ``m_red_tuser`` for red packets
exceptions.txt      one line per exception report: reason, direction, SA,
                    total length, SPI, sequence number and the snapshot in hex
counters.txt        the 48 statistics counters, number, name and value
=================== ============================================================

Timestamps in the output captures are the cycle of the last beat at
80 MHz, with nanosecond resolution.

==== ===================================================================
Exit Meaning
==== ===================================================================
0    the run ended idle and balanced
1    more aborted black frames than ``--expect-aborts``, or a stream
     protocol error (``tkeep`` not contiguous, or partial before ``tlast``)
2    bad options, SA file or capture, or an SA install that was refused
3    an assertion fired
4    a hang: the watchdog, bytes still held when the outputs went quiet,
     an APB access or SA command that never completed, or the cycle limit
==== ===================================================================

Capture flow
------------

``make sim-flow`` builds ``al_sim`` and replays every case folder in
``dv/tests/cases`` twice, once at full rate and once with random stalls
(``--seed`` from ``SEED``, default 7). A case passes only if both runs pass.
It prints one line per case and then the totals, for example
``5 passed, 0 failed``. A missing tshark or scapy fails every case. A case
named as ``sim_<case>`` in ``dv/tests/known_failures.txt`` is reported as a
known failure and counted as failed without failing the target.

The flow needs Debian's ``python3-scapy`` (which brings
``python3-cryptography``) and ``tshark``. It calls ``/usr/bin/python3``
because that is where Debian installs scapy, and ``SIM_PYTHON`` overrides
it.

Cases
~~~~~

Every file in the case folders was generated by ``dv/sim/make_cases.py``
with scapy, from seed 7. The text files say so in their first line, and the
captures cannot carry a comment. They are regenerated with
``/usr/bin/python3 dv/sim/make_cases.py``, which gives the same bytes every
time, and the flow itself regenerates nothing.

=============== ================================================================
Case            Traffic
=============== ================================================================
out_mixed       12 red packets of 28 to 1,500 bytes from an Ethernet capture,
                with padded short frames and one VLAN tag, over three SAs
                (AES-128 at MTU 1,024, AES-256 at MTU 1,492, ESN across the
                2^32 boundary with DF SET). One inner DF packet is dropped as
                OUT_DF with its report.
out_prefrag     7 red packets over pre-fragmenting SAs at MTU 1,024 and 1,200
                (ESN across 2^32), an inner first fragment whose last piece
                keeps MF, an inner header with options that is post-fragmented
                instead, and a post-fragmented 2,300-byte packet.
in_esp          17 black packets that scapy encrypted under three inbound SAs,
                ESN across 2^32, two datagrams in outer fragments (one with
                its last fragment first), a replayed copy and an unknown SPI.
duplex          both directions at once, with a 2,500-byte packet out and a
                3,000-byte datagram in three fragments in.
out_expired     an SA without ESN that starts two numbers below 2^32, so the
                third to fifth of its packets are dropped as OUT_SA_EXPIRED,
                each with a report, while a second SA keeps sending.
=============== ================================================================

Besides the captures, a case has ``sa.txt``, ``expect.txt`` and, for
inbound traffic, ``expect_red.pcap`` with the inner packets that scapy
encrypted. ``expect.txt`` holds what the traffic alone does not say:

=========================================== ==========================================
Line                                        Meaning
=========================================== ==========================================
``drop red N REASON``                       red packet N (from 1) is dropped and counted
                                            in REASON
``drop black N REASON|REASON``              black packet N is dropped, counted in one of
                                            the reasons given
``red N sa S whole|reassembled``            packet N of ``expect_red.pcap`` leaves with
                                            SA index S, from a whole black packet or a
                                            reassembled one
``counter NAME VALUE``                      the final value of one counter
=========================================== ==========================================

Checks
~~~~~~

``dv/sim/check_out.py`` checks one run against its case:

- Black out is put back together with scapy's ``defragment`` and every ESP
  packet is decrypted with scapy's own ESP code
  (``SecurityAssociation`` with AES-GCM as in RFC 4106). The inner packets
  must equal the red input in red order, trimmed to the IPv4 total length,
  and the pieces of a pre-fragmented packet must be the inner fragments that
  the specification describes. scapy also encrypts each inner packet again
  with the same sequence number and IV, and the ESP bytes must match the
  engine's exactly, padding and ICV included.
- Each outer header carries the SA's tunnel addresses and TTL, the inner TOS,
  Identification values counting from 0 per SA and sequence numbers counting
  from SA_SEQ, the IV equal to the 64-bit sequence number, the DF bit of the
  SA's policy, and post-fragments of ``(MTU - 20) & ~7`` payload bytes. An
  OUT_DF drop uses up one number.
- Red out must hold every packet of ``expect_red.pcap`` exactly once with its
  SA index, and packets that arrived whole keep their black order.
- Every counter is compared, including zeros, and both byte balances are
  checked. The exception reports must match the drops that send one, field
  by field and with the snapshot.
- tshark reads ``black_out.pcap`` with ``-o ip.check_checksum:TRUE`` and
  ``-o ip.defragment:FALSE`` and prints the IPv4 fields of every frame. A
  frame fails on a bad or unchecked header checksum, a version other than 4,
  a header other than 20 bytes, a protocol other than 50, a total length
  that differs from the captured length, or fragment fields that do not
  follow on (offsets that leave a gap, an MF fragment whose payload is not a
  multiple of 8 bytes, DF with fragment fields, a datagram without its last
  fragment). A line that does not parse, or a line count that differs from
  the frame count, fails the case too.

Results
~~~~~~~

``make sim-flow SEED=7`` was run on the current design, which took about
half a minute after the first build:

=============== ======== ===================================================
Case            Result   Notes
=============== ======== ===================================================
duplex          passed   8 black frames, 7 ESP packets decrypted, 5 red
in_esp          passed   11 red packets, 1 report (DEC_NO_SA)
out_expired     passed   4 black frames, 4 ESP packets decrypted, 3 reports
out_mixed       passed   14 black frames, 11 ESP packets decrypted, 1 report
out_prefrag     passed   13 black frames, 10 ESP packets decrypted
=============== ======== ===================================================
