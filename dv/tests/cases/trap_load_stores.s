# a load with one misaligned lane faults, and the two stores behind it, which
# do not wait for its result, are presented before the poisoned result
# returns; the load-store unit must discard both, so memory keeps the words
# written before the load
.config check_memory=1
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    IADDI r3, r1, 0x40
    ST r3, [r2 + 0x100]
    ST r3, [r2 + 0x180]
    MOV r4, r2
    ISETPI.EQ p1, r1, 9
    @p1 IADDI r4, r4, 1
bad_load:
    LD r5, [r4 + 0x100]
    IADDI r6, r1, 0x77
    ST r6, [r2 + 0x100]
    ST r6, [r2 + 0x180]
    EXIT
.launch warp=2 entry=start regs=8
.launch warp=29 entry=start regs=8
.expect_trap warp=2 cause=11 pc=bad_load
.expect_trap warp=29 cause=11 pc=bad_load
.expect_mem addr=0x10020100 value=0x40
.expect_mem addr=0x1002017c value=0x5f
.expect_mem addr=0x101d0180 value=0x40
