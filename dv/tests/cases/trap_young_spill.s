# eight SSY fill the on-chip stack, then a load outside the window is followed
# at once by pushes that need a spill; they are younger than the fault, so no
# block may reach the backing store even if they issue before it is seen
.config lsu_min=24 lsu_max=64
.org 0x100
start:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    MOVI r9, 0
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
.launch warp=0 count=8 cta=64 barrier=0 cta_warps=8 entry=start regs=16
.launch warp=24 count=8 cta=65 barrier=1 cta_warps=8 entry=start regs=16
.expect_trap warp=0 cause=11 pc=fault
.expect_trap warp=31 cause=11 pc=fault
