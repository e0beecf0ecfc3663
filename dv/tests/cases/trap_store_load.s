# a store with one misaligned lane faults, and a younger load and store of the
# warp are presented before its poisoned result; the load must write no
# register and the store no word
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
    IADDI r3, r1, 0x60
    ST r3, [r2 + 0x200]
    MOV r4, r2
    ISETPI.EQ p1, r1, 22
    @p1 IADDI r4, r4, 2
bad_store:
    ST r3, [r4 + 0x240]
    LD r5, [r2 + 0x200]
    ST r5, [r2 + 0x280]
    EXIT
.launch warp=14 entry=start regs=8
.launch warp=38 entry=start regs=8
.expect_trap warp=14 cause=11 pc=bad_store
.expect_trap warp=38 cause=11 pc=bad_store
.expect_mem addr=0x100e0200 value=0x60
