# eight reconvergence points fill the on-chip stack, and a divergent branch
# then spills while the warp's own load is still outstanding
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    MOVI r10, 0
again:
    ST r1, [r2 + 0]
    SSY join8
    SSY join7
    SSY join6
    SSY join5
    SSY join4
    SSY join3
    SSY join2
    SSY join1
    LD r5, [r2 + 0]
    ISETPI.LT p0, r1, 16
    @p0 BRA low
    IADDI r6, r5, 100
    SYNC join1
low:
    IADDI r6, r5, 200
    SYNC join1
join1:
    SYNC join2
join2:
    SYNC join3
join3:
    SYNC join4
join4:
    SYNC join5
join5:
    SYNC join6
join6:
    SYNC join7
join7:
    SYNC join8
join8:
    IADD r7, r6, r10
    ST r7, [r2 + 0x800]
    IADDI r10, r10, 1
    ISETPI.LT p1, r10, 4
    @p1 BRA again
    EXIT
.launch warp=0 entry=start regs=16
.launch warp=7 entry=start regs=16
.launch warp=26 entry=start regs=16
.launch warp=45 entry=start regs=16
.expect_mem addr=0x10000800 value=203
.expect_mem addr=0x1000087c value=134
.expect_exit warp=0
.expect_exit warp=45
