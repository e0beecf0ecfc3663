# lane 21 releases a flag by a store while the other lanes of its warp spin on a
# load of it, with an if/else on the lane's parity inside the spin loop. In each
# pass the odd spinners run first and wait at the inner barrier, and the switch
# selects the even spinners or lane 21 by the lane pointer.
# The quantum of 1 ends the first pass of the spinners at its backward branch and hands the
# warp to lane 21, so each spinner makes two passes.
.config yield_quantum=1
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    MOVI r6, 0
    MOVI r7, 1
    MOVI r10, 0
    ANDI r3, r1, 1
    ISETPI.EQ p2, r3, 1
    ISETPI.NE p0, r1, 21
    BSSY B0
    @p0 BRA spin
    ST r7, [r0 + 0x80]
    BRA join
spin:
    LD r4, [r0 + 0x80]
    IADDI r6, r6, 1
    BSSY B1
    @p2 BRA spin_odd
    IADDI r10, r10, 1
    BRA spin_join
spin_odd:
    IADDI r10, r10, 16
spin_join:
    BSYNC B1
    ISETPI.EQ p1, r4, 0
    @p1 BRA spin
join:
    BSYNC B0
    ST r6, [r2 + 0x180]
    ST r10, [r2 + 0x200]
    EXIT
.data 0x10030080
    .word 0
.data 0x101b0080
    .word 0
.text
.launch warp=3 entry=start regs=16
.launch warp=27 entry=start regs=16
.expect_mem addr=0x10030080 value=1
.expect_mem addr=0x10030180 value=2
.expect_mem addr=0x10030184 value=2
.expect_mem addr=0x100301d4 value=0
.expect_mem addr=0x100301fc value=2
.expect_mem addr=0x10030200 value=2
.expect_mem addr=0x10030204 value=32
.expect_mem addr=0x10030254 value=0
.expect_mem addr=0x10030258 value=2
.expect_mem addr=0x1003027c value=32
.expect_mem addr=0x101b0080 value=1
.expect_mem addr=0x101b0180 value=2
.expect_mem addr=0x101b01d4 value=0
.expect_mem addr=0x101b0200 value=2
.expect_mem addr=0x101b027c value=32
.expect_exit warp=3
.expect_exit warp=27
