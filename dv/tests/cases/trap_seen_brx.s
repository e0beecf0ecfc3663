# a load outside the window is followed by a BRX on the loaded register, whose
# lanes would split into groups of their own, and a BSYNC that would wait; the
# BRX becomes ready as the poisoned result is released, so it must not issue,
# park a lane or switch
.config lsu_min=24 lsu_max=64
.org 0x100
start:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    MOVI r9, 0
    BSSY B0
fault:
    LD r4, [r9 + 0]
    @p0 BRX r4
    BSYNC B0
    EXIT
.launch warp=0 count=12 cta=64 barrier=0 cta_warps=12 entry=start regs=16
.launch warp=24 count=12 cta=65 barrier=1 cta_warps=12 entry=start regs=16
.expect_trap warp=0 cause=11 pc=fault
.expect_trap warp=35 cause=11 pc=fault
