# indirect branch with four targets chosen by lane, guard-false lanes falling through
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    ANDI r4, r1, 3
    SHLI r4, r4, 4
    LI r5, case0
    IADD r5, r5, r4
    ISETPI.LT p0, r1, 28
    MOVI r3, 0
    BSSY B0
    @p0 BRX r5
    MOVI r3, 99
    BRA join
case0:
    IADDI r3, r3, 1
    BRA join
case1:
    IADDI r3, r3, 2
    BRA join
case2:
    IADDI r3, r3, 3
    BRA join
case3:
    IADDI r3, r3, 4
    BRA join
join:
    BSYNC B0
    ST r3, [r2 + 0x200]
    EXIT
.launch warp=17 entry=start regs=8
.expect_mem addr=0x10110200 value=1
.expect_mem addr=0x10110204 value=2
.expect_mem addr=0x10110208 value=3
.expect_mem addr=0x1011020c value=4
.expect_mem addr=0x1011026c value=4
.expect_mem addr=0x10110270 value=99
.expect_mem addr=0x1011027c value=99
.expect_exit warp=17
