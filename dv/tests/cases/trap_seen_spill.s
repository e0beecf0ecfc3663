# eight SSY fill the on-chip stack, then a load outside the window is followed
# by a BRX on the loaded register, whose guard-false lanes would push at the
# full stack; the BRX becomes ready as the poisoned result is released, so it
# must not issue, push or spill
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
    @p0 BRX r4
    SSY j0
    NOP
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
.launch warp=0 count=12 cta=64 barrier=0 cta_warps=12 entry=start regs=16
.launch warp=24 count=12 cta=65 barrier=1 cta_warps=12 entry=start regs=16
.expect_trap warp=0 cause=11 pc=fault
.expect_trap warp=35 cause=11 pc=fault
