# two groups of each warp yield to each other twenty times, so the warp makes a
# group selection every few cycles. The second access of each of 20 warps is a
# load answered with poison after its own latency, from 30 to 49 cycles, so that
# the faults land at different points of the selections. Each faulting warp
# traps at the load and keeps the older store, and its stores in the loop, all
# younger than the load, have no effect. Four other warps run to the end.
.config stall=0
.poison warp=0 access=1 latency=30
.poison warp=1 access=1 latency=31
.poison warp=2 access=1 latency=32
.poison warp=3 access=1 latency=33
.poison warp=4 access=1 latency=34
.poison warp=5 access=1 latency=35
.poison warp=6 access=1 latency=36
.poison warp=7 access=1 latency=37
.poison warp=8 access=1 latency=38
.poison warp=9 access=1 latency=39
.poison warp=24 access=1 latency=40
.poison warp=25 access=1 latency=41
.poison warp=26 access=1 latency=42
.poison warp=27 access=1 latency=43
.poison warp=28 access=1 latency=44
.poison warp=29 access=1 latency=45
.poison warp=30 access=1 latency=46
.poison warp=31 access=1 latency=47
.poison warp=32 access=1 latency=48
.poison warp=33 access=1 latency=49
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    ST r1, [r2 + 0x100]
fault:
    LD r4, [r2 + 0x100]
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
.launch warp=0 cta=0x50 barrier=0 cta_warps=12 entry=start regs=8
.launch warp=1 cta=0x50 barrier=0 cta_warps=12 entry=start regs=8
.launch warp=2 cta=0x50 barrier=0 cta_warps=12 entry=start regs=8
.launch warp=3 cta=0x50 barrier=0 cta_warps=12 entry=start regs=8
.launch warp=4 cta=0x50 barrier=0 cta_warps=12 entry=start regs=8
.launch warp=5 cta=0x50 barrier=0 cta_warps=12 entry=start regs=8
.launch warp=6 cta=0x50 barrier=0 cta_warps=12 entry=start regs=8
.launch warp=7 cta=0x50 barrier=0 cta_warps=12 entry=start regs=8
.launch warp=8 cta=0x50 barrier=0 cta_warps=12 entry=start regs=8
.launch warp=9 cta=0x50 barrier=0 cta_warps=12 entry=start regs=8
.launch warp=24 cta=0x51 barrier=1 cta_warps=12 entry=start regs=8
.launch warp=25 cta=0x51 barrier=1 cta_warps=12 entry=start regs=8
.launch warp=26 cta=0x51 barrier=1 cta_warps=12 entry=start regs=8
.launch warp=27 cta=0x51 barrier=1 cta_warps=12 entry=start regs=8
.launch warp=28 cta=0x51 barrier=1 cta_warps=12 entry=start regs=8
.launch warp=29 cta=0x51 barrier=1 cta_warps=12 entry=start regs=8
.launch warp=30 cta=0x51 barrier=1 cta_warps=12 entry=start regs=8
.launch warp=31 cta=0x51 barrier=1 cta_warps=12 entry=start regs=8
.launch warp=32 cta=0x51 barrier=1 cta_warps=12 entry=start regs=8
.launch warp=33 cta=0x51 barrier=1 cta_warps=12 entry=start regs=8
.launch warp=10 cta=0x50 barrier=0 cta_warps=12 entry=start regs=8
.launch warp=11 cta=0x50 barrier=0 cta_warps=12 entry=start regs=8
.launch warp=34 cta=0x51 barrier=1 cta_warps=12 entry=start regs=8
.launch warp=35 cta=0x51 barrier=1 cta_warps=12 entry=start regs=8
.expect_trap warp=0 cause=11 pc=fault
.expect_trap warp=1 cause=11 pc=fault
.expect_trap warp=2 cause=11 pc=fault
.expect_trap warp=3 cause=11 pc=fault
.expect_trap warp=4 cause=11 pc=fault
.expect_trap warp=5 cause=11 pc=fault
.expect_trap warp=6 cause=11 pc=fault
.expect_trap warp=7 cause=11 pc=fault
.expect_trap warp=8 cause=11 pc=fault
.expect_trap warp=9 cause=11 pc=fault
.expect_trap warp=24 cause=11 pc=fault
.expect_trap warp=25 cause=11 pc=fault
.expect_trap warp=26 cause=11 pc=fault
.expect_trap warp=27 cause=11 pc=fault
.expect_trap warp=28 cause=11 pc=fault
.expect_trap warp=29 cause=11 pc=fault
.expect_trap warp=30 cause=11 pc=fault
.expect_trap warp=31 cause=11 pc=fault
.expect_trap warp=32 cause=11 pc=fault
.expect_trap warp=33 cause=11 pc=fault
.expect_mem addr=0x10000100 value=0
.expect_mem addr=0x1000017c value=31
.expect_mem addr=0x10000200 value=0
.expect_mem addr=0x1000027c value=0
.expect_mem addr=0x100002fc value=0
.expect_mem addr=0x10050100 value=0
.expect_mem addr=0x1005017c value=31
.expect_mem addr=0x10050200 value=0
.expect_mem addr=0x1005027c value=0
.expect_mem addr=0x100502fc value=0
.expect_mem addr=0x10180100 value=0
.expect_mem addr=0x1018017c value=31
.expect_mem addr=0x10180200 value=0
.expect_mem addr=0x1018027c value=0
.expect_mem addr=0x101802fc value=0
.expect_mem addr=0x101d0100 value=0
.expect_mem addr=0x101d017c value=31
.expect_mem addr=0x101d0200 value=0
.expect_mem addr=0x101d027c value=0
.expect_mem addr=0x101d02fc value=0
.expect_mem addr=0x100a017c value=31
.expect_mem addr=0x100a0200 value=20
.expect_mem addr=0x100a02fc value=20
.expect_exit warp=10
.expect_mem addr=0x100b017c value=31
.expect_mem addr=0x100b0200 value=20
.expect_mem addr=0x100b02fc value=20
.expect_exit warp=11
.expect_mem addr=0x1022017c value=31
.expect_mem addr=0x10220200 value=20
.expect_mem addr=0x102202fc value=20
.expect_exit warp=34
.expect_mem addr=0x1023017c value=31
.expect_mem addr=0x10230200 value=20
.expect_mem addr=0x102302fc value=20
.expect_exit warp=35
