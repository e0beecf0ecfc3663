# accesses with good addresses answered with poison, as for an error of the memory system. In
# warps 3 and 27 the second store faults, in warp 27 only in its high half at half rate, and its
# result comes late, so the younger accesses are presented before it and discarded. In warps 2
# and 26 the first load faults, and the discarded results of the accesses behind it come back
# long after its own, so the drain must wait for them.
.config discard_latency=300
.poison warp=3 access=1 latency=150
.poison warp=27 access=1 half=1 latency=150
.poison warp=2 access=0
.poison warp=26 access=0 half=1
.org 0x100

.macro BASE
    LI r1, 0x10000000
    S2R r3, warpid
    SHLI r3, r3, 16
    IADD r1, r1, r3
    S2R r2, laneid
    SHLI r3, r2, 2
    IADD r1, r1, r3
    IADDI r4, r2, 0x40
.endm

store_fault:
    BASE
    ST r4, [r1 + 0x600]
store_aim:
    ST r4, [r1 + 0x680]
    ST r4, [r1 + 0x700]
    LD r5, [r1 + 0x600]
    ST r5, [r1 + 0x780]
    EXIT

load_fault:
    BASE
load_aim:
    LD r5, [r1 + 0x400]
    ST r4, [r1 + 0x400]
    LD r6, [r1 + 0x400]
    ST r4, [r1 + 0x480]
    EXIT

.launch warp=3 entry=store_fault regs=8
.launch warp=27 entry=store_fault regs=8
.launch warp=2 entry=load_fault regs=8
.launch warp=26 entry=load_fault regs=8
.expect_trap warp=3 cause=11 pc=store_aim
.expect_trap warp=27 cause=11 pc=store_aim
.expect_trap warp=2 cause=11 pc=load_aim
.expect_trap warp=26 cause=11 pc=load_aim
.expect_mem addr=0x10030600 value=0x40
.expect_mem addr=0x101b067c value=0x5f
.expect_mem addr=0x10020400 value=0
