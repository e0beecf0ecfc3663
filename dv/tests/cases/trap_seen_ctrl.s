# a load outside the window traps each warp while the warp runs a loop of
# control instructions (SSY, a divergent BRA, SYNC, NOP, EXIT of no lane and a
# uniform BRX), so one of them is in pick or select when the fault is seen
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
    SSY spin_join
    @p0 BRA spin_taken
    NOP
    SYNC spin_join
spin_taken:
    SYNC spin_join
spin_join:
    @p2 EXIT
    BRX r11
.launch warp=0 count=12 cta=64 barrier=0 cta_warps=12 entry=start regs=16
.launch warp=24 count=12 cta=65 barrier=1 cta_warps=12 entry=start regs=16
.expect_trap warp=0 cause=11 pc=fault
.expect_trap warp=35 cause=11 pc=fault
