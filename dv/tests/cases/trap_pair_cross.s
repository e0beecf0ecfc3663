# A warp waits on a load for longer than the watchdog limit, and the harness answers the poisoned
# load of a warp of the other partition so that its fault is seen in the cycle of that watchdog
# pulse, with the load at the head of its warp. The two partitions send their trap records in one
# cycle, and the record of partition 0 must enter the error queue first. The waiting warp is in
# partition 0 in the first pair, and in partition 1 in the second, which runs a longer chain first.
# The other warps store their results and exit.
.config watchdog=400 timing_traps=0x1000 lsu_min=24 lsu_max=100

.macro CHAIN8
    IADDI r2, r2, 1
    IADDI r2, r2, 1
    IADDI r2, r2, 1
    IADDI r2, r2, 1
    IADDI r2, r2, 1
    IADDI r2, r2, 1
    IADDI r2, r2, 1
    IADDI r2, r2, 1
.endm

.macro WINDOW
    LI r1, 0x10000000
    S2R r5, warpid
    SHLI r5, r5, 16
    IADD r1, r1, r5
.endm

.org 0x100
waiting:
    MOVI r2, 0
    WINDOW
    LD r3, [r1 + 0]
    IADD r4, r3, r3
    ST r4, [r1 + 4]
    EXIT

.org 0x200
poisoned:
    MOVI r2, 0
    CHAIN8
    LI r1, 0x30000000
poisoned_load:
    LD r3, [r1 + 0]
    IADD r4, r3, r2
    EXIT

.org 0x400
waiting_late:
    MOVI r2, 0
    CHAIN8
    CHAIN8
    CHAIN8
    WINDOW
    LD r3, [r1 + 0]
    IADD r4, r3, r3
    ST r4, [r1 + 4]
    EXIT

.org 0x600
poisoned_late:
    MOVI r2, 0
    CHAIN8
    CHAIN8
    CHAIN8
    CHAIN8
    LI r1, 0x30000000
poisoned_late_load:
    LD r3, [r1 + 0]
    IADD r4, r3, r2
    EXIT

# lane values through the alu, fma, sfu and media ports, a uniform loop and a load of its own store
.org 0x800
work:
    WINDOW
    S2R r2, laneid
    SHLI r3, r2, 2
    IADD r1, r1, r3
    IADDI r4, r2, 7
    IMULI r5, r4, 3
    I2F r6, r4
    RCP r7, r6
    VADD8 r8, r4, r5
    MOVI r9, 0
work_loop:
    IADD r4, r4, r5
    XOR r5, r5, r2
    IADDI r9, r9, 1
    ISETPI.LT p0, r9, 6
    @p0 BRA work_loop
    ST r4, [r1 + 0x100]
    ST r7, [r1 + 0x180]
    LD r10, [r1 + 0x100]
    IADD r10, r10, r8
    ST r10, [r1 + 0x200]
    EXIT

.launch warp=7 cta=0x10 barrier=1 entry=waiting regs=8
.launch warp=30 cta=0x11 barrier=2 entry=poisoned regs=8
.launch warp=45 cta=0x12 barrier=3 entry=waiting_late regs=8
.launch warp=14 cta=0x13 barrier=4 entry=poisoned_late regs=8
.launch warp=0 count=3 cta=0x20 barrier=5 cta_warps=3 entry=work regs=16
.launch warp=10 count=3 cta=0x21 barrier=6 cta_warps=3 entry=work regs=16
.launch warp=24 count=3 cta=0x23 barrier=7 cta_warps=3 entry=work regs=16
.launch warp=33 count=3 cta=0x24 barrier=8 cta_warps=3 entry=work regs=16

.watchdog_meet warp=30 other=7 access=0
.watchdog_meet warp=14 other=45 access=0
.expect_trap warp=30 cause=11 pc=poisoned_load
.expect_trap warp=14 cause=11 pc=poisoned_late_load
.expect_exit warp=0
.expect_exit warp=1
.expect_exit warp=2
.expect_exit warp=10
.expect_exit warp=11
.expect_exit warp=12
.expect_exit warp=24
.expect_exit warp=25
.expect_exit warp=26
.expect_exit warp=33
.expect_exit warp=34
.expect_exit warp=35
