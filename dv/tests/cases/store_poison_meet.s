# a store is answered with poison in the cycle in which the next access of its warp is
# presented. In warps 4 and 28 that access is a load, in warps 5 and 29 a store. Both were
# presented no later than the poisoned result, so both are discarded, and the second store and
# the store behind the load write nothing. At half rate the high half of the store is poisoned
# and the low half of the next access is presented with its result.
.poison warp=4 access=1 half=1 meet=1
.poison warp=28 access=1 half=1 meet=1
.poison warp=5 access=1 half=1 meet=1
.poison warp=29 access=1 half=1 meet=1
.org 0x100

.macro BASE
    LI r1, 0x10000000
    S2R r3, warpid
    SHLI r3, r3, 16
    IADD r1, r1, r3
    S2R r2, laneid
    SHLI r3, r2, 2
    IADD r1, r1, r3
    IADDI r4, r2, 0x30
.endm

load_next:
    BASE
    ST r4, [r1 + 0x200]
load_aim:
    ST r4, [r1 + 0x280]
    LD r5, [r1 + 0x200]
    ST r5, [r1 + 0x300]
    EXIT

store_next:
    BASE
    ST r4, [r1 + 0x200]
store_aim:
    ST r4, [r1 + 0x280]
    ST r4, [r1 + 0x300]
    LD r5, [r1 + 0x200]
    EXIT

.launch warp=4 entry=load_next regs=8
.launch warp=28 entry=load_next regs=8
.launch warp=5 entry=store_next regs=8
.launch warp=29 entry=store_next regs=8
.expect_trap warp=4 cause=11 pc=load_aim
.expect_trap warp=28 cause=11 pc=load_aim
.expect_trap warp=5 cause=11 pc=store_aim
.expect_trap warp=29 cause=11 pc=store_aim
.expect_mem addr=0x10040200 value=0x30
.expect_mem addr=0x101c027c value=0x4f
.expect_mem addr=0x10040280 value=0
.expect_mem addr=0x10040300 value=0
.expect_mem addr=0x10050300 value=0
.expect_mem addr=0x101d037c value=0
