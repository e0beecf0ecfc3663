# a load outside the window and a misaligned store both return poison
.org 0x100
outside:
    LI r1, 0x30000000
    LD r2, [r1 + 0]
    EXIT
misaligned:
    LI r1, 0x10000000
    S2R r3, warpid
    SHLI r3, r3, 16
    IADD r1, r1, r3
    S2R r2, laneid
    ISETPI.EQ p1, r2, 5
    @p1 IADDI r1, r1, 2
    ST r2, [r1 + 0]
    EXIT
.launch warp=8 entry=outside regs=4
.launch warp=30 entry=misaligned regs=4
.expect_trap warp=8 cause=11 pc=outside+16
.expect_trap warp=30 cause=11 pc=misaligned+64
