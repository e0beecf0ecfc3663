# lane 5 releases a flag by a store while the other lanes of its warp spin on a
# load of it. The spinners run first. Their taken backward branches reach the
# quantum (255 here) with lane 5 runnable, so the warp switches to lane 5, and each
# spinner loads the flag 256 times and then reads the word lane 5 stored before it.
.config yield_quantum=255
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
    MOVI r9, 0
    ISETPI.NE p0, r1, 5
    BSSY B0
    @p0 BRA spin
    IADDI r8, r1, 0x50
    ST r8, [r2 + 0x100]
    ST r7, [r0 + 0x80]
    BRA join
spin:
    LD r4, [r0 + 0x80]
    IADDI r6, r6, 1
    ISETPI.EQ p1, r4, 0
    @p1 BRA spin
    LD r9, [r0 + 0x114]
join:
    BSYNC B0
    ST r6, [r2 + 0x180]
    ST r9, [r2 + 0x200]
    EXIT
.data 0x10020080
    .word 0
.data 0x101e0080
    .word 0
.text
.launch warp=2 entry=start regs=16
.launch warp=30 entry=start regs=16 mask=0x00ff00ff
.expect_mem addr=0x10020080 value=1
.expect_mem addr=0x10020114 value=0x55
.expect_mem addr=0x10020180 value=256
.expect_mem addr=0x10020194 value=0
.expect_mem addr=0x100201fc value=256
.expect_mem addr=0x10020200 value=0x55
.expect_mem addr=0x10020214 value=0
.expect_mem addr=0x1002027c value=0x55
.expect_mem addr=0x101e0080 value=1
.expect_mem addr=0x101e0114 value=0x55
.expect_mem addr=0x101e0180 value=256
.expect_mem addr=0x101e01a0 value=0
.expect_mem addr=0x101e01dc value=256
.expect_mem addr=0x101e0240 value=0x55
.expect_mem addr=0x101e027c value=0
.expect_exit warp=2
.expect_exit warp=30
