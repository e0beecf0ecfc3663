# a healthy warp runs alone, the other 23 warps of its partition then trap on their first word one
# after another, and the healthy warp runs alone again. Its longest wait is a load answered after 100
# cycles, far below the watchdog limit, so a watchdog trap of it means that the trapped warps still
# take scheduler time. Partition 1 does the same, and the stall trace must read NoWarp while a
# partition holds no warp.
.config watchdog=2000 lsu_min=100 lsu_max=100 serial=1 check_no_warp=1
.org 0x100

.macro STEP offset
    LD r4, [r1 + \offset]
    IADD r5, r4, r2
    ST r5, [r1 + \offset + 0x800]
.endm

healthy:
    LI r1, 0x10000000
    S2R r2, warpid
    SHLI r2, r2, 16
    IADD r1, r1, r2
    S2R r2, laneid
    SHLI r3, r2, 2
    IADD r1, r1, r3
    STEP 0x000
    STEP 0x080
    STEP 0x100
    STEP 0x180
    STEP 0x200
    STEP 0x280
    STEP 0x300
    STEP 0x380
    STEP 0x400
    STEP 0x480
    STEP 0x500
    STEP 0x580
    EXIT

# illegal, reserved field set
bad:
    .dword 0x0100000000000710
    EXIT

.data 0x10000000
    .word 3, 5, 7, 11
.data 0x10180580
    .word 13, 17, 19, 23

.launch warp=0 entry=healthy regs=8
.launch warp=1 count=23 entry=bad regs=4 cta=0x50 barrier=1 cta_warps=23
.launch warp=0 entry=healthy regs=8
.launch warp=24 entry=healthy regs=8
.launch warp=25 count=23 entry=bad regs=4 cta=0x51 barrier=2 cta_warps=23
.launch warp=24 entry=healthy regs=8
.expect_trap warp=1 cause=1 pc=bad
.expect_trap warp=47 cause=1 pc=bad
.expect_exit warp=0
.expect_exit warp=24
.expect_mem addr=0x10000808 value=9
.expect_mem addr=0x10180d84 value=18
