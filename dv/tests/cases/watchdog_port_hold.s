# the load-store port's dispatch ready is held low for 300 cycles from the first presentation
# of the first store of warp 8, while a dependent of the warp's load waits past the watchdog
# limit. The store shown at the port before the watchdog pulse must be sent and performed, at
# half rate with its high half after the pulse, and the store behind it, never shown, must be
# withdrawn and write nothing. Warp 32 runs the same program and meets the held port where it
# happens to be.
.config watchdog=96 timing_traps=0x1000 expect_timing=1 lsu_min=150 lsu_max=200
.config lsu_hold=300 lsu_hold_warp=8 lsu_hold_access=1 expect_withdraw=1
.org 0x100
start:
    LI r1, 0x10000000
    S2R r2, warpid
    SHLI r2, r2, 16
    IADD r1, r1, r2
    S2R r2, laneid
    SHLI r3, r2, 2
    IADD r1, r1, r3
    IADDI r4, r2, 0x77
    LD r5, [r1 + 0x100]
    ST r4, [r1 + 0x200]
    ST r4, [r1 + 0x280]
    IADD r6, r5, r5
    EXIT
.launch warp=8 entry=start regs=8
.launch warp=32 entry=start regs=8
.expect_mem addr=0x10080200 value=0x77
.expect_mem addr=0x1008027c value=0x96
