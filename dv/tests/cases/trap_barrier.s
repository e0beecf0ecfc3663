# BAR inside a divergent branch traps with a partial mask
.org 0x100
start:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    BSSY B0
    @p0 BRA half
    BRA join
half:
    BAR
join:
    BSYNC B0
    EXIT
.launch warp=7 entry=start regs=4
.expect_trap warp=7 cause=9 pc=half
