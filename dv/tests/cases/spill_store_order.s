# stores and loads of a warp go out between the spill stores and fills of its
# own stack: nine reconvergence points spill a block, the warp stores and
# reloads while the spill is outstanding, and the pops fill it back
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
    MOVI r10, 0
again:
    IADD r3, r1, r10
    SSY join9
    SSY join8
    SSY join7
    SSY join6
    SSY join5
    SSY join4
    SSY join3
    SSY join2
    SSY join1
    ST r3, [r2 + 0x400]
    LD r4, [r2 + 0x400]
    ISETPI.LT p0, r1, 12
    @p0 BRA low
    IADDI r5, r4, 0x30
    ST r5, [r2 + 0x480]
    SYNC join1
low:
    IADDI r5, r4, 0x60
    ST r5, [r2 + 0x480]
    SYNC join1
join1:
    LD r6, [r2 + 0x480]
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
    SYNC join9
join9:
    IADD r7, r6, r10
    ST r7, [r2 + 0x500]
    IADDI r10, r10, 1
    ISETPI.LT p1, r10, 3
    @p1 BRA again
    EXIT
.launch warp=1 entry=start regs=16
.launch warp=9 entry=start regs=16
.launch warp=26 entry=start regs=16
.launch warp=44 entry=start regs=16
.expect_mem addr=0x10010500 value=0x64
.expect_mem addr=0x1001057c value=0x53
.expect_exit warp=1
.expect_exit warp=44
