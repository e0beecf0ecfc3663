# a load outside the window traps each warp while the warp runs a loop of
# control instructions (BSSY, a divergent BRA, a BSYNC that waits and one that
# releases, NOP, EXIT, YIELD and a uniform BRX), so one of them is in pick or
# select when the fault is seen. In the second loop the EXIT takes lanes 24 to
# 31 on its first pass.
.config lsu_min=24 lsu_max=64
.org 0x100
start:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    LI r11, spin
    MOVI r9, 0
fault:
    LD r4, [r9 + 0]
spin:
    BSSY B0
    @p0 BRA spin_taken
    NOP
spin_taken:
    BSYNC B0
    @p2 EXIT
    YIELD
    BRX r11
start_exit:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    ISETPI.GE p3, r1, 24
    LI r11, spin_exit
    MOVI r9, 0
fault_exit:
    LD r4, [r9 + 0]
spin_exit:
    BSSY B0
    @p0 BRA spin_exit_taken
    NOP
spin_exit_taken:
    BSYNC B0
    @p3 EXIT
    YIELD
    BRX r11
.launch warp=0 count=6 cta=64 barrier=0 cta_warps=6 entry=start regs=16
.launch warp=6 count=6 cta=65 barrier=1 cta_warps=6 entry=start_exit regs=16
.launch warp=24 count=6 cta=66 barrier=2 cta_warps=6 entry=start regs=16
.launch warp=30 count=6 cta=67 barrier=3 cta_warps=6 entry=start_exit regs=16
.expect_trap warp=0 cause=11 pc=fault
.expect_trap warp=6 cause=11 pc=fault_exit
.expect_trap warp=29 cause=11 pc=fault
.expect_trap warp=35 cause=11 pc=fault_exit
