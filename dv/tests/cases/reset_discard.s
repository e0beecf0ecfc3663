# the block is reset while the accesses of warps 3 and 27 are discarded. The load is answered
# with poison at once, and at the reset the unit still holds the first store, unperformed, and
# the discarded store behind the load. The harness places the reset in that state and launches
# again in the first cycle after it, and the first store of the new launch reuses the tag of the
# store dropped at the reset. That store must be performed, and the trap must name the load again.
.config lsu_min=250 lsu_max=300 discard_latency=300
.poison warp=3 access=1 half=1 latency=30
.poison warp=27 access=1 half=1 latency=30
.org 0x100
start:
    LI r1, 0x10000000
    S2R r3, warpid
    SHLI r3, r3, 16
    IADD r1, r1, r3
    S2R r2, laneid
    SHLI r3, r2, 2
    IADD r1, r1, r3
    IADDI r4, r2, 0x20
    ST r4, [r1 + 0x500]
load_aim:
    LD r5, [r1 + 0x500]
    ST r4, [r1 + 0x580]
    EXIT
.launch warp=3 entry=start regs=8
.launch warp=27 entry=start regs=8
.expect_trap warp=3 cause=11 pc=load_aim
.expect_trap warp=27 cause=11 pc=load_aim
.expect_mem addr=0x10030500 value=0x20
.expect_mem addr=0x101b057c value=0x3f
.expect_mem addr=0x10030580 value=0
.expect_mem addr=0x101b05fc value=0
