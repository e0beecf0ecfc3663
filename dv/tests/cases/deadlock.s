# two forms of convergence deadlock beside warps that finish. In the first the
# low lanes wait at B1 and the high lanes then wait at B0, which each holds the
# other's lanes, so the switch at the second BSYNC finds no runnable lane. In the
# second lanes 0 to 15 wait at B1 and 16 to 23 at B0, and the EXIT of lanes 24 to
# 31 releases neither. Each record names the instruction that made the switch,
# and the store older than the deadlock is performed.
.config trap_within=64 lsu_min=24 lsu_max=48
.org 0x100
dead_sync:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    IADDI r5, r1, 0x700
    ST r5, [r2 + 0x100]
    ISETPI.LT p0, r1, 16
    BSSY B0
    BSSY B1
    @p0 BRA dead_sync_low
dead_sync_wait:
    BSYNC B0
    ST r5, [r2 + 0x180]
    EXIT
dead_sync_low:
    BSYNC B1
    ST r5, [r2 + 0x180]
    EXIT

.org 0x200
dead_exit:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    IADDI r5, r1, 0x800
    ST r5, [r2 + 0x100]
    ISETPI.LT p0, r1, 16
    ISETPI.LT p1, r1, 24
    BSSY B0
    BSSY B1
    @p0 BRA dead_exit_low
    @p1 BRA dead_exit_mid
dead_exit_leave:
    EXIT
dead_exit_mid:
    BSYNC B0
    ST r5, [r2 + 0x180]
    EXIT
dead_exit_low:
    BSYNC B1
    ST r5, [r2 + 0x180]
    EXIT

.org 0x400
work:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    ANDI r3, r1, 1
    ISETPI.EQ p0, r3, 1
    MOVI r5, 0
    MOVI r7, 4
work_loop:
    IADD r5, r5, r1
    BSSY B3
    @p0 BRA work_odd
    IADDI r5, r5, 200
    BRA work_join
work_odd:
    IADDI r5, r5, 100
work_join:
    BSYNC B3
    IADDI r7, r7, -1
    ISETPI.GT p1, r7, 0
    @p1 BRA work_loop
    ST r5, [r2 + 0x100]
    EXIT

.launch warp=14 entry=dead_sync regs=8
.launch warp=0 count=4 entry=work regs=8
.launch warp=39 entry=dead_exit regs=8
.launch warp=24 count=4 entry=work regs=8
.expect_trap warp=14 cause=14 pc=dead_sync_wait
.expect_trap warp=39 cause=14 pc=dead_exit_leave
.expect_mem addr=0x100e0100 value=0x700
.expect_mem addr=0x100e017c value=0x71f
.expect_mem addr=0x100e0180 value=0
.expect_mem addr=0x100e01fc value=0
.expect_mem addr=0x10270100 value=0x800
.expect_mem addr=0x1027017c value=0x81f
.expect_mem addr=0x10270180 value=0
.expect_mem addr=0x102701bc value=0
.expect_mem addr=0x102701dc value=0
.expect_mem addr=0x10000100 value=800
.expect_mem addr=0x10000104 value=404
.expect_mem addr=0x1000017c value=524
.expect_mem addr=0x10030178 value=920
.expect_mem addr=0x10180100 value=800
.expect_mem addr=0x101b017c value=524
.expect_exit warp=0
.expect_exit warp=3
.expect_exit warp=24
.expect_exit warp=27
