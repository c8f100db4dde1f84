al_kex units
============

al_kex is built from five units around one operand RAM. The APB unit
(al_kex_apb) holds the registers on the free-running clock and drives the
clock enable of the engine domain. The sequencer (al_kex_seq) runs one
fixed program per command and issues one datapath operation at a time to
the Montgomery multiplier (al_kex_mont) or to the arithmetic unit
(al_kex_arith). Those three and the RAM (al_kex_ram) run on the gated
engine clock. The constants in ``rtl/include/al_kex_defs.vh`` name every
code, field and slot used below.

::

            +-------------+ start, code  +-------------+ op, mod, slots +-------------+
   APB <--->| al_kex_apb  |------------->| al_kex_seq  |--------------->| al_kex_mont |
   irq <----| clk         |<-- done, err-| eng_clk     |--------+       +-------------+
            +-------------+              +-------------+        |         |   |
              | eng_en      | window            | bit reads,    v         |   |
              v             |                   | clears   +-------------+|   |
         al_clk_gate        |                   |          | al_kex_arith||   |
              | eng_clk     v                   v          +-------------+|   |
              +-------> OR of requests ---> al_kex_ram  <-----------------+---+
                                           two copies, 128 x 64

Clocks and reset
----------------

``clk`` runs always. ``eng_clk`` comes from al_clk_gate, enabled by
``apb_eng_en``, a flop of al_kex_apb that resets to 1 so that the RAM clear
after reset runs. When ``apb_eng_en`` is 1 in cycle t, ``eng_clk`` has a
rising edge at the end of cycle t. Every flop of both domains takes the
synchronized reset ``kex_rst_n`` from al_rst_sync. A signal from a flop of
one domain into the other needs no synchronizer, because both clocks come
from one root. A pulse from al_kex_apb to the engine domain must be high in
a cycle where ``apb_eng_en`` is 1, and a pulse from the engine domain lasts
one ``clk`` cycle, because the engine clock runs while the pulse is high.

Operand RAM
-----------

al_kex_ram holds 32 slots of four 64-bit words, address ``{slot, word}``
(7 bits), word 0 least significant. It keeps two copies so that two words
can be read in one cycle: read port A reads copy A and read port B reads
copy B, and every write goes to both copies. Each copy is two 32-bit halves
on two-port macros behind al_ram_2p, so a write can carry one half alone.
Read data appears in the cycle after the read and holds until the next read
on that port. A read and a write of the same address in one cycle return
undefined data, so no unit issues one.

Every user drives its own request signals and holds all of them at zero when
it does not access the RAM. The top ORs them, and a bound assertion checks
that no two users drive the same port in one cycle.

================== ===== ============================================
Signal (per user)  Width Meaning
================== ===== ============================================
<u>_ram_ren_a      1     read on port A
<u>_ram_raddr_a    7     read address on port A
<u>_ram_ren_b      1     read on port B (al_kex_mont, al_kex_arith)
<u>_ram_raddr_b    7     read address on port B
<u>_ram_wen        2     write enable, bit 0 bits 31:0, bit 1 bits 63:32
<u>_ram_waddr      7     write address
<u>_ram_wdata      64    write data
ram_rdata_a        64    read data of port A, to every user
ram_rdata_b        64    read data of port B
================== ===== ============================================

The users are ``apb`` (window accesses while idle), ``seq`` (clears and
scalar-bit reads), ``mont`` and ``arith``. Only one of them accesses the RAM
at a time, by construction: al_kex_apb only while the engine is idle, and
the sequencer issues one operation at a time and does its own accesses only
while no operation runs.

al_kex_apb loads ``ram_rdata_a`` into a register of its own in every cycle,
with nothing in front of it, and a window read takes its word from that
register one cycle after the read data appears. The macro output therefore
has a whole cycle to reach the register, and ``prdata`` starts at flops.

APB unit to sequencer
---------------------

================== ===== ===== ==================================================
Signal             Width From  Meaning
================== ===== ===== ==================================================
apb_cmd_start      1     apb   one-cycle pulse, starts the command in apb_cmd_code
apb_cmd_code       4     apb   command code, held while the command runs
seq_init_done      1     seq   level, 1 once the RAM clear after reset is over
seq_done           1     seq   one-cycle pulse at the end of a command
seq_err            4     seq   error code, valid with seq_done
================== ===== ===== ==================================================

al_kex_apb sets BUSY in the cycle after the CTRL write, pulses
``apb_cmd_start`` in that same cycle and clears BUSY in the cycle after
``seq_done``. It drives ``apb_eng_en`` high while STATUS.INIT or BUSY is
set, while a start or a window access is in progress, and for HYST cycles
after the last of these.

Sequencer to datapath
---------------------

The sequencer issues one operation with a one-cycle ``seq_dp_start`` and
holds every field until the unit that runs it answers with its done pulse.
The next operation may start in the cycle after the done pulse.

================== ===== ===== ==================================================
Signal             Width From  Meaning
================== ===== ===== ==================================================
seq_dp_start       1     seq   one-cycle pulse, starts an operation
seq_dp_op          4     seq   operation, KEX_OP_*
seq_dp_mod         2     seq   modulus, KEX_MOD_*
seq_dp_slot_a      5     seq   first source slot
seq_dp_slot_b      5     seq   second source slot
seq_dp_slot_d      5     seq   destination slot
seq_dp_const       5     seq   constant index of LDC, KEX_C_*
seq_dp_mask        1     seq   mask bit of SWAP and SEL
mont_done          1     mont  one-cycle pulse, the multiply is written
arith_done         1     arith one-cycle pulse, the operation is written
arith_flag_ge      1     arith CMP result, slot a >= m, held until the next CMP
arith_flag_zero    1     arith CMP result, slot a == 0, held until the next CMP
================== ===== ===== ==================================================

=========== ====== ==========================================================
Operation   Unit   Result
=========== ====== ==========================================================
MUL         mont   d = a·b·2^-256 mod m, for a, b < m
ADD         arith  d = (a + b) mod m, for a, b < m
SUB         arith  d = (a - b) mod m, for a, b < m
RED         arith  d = a - m if a >= m, else a, for any a
CMP         arith  flags only: ge = (a >= m), zero = (a == 0)
SWAP        arith  if mask, slots a and b exchange; both are always written
SEL         arith  d = b if mask, else a
COPY        arith  d = a
CLR         arith  d = 0
LDC         arith  d = the constant seq_dp_const
MSK         arith  d = a with bit 255 cleared
=========== ====== ==========================================================

Every operation reads the same words of its sources and writes the same
words of its destination in the same cycles whatever the data and the mask,
so the RAM addresses of a command depend only on its program. A MUL takes
at most 64 cycles from start to done and every other operation at most 10.

Constant table
--------------

al_kex_modulus gives word ``mod_word`` of modulus ``mod_sel`` and its
-m^-1 mod 2^64. al_kex_const gives word ``const_word`` of constant
``const_sel``. Both are combinational tables.

============= ===================================================
Constant      Value
============= ===================================================
C_ONE         1
P25519_R2     2^512 mod p25519
P25519_ONE    2^256 mod p25519
P25519_A24    121665 · 2^256 mod p25519
P25519_EXP    p25519 - 2
P256_R2       2^512 mod p256
P256_ONE      2^256 mod p256
P256_B        b · 2^256 mod p256
P256_B3       3b · 2^256 mod p256
P256_GX       Gx · 2^256 mod p256
P256_GY       Gy · 2^256 mod p256
P256_EXP      p256 - 2
N256_R2       2^512 mod n
N256_ONE      2^256 mod n
N256_EXP      n - 2
============= ===================================================

Port lists
----------

Every unit has ``clk`` and ``rst_n`` first. al_kex_apb runs on ``clk``, the
others on ``eng_clk``, connected to their ``clk`` port. Widths are those of
the tables above.

al_kex_apb
  psel, penable, pwrite, paddr, pwdata, pstrb, prdata, pready, pslverr,
  irq, apb_eng_en, apb_cmd_start, apb_cmd_code, seq_init_done, seq_done,
  seq_err, apb_ram_ren_a, apb_ram_raddr_a, apb_ram_wen, apb_ram_waddr,
  apb_ram_wdata, ram_rdata_a

al_kex_seq
  apb_cmd_start, apb_cmd_code, seq_init_done, seq_done, seq_err,
  seq_dp_start, seq_dp_op, seq_dp_mod, seq_dp_slot_a, seq_dp_slot_b,
  seq_dp_slot_d, seq_dp_const, seq_dp_mask, mont_done, arith_done,
  arith_flag_ge, arith_flag_zero, seq_ram_ren_a, seq_ram_raddr_a,
  seq_ram_wen, seq_ram_waddr, seq_ram_wdata, ram_rdata_a

al_kex_mont
  seq_dp_start, seq_dp_op, seq_dp_mod, seq_dp_slot_a, seq_dp_slot_b,
  seq_dp_slot_d, mont_done, mont_ram_ren_a, mont_ram_raddr_a,
  mont_ram_ren_b, mont_ram_raddr_b, mont_ram_wen, mont_ram_waddr,
  mont_ram_wdata, ram_rdata_a, ram_rdata_b

al_kex_arith
  seq_dp_start, seq_dp_op, seq_dp_mod, seq_dp_slot_a, seq_dp_slot_b,
  seq_dp_slot_d, seq_dp_const, seq_dp_mask, arith_done, arith_flag_ge,
  arith_flag_zero, arith_ram_ren_a, arith_ram_raddr_a, arith_ram_ren_b,
  arith_ram_raddr_b, arith_ram_wen, arith_ram_waddr, arith_ram_wdata,
  ram_rdata_a, ram_rdata_b

al_kex_ram (``clk`` only, no reset)
  ram_ren_a, ram_raddr_a, ram_ren_b, ram_raddr_b, ram_wen, ram_waddr,
  ram_wdata, ram_rdata_a, ram_rdata_b

al_kex_modulus (combinational)
  mod_sel (2), mod_word (2), mod_data (64), mod_minv (64)

al_kex_const (combinational)
  const_sel (5), const_word (2), const_data (64)

Sequencer and programs
----------------------

al_kex_seq runs one program per command from al_kex_prog, a case ROM of 286
words (``PROG_WORDS``) with one instruction per word. The program counter is
``seq_pc_q``. An instruction executes as soon as no datapath operation is
outstanding, which includes the done cycle of the previous operation, so a
datapath operation occupies its unit's latency plus one cycle. The
sequencer's own instructions take one cycle each, except BITS. Nothing in
the ROM or in the sequencer looks at operand data, apart from three places.
The scalar bits become ``seq_dp_mask``, CHECK records an error code, and EXIT
ends the command early when a check has failed. The instruction sequence,
every address and the cycle count therefore follow from the command alone.

Instruction format
~~~~~~~~~~~~~~~~~~

An instruction is 22 bits. The encoding and the program layout are in
``rtl/include/al_kex_isa.vh``.

====== ===== ======================================================================
Field  Bits  Meaning
====== ===== ======================================================================
op     21:17 operation, a KEX_OP code with bit 4 clear, or a sequencer operation
mode   16:15 modulus of an arithmetic operation, or the mode of the operation
d      14:10 destination slot
a      9:5   first source slot, the constant index of LDC, or the operand of the
             sequencer operations below
b      4:0   second source slot
====== ===== ======================================================================

LOOP and CALL carry their 9-bit target in the a and b fields together. The
fields go to ``seq_dp_*`` unchanged, with ``seq_dp_const`` taken from a, and
they return to zero after the done pulse, so nothing of one operation or
command shows while the next one is not running.

=========== ====== ===========================================================
Operation   Cycles Action
=========== ====== ===========================================================
BITS        3 or 4 reads the scalar word of the bit counter on port A and takes
                   its bit into ``bit_a``, the old ``bit_a`` into ``prev_a``,
                   and with mode TWO the same bit of slot b into ``bit_b``
COUNT       1      sets the bit counter to SCALAR_W - 1 - a and clears the bits
LOOP        1      if the counter is not zero, decrements it and jumps
SKIP        1      skips the next instruction if the exponent bit of the counter
                   is clear, for the modulus in mode
CHECK       1      if the mode condition holds on the flags of the last CMP,
                   records error code a and sets ``flag``
EXIT        1      ends the command and clears every slot if an error is recorded
END         1      ends the command and clears every slot except RES0 (a bit 0)
                   and RES1 (a bit 1)
CALL, RET   1      two-entry return stack
=========== ====== ===========================================================

The mode field selects the mask of SWAP and SEL (LADDER is ``bit_a`` XOR
``prev_a``, BIT_A, BIT_B, FLAG), the condition of CHECK (RANGE is ge or zero,
GE, ZERO, NONZERO) and the kind of BITS (ONE, CLAMP, TWO). CHECK keeps the
smaller of the recorded and the new error code, so the order of the checks
does not matter for the reported code.

Loops and scalar bits
~~~~~~~~~~~~~~~~~~~~~

Every loop runs on one bit counter, from the value COUNT gives down to 0,
with LOOP at the end of the body. The parameter ``SCALAR_W`` (256) sets the
start values, so a formal run can use a short scalar with the same programs.
BITS reads address ``{slot, counter[7:6]}`` and takes bit ``counter[5:0]`` of
the word in the next cycle. With mode CLAMP it forces bit SCALAR_W - 2 to 1
and bits 0 to 2 and SCALAR_W - 1 to 0, which is the X25519 clamp.

The ladders swap with mask LADDER at the top of each step, as RFC 7748
section 5 does with ``swap ^= k_t``. COUNT clears both bits, so the first
step swaps on the top bit alone, and the final swap after the loop uses
BIT_A, the last bit. The inversions compute z^(m-2) by square and multiply,
where SKIP jumps over the multiply when the exponent bit is clear. The
exponent is the EXP constant of the modulus, read from al_kex_const, so it is
the same for every operand.

Commands, checks and clearing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A command starts at the entry of its code in the cycle after
``apb_cmd_start``. Its input checks come first, each a CMP and a CHECK, then
EXIT. Checks that can only be made at the end (ZERO_RESULT, SIG_RETRY,
SIG_INVALID) record their code and set ``flag``, and the program then copies
zero over the result slots with SEL on mask FLAG. END therefore spares the
same slots whatever the outcome, and the clear has the same writes too.

The clear writes zero to rows 0 to 127 of the RAM, one row per cycle, with
the write enables of the spared slots held low. ``seq_done`` follows in the
next cycle with ``seq_err``. After reset the same pass runs over every row
before ``seq_init_done`` rises, which takes 128 cycles.

Slots
~~~~~

Host slots 0 to 6 keep their meaning. Slots 7 to 31 are scratch and are
named per program.

===== =============== ======================================================
Slot  X25519          P-256 programs
===== =============== ======================================================
7     XU, u           R0X, ladder point R0 and accumulator of verify
8     X2              R0Y
9     Z2              R0Z
10    X3              R1X, ladder point R1 and the table entry of verify
11    Z3              R1Y
12    A               R1Z
13    B               T0, temporaries of the point formulas
14    C               T1
15    D               T2
16    AA              T3
17    BB              T4
18    E               T5
19    A24             T6, and INV, the inversion result outside the formulas
20    XINV, z2^(p-2)  CURVE_B, b in Montgomery form
21    XONE, 1         QX, the peer point in Montgomery form
22                    QY
23                    ZERO, verify table
24                    ONE
25                    GX
26                    GY
27                    SX, G + Q
28                    SY
29                    SZ
30                    SCALAR, scalar of the ladder, u1 in verify
31                    SCALAR2, u2 in verify
===== =============== ======================================================

X25519 and P256_KEYGEN use 18 slots, ECDSA_SIGN 20, P256_ECDH 21 and
ECDSA_VERIFY 30 (every scratch slot and the five host slots it reads).

Programs
~~~~~~~~

Field values stay in Montgomery form (times 2^256 mod m) inside the loops.
They enter by MUL with the R2 constant and leave by MUL with C_ONE. For the
mod-n values we multiply one plain and one Montgomery operand, which gives a
plain product. For example, in ECDSA_SIGN the product of r and dR is r·d, and
in ECDSA_VERIFY the product of e and s^-1·R is u1, a plain integer whose bits
BITS can read.

X25519
  MSK and RED bring u below p, and MUL with R2 puts it in Montgomery form.
  The ladder runs over bits 254 to 0 with 2 SWAP, 8 ADD or SUB and 10 MUL
  per step, with z2 = E·(AA + a24·E). After the final swap z2 is inverted
  (254 squarings, 252 multiplies), x2·z2^-1 leaves Montgomery form into
  RES0, and CMP tests the result for zero.

P256_KEYGEN
  Checks d against n, copies it to SCALAR and calls PLADDER with G, then
  PAFFINE, and copies x and y to RES0 and RES1.

P256_ECDH
  Checks d and calls PCHECK before EXIT, then runs PLADDER and PAFFINE on
  Q and copies x to RES0.

ECDSA_SIGN
  Checks d and k, runs PLADDER and PAFFINE on k·G and reduces x1 modulo n
  into RES0. Then s = k^-1·(e + r·d) with e reduced by RED, k^-1·R from
  NINV and the final MUL giving s plain in RES1. CMP and CHECK test r and s
  for zero.

ECDSA_VERIFY
  Calls PCHECK, checks r and s, then computes w = s^-1·R with NINV and
  u1, u2 as above. It builds the table (ZERO, ONE, GX, GY, QX, QY and
  G + Q by one PADD) and starts R0 at (0:1:0). Each of the 256 steps runs
  BITS on u1 and u2, PDBL, nine SEL that assemble the entry in R1, PADD and
  three COPY back to R0. PAFFINE, RED and SUB against r then give zero
  exactly for a valid signature. At infinity Z = 0 gives x = 0, which never
  equals r.

=========== ===================================================================
Subroutine  Work
=========== ===================================================================
PADD        R1 = R0 + R1, algorithm 4 of Renes, Costello and Batina, "Complete
            addition formulas for prime order elliptic curves", 14 MUL, 29
            ADD or SUB
PDBL        R0 = 2·R0, algorithm 6 of the same paper, 13 MUL, 21 ADD or SUB
PLADDER     R0 = SCALAR·(R1X, R1Y, 1) by a ladder over 256 bits from R0 =
            (0:1:0), 3 SWAP, PADD and PDBL per step
PAFFINE     R0Z^(p-2) (255 squarings, 127 multiplies), then plain x and y
NINV        INV = T1^(n-2) (255 squarings, 168 multiplies)
PCHECK      Qx, Qy below p, then y^2 + 3x = x^3 + b in Montgomery form
=========== ===================================================================

The P-256 formulas write their results in place. PDBL takes all products of
its inputs first, and PADD keeps X3 and Y3 in T5 and T6 until the inputs of
R1 are no longer read.

Operation counts and cycles
~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============== ========== ====== ========== ======= ========
Command         Operations MUL    ADD or SUB Other   Cycles
=============== ========== ====== ========== ======= ========
X25519          5,624      3,059  2,040      525     201,119
P256_KEYGEN     20,882     7,298  12,800     784     560,741
P256_ECDH       20,898     7,303  12,805     790     561,131
ECDSA_SIGN      21,318     7,725  12,801     792     585,240
ECDSA_VERIFY    23,682     7,743  12,835     3,104   599,990
=============== ========== ====== ========== ======= ========

The cycle counts are those of the Timing table of the interface
specification. They rest on the latencies of al_kex_mont and al_kex_arith
from start to done, which are 55 cycles for MUL, 10 for ADD, SUB, RED and
SWAP, 6 for CMP, SEL, COPY and MSK and 4 for CLR and LDC. A command
adds one cycle for the start, 128 for the clear and one for ``seq_done``.
With the upper bounds of 64 cycles for MUL and 10 for the rest, X25519
takes 228,712 cycles and ECDSA_VERIFY 682,097.
