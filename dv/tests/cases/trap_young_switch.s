# a load is followed at once by a divergent branch, a YIELD and a BSYNC that
# waits, each of which parks lanes and switches groups. In half of the warps
# the load is outside the window, so these are younger than a fault and must
# have no effect. The other warps load from their window and run them to the end.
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
    BSSY B0
fault:
    LD r4, [r9 + 0]
    @p0 BRA low
    BSYNC B0
    EXIT
low:
    YIELD
    BSYNC B0
    EXIT
.launch warp=0 count=4 cta=64 barrier=0 cta_warps=4 entry=start regs=16
.launch warp=4 count=4 cta=65 barrier=1 cta_warps=4 entry=clean regs=16
.launch warp=24 count=4 cta=66 barrier=2 cta_warps=4 entry=start regs=16
.launch warp=28 count=4 cta=67 barrier=3 cta_warps=4 entry=clean regs=16
.expect_trap warp=0 cause=11 pc=fault
.expect_trap warp=27 cause=11 pc=fault
.expect_exit warp=4
.expect_exit warp=31
