al_kex interface specification
==============================

al_kex is the key-exchange engine that sits beside Alliston-IPsec and does
the public-key work of an IKE rekey for the host: X25519, P-256 key
generation and Diffie-Hellman, and ECDSA P-256 signing and verification.
It is a block of its own with one clock, one reset, an APB4 slave and an
interrupt. The host writes every operand into the engine's operand RAM
through a window in the register space, starts a command, waits for the
interrupt or polls STATUS, and reads the result back through the same
window. This page specifies everything that can be seen at the ports and
registers.

Ports
-----

All ports are on ``clk`` (80 MHz). ``rst_n`` is asynchronous and active low.

========== ===== ==== ==============================================================
Signal     Width Dir  Meaning
========== ===== ==== ==============================================================
clk        1     in   clock
rst_n      1     in   asynchronous reset, active low
psel       1     in   APB4 slave on ``clk``
penable    1     in
pwrite     1     in
paddr      12    in   byte address, bits 1:0 ignored
pwdata     32    in
pstrb      4     in   ignored, every write is a whole word
prdata     32    out
pready     1     out  low while the block is held in reset and in wait states
pslverr    1     out  valid with ``pready`` in the access phase
irq        1     out  level, high while IRQ_STATUS and IRQ_ENABLE share a set bit
========== ===== ==== ==============================================================

Reset and initialization
------------------------

``rst_n`` is released inside the block through a two-stage synchronizer, so
the internal reset ends at the second rising clock edge after ``rst_n``
rises. While the internal reset is held, ``pready`` is low and no transfer
completes. The address of a transfer is decoded in its setup phase, so a
transfer whose setup phase lies in the internal reset has one wait state in
the first cycle after the reset ends and then the wait states of its kind.
Every register returns to its reset value, and every field without a stated
reset value resets to zero.

The operand RAM keeps its contents through a reset, so after every reset
the engine clears the whole RAM before it accepts a command. STATUS.INIT
reads 1 from the end of the internal reset until the clear has finished,
which takes the number of cycles given under Timing. Registers can be read
and written during initialization, but a command start or an operand-window
access then completes with ``pslverr`` and has no effect.

A reset in the middle of a command abandons the command. No result of it
can be read afterwards, because the initialization that follows clears the
RAM.

Numbers
-------

Every operand and result is a 256-bit unsigned integer, written and read as
eight 32-bit words with the least significant word first (word 0 holds bits
31:0). The host converts the byte strings of each standard:

* X25519 scalars and u-coordinates are the little-endian integers of their
  32-byte strings (RFC 7748, section 5), and the result is encoded back the
  same way.
* P-256 coordinates, private keys, nonces and the signature values r and s
  are the big-endian integers of their 32-byte strings.
* The ECDSA message representative e is the integer of the leftmost 256 bits
  of the hash, as in FIPS 186-5. The engine reduces it modulo n itself.

Commands
--------

A command is started by writing its code to CTRL while STATUS.INIT and
STATUS.BUSY are both 0. The inputs must be in their slots before the start.
The engine then runs the command to its end without any further access.

==== ================ ====================================== ====================== ===============================
Code Command          Inputs (slot)                          Results (slot)         Errors, smallest code reported
==== ================ ====================================== ====================== ===============================
1    X25519           k (KEY), u (PX)                        u of k·u (RES0)        ZERO_RESULT
2    P256_KEYGEN      d (KEY)                                x (RES0), y (RES1)     KEY_RANGE
3    P256_ECDH        d (KEY), Qx (PX), Qy (PY)              x of d·Q (RES0)        KEY_RANGE, POINT_INVALID
4    ECDSA_SIGN       d (KEY), k (NONCE), e (HASH)           r (RES0), s (RES1)     KEY_RANGE, NONCE_RANGE,
                                                                                    SIG_RETRY
5    ECDSA_VERIFY     Qx (PX), Qy (PY), e (HASH), r (RES0),  none, the error code   POINT_INVALID, SIG_RANGE,
                      s (RES1)                                                      SIG_INVALID
6    CLEAR            none                                   none                   none
==== ================ ====================================== ====================== ===============================

Code 0 and codes 7 to 15 are unknown: a write of one completes with
``pslverr`` and changes nothing. Bits 31:4 of a CTRL write are ignored.

X25519
  The function of RFC 7748, section 5. The engine clamps k (bits 0, 1, 2
  and 255 cleared, bit 254 set), masks bit 255 of u and accepts a u that is
  not below p = 2^255 - 19, reducing it modulo p. The result is below p. An
  all-zero result, which low-order input points give, ends the command with
  ZERO_RESULT.

P256_KEYGEN
  The public key d·G of the private key d, with G the base point of P-256,
  as affine coordinates below p. d must be in [1, n-1], where n is the
  order of G, or the command ends with KEY_RANGE.

P256_ECDH
  The affine x-coordinate of d·Q. d must be in [1, n-1] (KEY_RANGE), and
  Qx and Qy must both be below p and satisfy y^2 = x^3 - 3x + b modulo p
  (POINT_INVALID).

ECDSA_SIGN
  The signature of FIPS 186-5 with the nonce k given by the host: with
  (x1, y1) = k·G, r = x1 mod n and s = k^-1 (e + r·d) mod n, where e is
  first reduced modulo n. d and k must be in [1, n-1] (KEY_RANGE,
  NONCE_RANGE). If r or s comes out as 0 the command ends with SIG_RETRY,
  and the host signs again with a new nonce.

ECDSA_VERIFY
  The verification of FIPS 186-5. Q must be a valid point as for P256_ECDH
  (POINT_INVALID), and r and s must be in [1, n-1] (SIG_RANGE). With w =
  s^-1 mod n, u1 = e·w mod n, u2 = r·w mod n and R = u1·G + u2·Q, the
  signature is valid if R is not the point at infinity and its affine x
  reduced modulo n equals r. A valid signature ends with error code NONE,
  an invalid one with SIG_INVALID.

CLEAR
  Clears every slot.

Error codes
-----------

==== ============== =================================================================
Code Name           Meaning
==== ============== =================================================================
0    NONE           the command succeeded, or a signature is valid
1    KEY_RANGE      d = 0 or d >= n
2    NONCE_RANGE    k = 0 or k >= n
3    POINT_INVALID  a coordinate of Q is >= p, or Q is not on the curve
4    ZERO_RESULT    the X25519 result is zero
5    SIG_RETRY      the signature came out with r = 0 or s = 0
6    SIG_RANGE      r or s of a signature to verify is 0 or >= n
7    SIG_INVALID    the signature does not verify
==== ============== =================================================================

When more than one check fails, the smallest code is reported.

Slots after a command
~~~~~~~~~~~~~~~~~~~~~

At the end of every command the engine clears every slot that does not hold
a result of that command, so the inputs, the private key and the nonce
never survive a command. A command that ends with any error code other than
NONE clears every slot, result slots included, and ECDSA_VERIFY and CLEAR
always clear every slot. The result slots of a successful command keep
their values until the next command or reset.

Registers
---------

Registers are 32 bits at word addresses. Bits outside a register's fields
read as zero and writes to them are ignored. Unlisted addresses read as zero
and respond with ``pslverr`` without a wait state. Writes to read-only
registers are ignored without error. Every register except the operand
window can be read and written at any time, also during initialization and
while a command runs. A CTRL write or a window access is refused when INIT
or BUSY is 1 in the first cycle of its access phase. One that is set up
during INIT waits a cycle for this check, as given under Wait states.

=========== ============ ==== ===============================================================
Address     Name         Type Contents
=========== ============ ==== ===============================================================
0x000       ID           RO   0x414B0100
0x004       CTRL         RW   bits 3:0 CMD; a write starts the command, a read returns the code
                              of the last command started (0 after reset)
0x008       STATUS       RO   bit 0 INIT, bit 1 BUSY, bit 2 DONE, bit 3 CLK_ON,
                              bits 11:8 ERR
0x00C       IRQ_STATUS   W1C  bit 0 DONE
0x010       IRQ_ENABLE   RW   bit 0 DONE (reset 0)
0x014       CMD_COUNT    RO   commands completed since reset, wrapping at 2^32
0x018       CYCLES       RO   cycles with BUSY set of the current or last command
0x01C       HYST         RW   bits 7:0, cycles the engine clock keeps running once idle
                              (reset 8)
0x100-0x1DF window       RW   host slot s, word w at 0x100 + 32·s + 4·w
=========== ============ ==== ===============================================================

STATUS
  INIT is 1 during initialization. BUSY is 1 from the cycle after the CTRL
  write that starts a command to the last cycle of the command. DONE is
  set when a command ends and cleared by the next start. ERR holds the
  error code of the last command that ended and is cleared by the next
  start. CLK_ON shows whether the engine clock runs, as explained under
  Power.

IRQ_STATUS
  DONE is set in the cycle BUSY falls, for every command whatever its error
  code. Writing 1 clears it. A write whose access phase is the last cycle
  with BUSY at 1 leaves DONE set, and one whose access phase is the cycle
  after it clears DONE. ``irq`` is high while IRQ_STATUS.DONE and
  IRQ_ENABLE.DONE are both 1.

CMD_COUNT and CYCLES
  CMD_COUNT counts up by one when a command ends. CYCLES is cleared at a
  start and counts every cycle in which BUSY is 1, so after a command it
  holds the exact length of that command.

Operand window
~~~~~~~~~~~~~~

======= ====== ===================================================
Slot    Name   Readable
======= ====== ===================================================
0       KEY    reads as zero
1       NONCE  reads as zero
2       PX     yes
3       PY     yes
4       HASH   yes
5       RES0   yes
6       RES1   yes
======= ====== ===================================================

KEY and NONCE hold secrets, so their words can be written but always read
as zero. While STATUS.INIT or STATUS.BUSY is 1 a window access completes
with ``pslverr`` and has no effect, and a read returns zero. Slot 7 (0x1E0
to 0x1FF) is not part of the window.

Wait states
~~~~~~~~~~~

Every access is decoded in its setup phase, and ``pready``, ``pslverr`` and
the selects of ``prdata`` are flops, so no APB output depends on an APB
input in the same cycle. A window read lands the RAM word in a register at
the end of the cycle after the RAM read and returns it in the next cycle.

================================================ ===========
Access                                           Wait states
================================================ ===========
register access, CTRL included                   0
window write                                     0
window read                                      2
refused for its address, an unknown code or BUSY 0
================================================ ===========

Two cases add one wait state. A window access whose setup phase finds the
engine clock stopped (STATUS.CLK_ON would read 0 in that cycle) spends it
starting the clock. A CTRL write of a known code or a window access that is
set up while INIT is 1 spends it on the INIT check, and it is refused if
INIT is still 1 in that cycle or taken with the wait states above if INIT
fell at its start. The clock runs throughout initialization, so no access
gets both. For example, a window read set up in the last cycle of
initialization has three wait states and returns the word.

Power
-----

The operand RAM and the arithmetic units run on a gated clock. STATUS.CLK_ON
is 1 in the cycles in which it runs. It runs in every cycle of
initialization and in the first cycle after STATUS.INIT falls, in every
cycle with BUSY set, and in the cycle of a window access in which the RAM is
read or written, and for a read also in the cycle after it. A window access
that finds the clock stopped in its setup phase spends its first
access-phase cycle starting it, with CLK_ON still 0. After the last of these cycles
the clock runs for HYST more cycles, counted with the HYST value of the
cycle before, and then stops. With HYST at 0 it stops in the cycle after the
last activity. A start written while the clock is stopped starts it, and a
command takes the same number of cycles whether the clock was running or
stopped at its start.

Timing
------

A command takes a fixed number of cycles that depends only on its code and
never on its operands. A command whose input checks fail ends earlier, after
a number of cycles that also depends only on the command. SIG_RETRY,
SIG_INVALID and ZERO_RESULT are found at the end, so those commands take the
full count. The figures below are the values of CYCLES, measured by
``make -f dv/kex/kex.mk kex-test`` (test ``timing``).

================ ================= ========================================
Command          Cycles            Cycles when an input check fails
================ ================= ========================================
X25519           201,119           no input check
P256_KEYGEN      560,741           139
P256_ECDH        561,131           532
ECDSA_SIGN       585,240           147
ECDSA_VERIFY     599,990           540
CLEAR            131               no input check
================ ================= ========================================

Initialization after reset takes 128 cycles from the end of the internal
reset to the fall of STATUS.INIT.

The plan's budgets are at most 240,000 cycles (3 ms at 80 MHz) for X25519
and at most 800,000 cycles (10 ms) for each P-256 command.
