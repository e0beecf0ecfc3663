# loads and stores of one warp pass each other's results but not each other:
# a load reads the store just before it, a later store to the same word wins,
# and a load ahead of a store reads the old word
.config check_memory=1
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    IADDI r3, r1, 0x100
    IADDI r4, r1, 0x200
    ST r3, [r2 + 0x100]
    LD r5, [r2 + 0x100]
    ST r4, [r2 + 0x180]
    ST r3, [r2 + 0x180]
    LD r6, [r2 + 0x180]
    LD r7, [r2 + 0x100]
    ST r4, [r2 + 0x100]
    LD r8, [r2 + 0x100]
    IADD r9, r5, r6
    IADD r9, r9, r7
    IADD r9, r9, r8
    ST r9, [r2 + 0x200]
    ST r5, [r2 + 0x280]
    LD r10, [r2 + 0x280]
    ST r10, [r2 + 0x300]
    EXIT
.launch warp=3 entry=start regs=12
.launch warp=4 entry=start regs=12
.launch warp=27 entry=start regs=12
.launch warp=40 entry=start regs=12
.expect_mem addr=0x10030100 value=0x200
.expect_mem addr=0x10030180 value=0x100
.expect_mem addr=0x10030200 value=0x500
.expect_mem addr=0x1003027c value=0x57c
.expect_mem addr=0x100302fc value=0x11f
.expect_mem addr=0x1028037c value=0x11f
.expect_exit warp=3
.expect_exit warp=40
