# a store with one misaligned lane writes no lane at either rate; at half rate
# the bad lane lies in the low half of one warp and in the high half of the
# other, so the good half of each must not be written either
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
    S2R r3, warpid
    ANDI r3, r3, 1
    ISETPI.EQ p2, r3, 0
    MOVI r4, 27
    @p2 MOVI r4, 3
    ISETP.EQ p1, r1, r4
    IADDI r5, r1, 0x90
    @p1 IADDI r2, r2, 1
bad_store:
    ST r5, [r2 + 0x300]
    EXIT
.launch warp=10 entry=start regs=8
.launch warp=11 entry=start regs=8
.launch warp=34 entry=start regs=8
.launch warp=35 entry=start regs=8
.expect_trap warp=10 cause=11 pc=bad_store
.expect_trap warp=11 cause=11 pc=bad_store
.expect_trap warp=34 cause=11 pc=bad_store
.expect_trap warp=35 cause=11 pc=bad_store
