# two groups of each warp yield to each other twenty times, so the warp makes a
# group selection every few cycles. In ten warps a load from outside the window
# comes before the loop, and its poisoned result is held until the first YIELD
# issues and then returned 1 to 10 cycles later, each warp at its own delay, so
# that the trap lands at different points of the selection that the YIELD
# starts. Each of those warps keeps the older store, and its stores in the
# loop, all younger than the load, have no effect. Two other warps load from
# their window and run to the end.
.config stall=0
.config kill_warp=0 kill_label=first_yield kill_delay=1
.config kill_warp=1 kill_label=first_yield kill_delay=2
.config kill_warp=2 kill_label=first_yield kill_delay=3
.config kill_warp=3 kill_label=first_yield kill_delay=4
.config kill_warp=4 kill_label=first_yield kill_delay=5
.config kill_warp=24 kill_label=first_yield kill_delay=6
.config kill_warp=25 kill_label=first_yield kill_delay=7
.config kill_warp=26 kill_label=first_yield kill_delay=8
.config kill_warp=27 kill_label=first_yield kill_delay=9
.config kill_warp=28 kill_label=first_yield kill_delay=10
.org 0x100
clean:
    LI r9, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r9, r9, r1
    BRA common
start:
    MOVI r9, 0
common:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    ST r1, [r2 + 0x100]
fault:
    LD r4, [r9 + 0]
    MOVI r7, 0
    ISETPI.LT p0, r1, 16
    BSSY B0
    @p0 BRA first_yield
    YIELD
high:
    IADDI r7, r7, 1
    ST r7, [r2 + 0x200]
    ISETPI.LT p1, r7, 20
    YIELD
    @p1 BRA high
    BRA join
first_yield:
    YIELD
low:
    IADDI r7, r7, 1
    ST r7, [r2 + 0x200]
    ISETPI.LT p1, r7, 20
    YIELD
    @p1 BRA low
join:
    BSYNC B0
    ST r7, [r2 + 0x280]
    EXIT
.launch warp=0 cta=0x60 barrier=0 cta_warps=6 entry=start regs=16
.launch warp=1 cta=0x60 barrier=0 cta_warps=6 entry=start regs=16
.launch warp=2 cta=0x60 barrier=0 cta_warps=6 entry=start regs=16
.launch warp=3 cta=0x60 barrier=0 cta_warps=6 entry=start regs=16
.launch warp=4 cta=0x60 barrier=0 cta_warps=6 entry=start regs=16
.launch warp=10 cta=0x60 barrier=0 cta_warps=6 entry=clean regs=16
.launch warp=24 cta=0x61 barrier=1 cta_warps=6 entry=start regs=16
.launch warp=25 cta=0x61 barrier=1 cta_warps=6 entry=start regs=16
.launch warp=26 cta=0x61 barrier=1 cta_warps=6 entry=start regs=16
.launch warp=27 cta=0x61 barrier=1 cta_warps=6 entry=start regs=16
.launch warp=28 cta=0x61 barrier=1 cta_warps=6 entry=start regs=16
.launch warp=34 cta=0x61 barrier=1 cta_warps=6 entry=clean regs=16
.expect_trap warp=0 cause=11 pc=fault
.expect_trap warp=1 cause=11 pc=fault
.expect_trap warp=2 cause=11 pc=fault
.expect_trap warp=3 cause=11 pc=fault
.expect_trap warp=4 cause=11 pc=fault
.expect_trap warp=24 cause=11 pc=fault
.expect_trap warp=25 cause=11 pc=fault
.expect_trap warp=26 cause=11 pc=fault
.expect_trap warp=27 cause=11 pc=fault
.expect_trap warp=28 cause=11 pc=fault
.expect_mem addr=0x1000017c value=31
.expect_mem addr=0x10000200 value=0
.expect_mem addr=0x100002fc value=0
.expect_mem addr=0x1003017c value=31
.expect_mem addr=0x10030200 value=0
.expect_mem addr=0x100302fc value=0
.expect_mem addr=0x1019017c value=31
.expect_mem addr=0x10190200 value=0
.expect_mem addr=0x101902fc value=0
.expect_mem addr=0x101c017c value=31
.expect_mem addr=0x101c0200 value=0
.expect_mem addr=0x101c02fc value=0
.expect_mem addr=0x100a017c value=31
.expect_mem addr=0x100a0200 value=20
.expect_mem addr=0x100a02fc value=20
.expect_mem addr=0x100a0280 value=20
.expect_exit warp=10
.expect_mem addr=0x1022017c value=31
.expect_mem addr=0x10220200 value=20
.expect_mem addr=0x102202fc value=20
.expect_mem addr=0x10220280 value=20
.expect_exit warp=34
