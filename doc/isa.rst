Instruction set
===============

Every thread of a warp runs the same program. An instruction is one 64-bit word,
stored little-endian at an 8-byte aligned address. It names an opcode, a guard
predicate, a destination and up to three 32-bit register sources, and carries a
3-bit next-use hint for the destination and for each source.

Encoding
--------

=========  ==========================================================
Bits       Field
=========  ==========================================================
7:0        opcode
10:8       guard predicate index (7 is always true)
11         guard negate
19:12      d field: destination register, predicate destination and
           compare code, or the data register of a store
27:20      a field: source register a
35:28      b field: source register b
43:36      c field: source register c
43:28      imm16 of the immediate forms, in place of b and c
46:44      next-use hint of the d field
49:47      next-use hint of a
52:50      next-use hint of b
55:53      next-use hint of c
63:56      reserved
=========  ==========================================================

Every field that an opcode does not use must be zero, and so must the hint of
every operand it does not use. A word with a nonzero reserved field, a nonzero
unused field or hint, or an opcode missing from the table below is an illegal
encoding. Because most of the word must be zero, a random word is illegal with
high probability.

The formats name the fields an opcode uses.

======  ===================================================================
Format  Fields
======  ===================================================================
R3      d, a, b, c
R2      d, a, b
R1      d, a
RI      d, a, imm16 (sign-extended)
DI      d, imm16
P2      d[14:12] destination predicate (0 to 6), d[17:15] compare code,
        d[19:18] zero, a, b. The d hint must be zero.
P1I     as P2 with imm16 in place of b
B       d[15:12] convergence barrier (0 to 15), d[19:16] zero. The d hint
        must be zero.
======  ===================================================================

The guard field is used by every opcode.

Opcodes
-------

======  =======  =====  ========================================  ===================================
Opcode  Name     Port   Format                                    Result per lane
======  =======  =====  ========================================  ===================================
0x00    NOP      ctrl   none                                      none
0x01    BSSY     ctrl   B                                         set a convergence barrier
0x02    BRA      ctrl   imm16                                     relative branch of the guarded lanes
0x03    BRX      ctrl   a                                         indirect branch to byte address a
0x04    BSYNC    ctrl   B                                         wait at a convergence barrier
0x05    BAR      ctrl   none                                      CTA barrier
0x06    EXIT     ctrl   none                                      the guarded lanes exit
0x07    YIELD    ctrl   none                                      switch to another group
0x10    IADD     alu    R2                                        a + b
0x11    ISUB     alu    R2                                        a - b
0x12    AND      alu    R2                                        a & b
0x13    OR       alu    R2                                        a | b
0x14    XOR      alu    R2                                        a ^ b
0x15    SHL      alu    R2                                        a << (b & 31)
0x16    SHR      alu    R2                                        logical a >> (b & 31)
0x17    SRA      alu    R2                                        arithmetic a >> (b & 31)
0x18    IMIN     alu    R2                                        signed minimum
0x19    IMAX     alu    R2                                        signed maximum
0x1a    MOV      alu    R1                                        a
0x1b    SEL      alu    d, a, b, c[38:36] predicate, c[43:39]     P ? a : b
                        zero, c hint zero
0x1c    ISETP    alu    P2                                        integer compare to predicate
0x1d    IABS     alu    R1                                        absolute value (0x80000000 stays)
0x1e    MOVHI    alu    DI                                        imm16 << 16
0x1f    S2R      alu    d, a[22:20] selector, a[27:23] zero,      selector 0: lane index (0 to 31),
                        a hint zero                               1: global warp number (0 to 47),
                                                                  2 to 7: illegal encoding
0x20    IADDI    alu    RI                                        a + imm
0x22    ANDI     alu    RI                                        a & imm
0x23    ORI      alu    RI                                        a | imm
0x24    XORI     alu    RI                                        a ^ imm
0x25    SHLI     alu    RI                                        a << (imm & 31)
0x26    SHRI     alu    RI                                        logical a >> (imm & 31)
0x27    SRAI     alu    RI                                        arithmetic a >> (imm & 31)
0x28    IMINI    alu    RI                                        signed minimum
0x29    IMAXI    alu    RI                                        signed maximum
0x2a    MOVI     alu    DI                                        sign-extended imm16
0x2c    ISETPI   alu    P1I                                       integer compare with imm16
0x30    IMUL     fma    R2                                        low 32 bits of a * b
0x31    IMAD     fma    R3                                        low 32 bits of a * b + c
0x32    IMULHI   fma    R2                                        high 32 bits of the signed product
0x33    FADD     fma    R2                                        a + b
0x34    FMUL     fma    R2                                        a * b
0x35    FFMA     fma    R3                                        a * b + c with one rounding
0x36    FSETP    fma    P2                                        float compare to predicate
0x37    F2I      fma    R1                                        float to signed integer
0x38    I2F      fma    R1                                        signed integer to float
0x39    IMULI    fma    RI                                        low 32 bits of a * imm
0x40    RCP      sfu    R1                                        1 / a
0x41    SQRT     sfu    R1                                        square root of a
0x42    SIN      sfu    R1                                        sine of a (radians)
0x43    COS      sfu    R1                                        cosine of a (radians)
0x44    EX2      sfu    R1                                        2 to the power a
0x45    LG2      sfu    R1                                        base-2 logarithm of a
0x50    VADD8    media  R2                                        four wrapping 8-bit sums
0x51    VSUB8    media  R2                                        four wrapping 8-bit differences
0x52    VADD16   media  R2                                        two wrapping 16-bit sums
0x53    VSUB16   media  R2                                        two wrapping 16-bit differences
0x54    VADDS16  media  R2                                        two signed saturating 16-bit sums
0x55    VSUBS16  media  R2                                        two signed saturating 16-bit differences
0x56    VABSD8   media  R2                                        four unsigned 8-bit absolute differences
0x57    VMIN8    media  R2                                        four unsigned 8-bit minima
0x58    VMAX8    media  R2                                        four unsigned 8-bit maxima
0x59    VAVG8    media  R2                                        four unsigned 8-bit averages, (x + y + 1) >> 1
0x5a    VMUL16   media  R2                                        two 16-bit products, low 16 bits each
0x60    LD       lsu    RI                                        32-bit load from a + imm
0x61    ST       lsu    d data register, a, imm16. The d hint is  32-bit store of d to a + imm
                        the data register's hint.
======  =======  =====  ========================================  ===================================

Branch targets are PC + 8 + imm16 * 8, where PC is the address
of the instruction itself. A register source is read as a 32-bit value. ST reads
its d field as a register source and writes no register.

Compare codes
~~~~~~~~~~~~~

====  ======  ======================================
Code  Name    Meaning
====  ======  ======================================
0     EQ      a == b
1     NE      a != b
2     LT      a < b, signed or float
3     LE      a <= b
4     GT      a > b
5     GE      a >= b
6     LTU     a < b, unsigned (ISETP and ISETPI only)
7     GEU     a >= b, unsigned (ISETP and ISETPI only)
====  ======  ======================================

FSETP with code 6 or 7 is illegal. A float compare with a NaN operand is false,
except NE, which is true.

Arithmetic
~~~~~~~~~~

Integer arithmetic wraps modulo 2^32. Float arithmetic is IEEE 754 single
precision with round to nearest even. Subnormal inputs and results are kept,
and every NaN result is returned as 0x7FC00000. FFMA rounds once. F2I rounds
toward zero and saturates to the signed 32-bit range, and a NaN gives 0. I2F
rounds to nearest even.

RCP and SQRT are correctly rounded. SIN, COS, EX2 and LG2 are within 2 units in
the last place of the exact result. The block does not compute any of these
results, so the exact bits are those of the attached execution unit. The
testbench's units and the reference model share one implementation.

Predicates and lane masks
-------------------------

Each lane has predicates P0 to P6, which are false after launch, and P7, which
always reads true. ISETP, ISETPI and FSETP write the predicate named in
d[14:12], and destination 7 is illegal. The lane mask of an instruction is the
warp's active mask and its guard, which is the guard predicate, inverted when
the negate bit is set. An instruction whose lane mask is empty still issues,
reaches its port and writes nothing.

Registers hold unspecified values until they are first written after launch.

Next-use hints
--------------

A hint is the distance, in instructions executed by the warp, to the next read
of a value. The d hint describes the value written and each source hint the
source register. A hint of 0 means the value is never read again, 1 to 6 give
the distance, and 7 means farther or unknown. Hints steer the register-file
cache only. The architectural result never depends on them, so 7 is always a
correct hint.

Control flow
------------

Every thread of a warp has its own PC and a state, which is running,
runnable, waiting at a convergence barrier, or exited. The live threads are
those that have not exited. A warp runs one group of threads at a time, given
by a PC and the mask of the threads that execute at it. The group's mask is the
warp's active mask, and it is never empty except during a switch. At launch the
threads of the launch mask form the running group at the start PC and the
other threads are exited.

Each warp has 16 convergence barriers, B0 to B15. A barrier is a mask of
participating threads, and an empty mask is an unset barrier. A launch clears
all 16.

The lane mask of a control instruction is the active mask and its guard, as
for every instruction. In the rules below, the group continues at an address
when the running group keeps its mask and fetches from there. A thread that is
parked keeps its PC and becomes runnable.

BSSY Bb
   Sets Bb to the lane mask and the lanes that wait at Bb, and continues at
   PC + 8. Lanes that wait at Bb therefore stay in it.

BSYNC Bb
   The lanes of the lane mask that are in Bb arrive at Bb, and the other lanes
   of the group pass. If every live lane of Bb is now waiting at Bb or
   arriving, Bb is released. The released lanes, which are the lanes waiting
   at Bb and the arriving lanes and therefore exactly the live lanes of Bb,
   continue at PC + 8 with the passing lanes as one running group, and Bb is
   cleared. Otherwise the arriving lanes wait at Bb, with PC + 8 as the
   address at which each resumes, and the passing lanes continue at PC + 8.
   If no lane passes, the warp switches.

BRA T
   The taken lanes are the lane mask. If every lane of the group is taken, the
   group continues at T. If none is taken, it continues at PC + 8. Otherwise the
   taken lanes continue at T as the running group, and the other lanes of the
   group are parked at PC + 8.

BRX a
   With an empty lane mask the group continues at PC + 8. Otherwise each lane
   of the lane mask takes the byte address in its register a as its target.
   Let T be the target of the lowest lane of the lane mask. The lanes of the
   lane mask whose target equals T on all 32 bits continue at T as the running
   group. The other lanes of the lane mask are parked at their own targets, and
   the lanes of the group outside the lane mask are parked at PC + 8. Each
   unique target therefore runs as a group of its own, and the BRX is not
   executed again.

EXIT
   The lanes of the lane mask exit, and the other lanes of the group continue
   at PC + 8. Every barrier at which some lane waits, and whose live lanes are
   now all waiting at it, is then released. Its waiting lanes become runnable
   at their resume addresses and the barrier is cleared. If no lane of the
   group remains, the warp switches.

YIELD
   With an empty lane mask YIELD continues at PC + 8. Otherwise it parks the
   whole group at PC + 8 and switches.

BAR
   The lane mask must equal the warp's live lanes, or the warp traps with
   barrier partial mask. A BAR reached by a group that does not hold every
   live lane therefore traps. The warp waits until every warp of its CTA has
   arrived at the barrier or ended, then continues at PC + 8.

NOP
   Continues at PC + 8.

A target is not checked by the branch that makes it. A group whose PC lies
outside the code window or is misaligned traps when its first instruction is
fetched, with that PC in the record.

Group selection
~~~~~~~~~~~~~~~

A switch parks nothing by itself. It selects the next group from the runnable
threads. Each warp keeps a lane pointer, which is lane 0 after launch.

1. The candidates are the runnable lanes. When the switch was made by YIELD
   or by the quantum, the lanes of the group that has just parked itself are
   left out, unless no other lane is runnable.
2. The leader is the first candidate at or after the lane pointer, counting
   upward and wrapping from lane 31 to lane 0.
3. The new running group is every runnable lane whose PC equals the leader's
   PC on all 32 bits. Threads parked at one PC therefore merge.
4. The lane pointer moves to the lane after the leader, and the backward-branch
   count of the warp is cleared.

If no lane is runnable and none waits, the warp has ended. If no lane is
runnable and some wait, the warp traps with convergence deadlock. Its record
names the instruction that made the switch, with that instruction's lane mask.
The trap is precise, so that BSYNC or EXIT has no effect. Two BSYNCs on one
barrier at different addresses are not an error. Lanes released by a BSYNC
continue after that BSYNC, whichever BSYNC they waited at.

A taken backward branch is a BRA or BRX whose running group continues at a
target not above the PC of the branch itself. Each warp latches YIELD_QUANTUM
at its launch (a value of 0 acts as 1), so a later write of the register does
not change a running warp. After each taken backward branch, the count of the
warp is incremented unless it already equals the quantum. If the count now
equals the quantum and some live lane outside the running group is runnable,
the running group is parked at the target and the warp switches. The group
that parks itself is the running group after the branch, so the lanes that a
partial branch parked at PC + 8 are candidates of that switch.

A runnable lane that is not in a group that has just parked itself is in the
group selected by one of the next 32 switches of its warp, because the pointer
moves past every leader. A group that loops takes at most YIELD_QUANTUM
backward branches while another lane of its warp is runnable. A spin loop in
some lanes that waits for a store of other lanes of the same warp therefore
completes.

Memory
------

LD and ST move 32-bit words. Each lane's address is its a register plus the
sign-extended imm16. An address that is not 4-byte aligned, or that lies outside
the memory the warp may use, returns a poisoned result from the load-store unit.
Within a warp, memory operations take effect in program order. Across warps the order is free, except
that a store issued before a BAR is complete before any warp leaves that
barrier.

Traps
-----

A warp traps on the causes below. The trap is precise. Every instruction older
than the faulting one completes and retires, and neither the faulting
instruction nor any younger one has an effect on registers, predicates, memory
or barriers, except that a younger control instruction that completed before
the fault was seen keeps its effect. An EXIT that did so has counted its warp
as ended at its CTA barrier. When several instructions of a warp fault, the
oldest in program order names the trap, whatever the order in which the faults
were seen. The error record {warp, CTA, PC, cause, lane mask} is queued once
every older instruction has completed. A trapped warp never runs again.

=====  ======================  ==============================================
Code   Cause                   Raised when
=====  ======================  ==============================================
1      illegal encoding        the word breaks an encoding rule
2      register range          a register operand is not below the warp's
                               register count
3      PC window               the PC lies outside [CODE_BASE, CODE_LIMIT)
4      misaligned PC           PC[2:0] is not zero
5      fetch error             the instruction fetch returned an error
6      reserved                never raised
7      reserved                never raised
8      reserved                never raised
9      barrier partial mask    BAR with a lane mask other than the live lanes
10     barrier timeout         the first warp of its CTA at the barrier has
                               waited longer than BAR_TIMEOUT cycles
11     poisoned result         an execution unit returned a poisoned result
12     watchdog                the warp issued nothing for WATCHDOG cycles
13     launch error            a launch failed its checks (no warp runs)
14     convergence deadlock    a switch found no runnable lane while some
                               lanes wait at convergence barriers
=====  ======================  ==============================================

A fault found by fetch or decode is taken when its instruction would issue. The
record of a PC window, misaligned PC or fetch error names the faulting PC. A PC
that is both outside the window and misaligned traps with PC window. The lane
mask of a record is the faulting instruction's lane mask. For a fault found by
fetch or decode, whose guard field cannot be trusted, it is the active mask. A
watchdog record carries the active mask.

The watchdog counts the cycles in which a resident warp issues nothing while it
is not waiting at a barrier and has not ended. It squashes every instruction of
the warp in flight, and its record names the next instruction the warp would
have issued. While a control instruction of the warp has issued and not
completed, that is the address after the control instruction. A squashed store that was presented at the load-store port before
the watchdog record, and not after a poisoned access of its warp, still writes
memory. A barrier timeout traps every warp waiting at that barrier, each record
naming its BAR.
