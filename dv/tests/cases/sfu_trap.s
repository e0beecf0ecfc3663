# warps of both partitions stream SFU instructions while every other warp
# loads from outside its window. The poisoned result comes back at a random
# time and traps the warp while its younger SFU instructions are in flight.
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r2, laneid
    I2F r3, r2
    S2R r1, warpid
    ANDI r4, r1, 1
    ISETPI.EQ p1, r4, 1
    MOVI r15, 0
loop:
    SIN r5, r3
    COS r6, r3
    @p1 LD r7, [r0 - 4]
    EX2 r8, r3
    SIN r9, r3
    COS r10, r3
    EX2 r11, r3
    SIN r12, r3
    IADDI r15, r15, 1
    ISETPI.LT p0, r15, 10
    @p0 BRA loop
    EXIT
.launch warp=0 count=3 cta=64 barrier=0 cta_warps=3 entry=start regs=16
.launch warp=3 count=3 cta=65 barrier=1 cta_warps=3 entry=start regs=16
.launch warp=6 count=3 cta=66 barrier=2 cta_warps=3 entry=start regs=16
.launch warp=9 count=3 cta=67 barrier=3 cta_warps=3 entry=start regs=16
.launch warp=12 count=3 cta=68 barrier=4 cta_warps=3 entry=start regs=16
.launch warp=15 count=3 cta=69 barrier=5 cta_warps=3 entry=start regs=16
.launch warp=18 count=3 cta=70 barrier=6 cta_warps=3 entry=start regs=16
.launch warp=21 count=3 cta=71 barrier=7 cta_warps=3 entry=start regs=16
.launch warp=24 count=3 cta=72 barrier=8 cta_warps=3 entry=start regs=16
.launch warp=27 count=3 cta=73 barrier=9 cta_warps=3 entry=start regs=16
.launch warp=30 count=3 cta=74 barrier=10 cta_warps=3 entry=start regs=16
.launch warp=33 count=3 cta=75 barrier=11 cta_warps=3 entry=start regs=16
.launch warp=36 count=3 cta=76 barrier=12 cta_warps=3 entry=start regs=16
.launch warp=39 count=3 cta=77 barrier=13 cta_warps=3 entry=start regs=16
.launch warp=42 count=3 cta=78 barrier=14 cta_warps=3 entry=start regs=16
.launch warp=45 count=3 cta=79 barrier=15 cta_warps=3 entry=start regs=16
.expect_trap warp=1 cause=11
.expect_trap warp=25 cause=11
.expect_exit warp=0
.expect_exit warp=46
