# a divergent branch, a YIELD and a BSYNC that waits switch groups while the
# warp's own load is still outstanding, and each group then reads the loaded
# register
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
    LD r5, [r2 + 0]
    ISETPI.LT p0, r1, 16
    BSSY B0
    @p0 BRA low
    IADDI r6, r5, 100
    BRA join
low:
    YIELD
    IADDI r6, r5, 200
join:
    BSYNC B0
    IADD r7, r6, r10
    ST r7, [r2 + 0x800]
    IADDI r10, r10, 1
    ISETPI.LT p1, r10, 4
    @p1 BRA again
    EXIT
.launch warp=0 entry=start regs=16
.launch warp=7 entry=start regs=16
.launch warp=26 entry=start regs=16
.launch warp=45 entry=start regs=16 mask=0xffff0001
.expect_mem addr=0x10000800 value=203
.expect_mem addr=0x1000087c value=134
.expect_mem addr=0x102d0800 value=203
.expect_mem addr=0x102d0804 value=0
.expect_mem addr=0x102d0840 value=119
.expect_exit warp=0
.expect_exit warp=26
.expect_exit warp=45
