# seven loads hold seven of the eight pending-write entries of each warp for a random
# time, then two independent instructions follow. The first takes the last free entry and
# the second must wait until the oldest load retires, since the entry table has wrapped.
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    MOVI r15, 0
loop:
    LD r3, [r2 + 0]
    LD r4, [r2 + 0x80]
    LD r5, [r2 + 0x100]
    LD r6, [r2 + 0x180]
    LD r7, [r2 + 0x200]
    LD r8, [r2 + 0x280]
    LD r9, [r2 + 0x300]
    IADDI r10, r1, 1
    IADDI r11, r1, 2
    IADD r12, r3, r9
    IADD r13, r10, r11
    IADDI r15, r15, 1
    ISETPI.LT p0, r15, 6
    @p0 BRA loop
    EXIT
.launch warp=0 count=4 entry=start regs=16
.launch warp=24 count=4 entry=start regs=16
