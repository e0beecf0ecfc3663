# the lanes that keep running wait at a convergence barrier while the others
# set a nested barrier and exit, so the EXIT releases the outer barrier and the
# waiting lanes resume after it; they must still read their registers
.config check_memory=1
.org 0x100
start:
    S2R r3, laneid
    SHLI r3, r3, 2
    S2R r4, warpid
    SHLI r4, r4, 16
    LI r0, 0x10000000
    IADD r0, r0, r4
    IADD r1, r0, r3
    IADDI r9, r3, 0x1374
    MOVI r12, 0
    ANDI r4, r3, 32
    ISETPI.EQ p6, r4, 0
    BSSY B0
    @!p6 BRA stay
    BSSY B1
    EXIT
stay:
    OR r12, r9, r9
    BSYNC B0
    ST r12, [r1 + 0x100]
    EXIT
.launch warp=3 entry=start regs=16
.launch warp=27 entry=start regs=16
.expect_mem addr=0x10030100 value=0
.expect_mem addr=0x10030120 value=0x1394
.expect_mem addr=0x101b013c value=0x13b0
.expect_mem addr=0x101b017c value=0x13f0
.expect_exit warp=3
.expect_exit warp=27
