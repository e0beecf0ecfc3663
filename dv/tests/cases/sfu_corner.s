# One warp loads from its window and then from outside it, and then issues an SFU instruction that
# waits for an ALU result, and another that does not. A warp of the other partition streams SFU
# instructions beside it. The pair is launched again and again, one pair at a time, and the
# poisoned result is timed against the first launch of the program, so that the fault is seen in
# the cycle the trapping warp's SFU instruction issues, or in the cycle it is picked. At full rate
# such a pick is aimed at only where the other scheduler picked the SFU in the same cycle. At half
# rate the shared credit then goes to the other partition. The entry points differ only in the
# number of leading instructions, which shifts the trapping warp against the stream.
.config stall=0 serial=1 fetch_min=8 fetch_max=8 lsu_min=100 lsu_max=100 aim=0x60 expect_sfu_corner=1 expect_sfu_corner_half=1

.macro PAIR entry
.launch warp=0 cta=\@0 barrier=0 cta_warps=1 entry=\entry regs=16 reg_base=0
.launch warp=24 cta=\@1 barrier=1 cta_warps=1 entry=stream regs=16 reg_base=0 join=1
.launch warp=24 cta=\@2 barrier=1 cta_warps=1 entry=\entry regs=16 reg_base=0
.launch warp=0 cta=\@3 barrier=0 cta_warps=1 entry=stream regs=16 reg_base=0 join=1
.endm

.macro PAIRS entry
PAIR \entry
PAIR \entry
PAIR \entry
PAIR \entry
PAIR \entry
.endm

.org 0x1000
lead5:
    MOVI r12, 5
lead4:
    MOVI r12, 4
lead3:
    MOVI r12, 3
lead2:
    MOVI r12, 2
lead1:
    MOVI r12, 1
lead0:
    S2R r1, laneid
    I2F r5, r1
    S2R r2, warpid
    SHLI r2, r2, 16
    LI r8, 0x10000000
    IADD r8, r8, r2
    MOVI r9, 0
    LD r3, [r8 + 0]
fault:
    LD r4, [r9 + 0]
    IADD r6, r1, r1
    SIN r7, r6
    COS r10, r5
    EXIT

.org 0x1200
stream:
    S2R r1, laneid
    I2F r5, r1
    SIN r6, r5
    COS r7, r5
    EX2 r10, r5
    SIN r11, r5
    COS r12, r5
    EX2 r13, r5
    SIN r6, r5
    COS r7, r5
    EX2 r10, r5
    SIN r11, r5
    COS r12, r5
    EX2 r13, r5
    SIN r6, r5
    COS r7, r5
    EX2 r10, r5
    SIN r11, r5
    COS r12, r5
    EX2 r13, r5
    EXIT

PAIRS lead0
PAIRS lead1
PAIRS lead2
PAIRS lead3
PAIRS lead4
PAIRS lead5

.expect_trap warp=0 cause=11 pc=fault
.expect_trap warp=24 cause=11 pc=fault
.expect_exit warp=0
.expect_exit warp=24
