# eight SSY fill the on-chip stack, then a load is followed at once by pushes
# that need a spill. In half of the warps the load is outside the window, so
# the pushes are younger than a fault and may spill before it is seen, which
# leaves that warp's backing store undefined. The other warps load from their
# window, and their spills and fills are compared block by block.
.config lsu_min=24 lsu_max=64
.org 0x100
clean:
    LI r9, 0x10000000
    S2R r2, warpid
    SHLI r2, r2, 16
    IADD r9, r9, r2
    BRA common
start:
    MOVI r9, 0
common:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    SSY j8
    SSY j7
    SSY j6
    SSY j5
    SSY j4
    SSY j3
    SSY j2
    SSY j1
fault:
    LD r4, [r9 + 0]
    SSY j0
    @p0 BRA j0
    SSY j0
    SSY j0
    SSY j0
j0:
j1:
j2:
j3:
j4:
j5:
j6:
j7:
j8:
    EXIT
.launch warp=0 count=4 cta=64 barrier=0 cta_warps=4 entry=start regs=16
.launch warp=4 count=4 cta=65 barrier=1 cta_warps=4 entry=clean regs=16
.launch warp=24 count=4 cta=66 barrier=2 cta_warps=4 entry=start regs=16
.launch warp=28 count=4 cta=67 barrier=3 cta_warps=4 entry=clean regs=16
.expect_trap warp=0 cause=11 pc=fault
.expect_trap warp=27 cause=11 pc=fault
.expect_exit warp=4
.expect_exit warp=31
