# lanes exit while their loads are still outstanding, and a store followed
# by a load of the same address returns the stored word
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    IADDI r3, r1, 0x300
    ST r3, [r2 + 0x400]
    LD r4, [r2 + 0x400]
    IADDI r5, r4, 1
    ST r5, [r2 + 0x480]
    LD r6, [r2 + 0x400]
    LD r7, [r2 + 0x480]
    EXIT
.launch warp=19 entry=start regs=8
.launch warp=43 entry=start regs=8
.expect_mem addr=0x10130480 value=0x301
.expect_mem addr=0x102b04fc value=0x320
.expect_exit warp=19
.expect_exit warp=43
