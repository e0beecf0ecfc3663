# a BRX with four targets by lane, of which lane 2 alone has its target four
# bytes past its case. The groups run in the order of the lane pointer: lanes
# 0 mod 4, then 1 mod 4, and then lane 2, whose fetch traps with its own PC, so
# neither the other lanes 2 mod 4 nor lanes 3 mod 4 store anything
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    ANDI r4, r1, 3
    SHLI r4, r4, 5
    LI r5, case0
    IADD r5, r5, r4
    ISETPI.EQ p0, r1, 2
    @p0 IADDI r5, r5, 4
    BSSY B0
    BRX r5
.org 0x200
case0:
    IADDI r3, r1, 0x100
    ST r3, [r2 + 0x100]
    BRA join
.org 0x220
case1:
    IADDI r3, r1, 0x200
    ST r3, [r2 + 0x100]
    BRA join
.org 0x240
case2:
    IADDI r3, r1, 0x300
    ST r3, [r2 + 0x100]
    BRA join
.org 0x260
case3:
    IADDI r3, r1, 0x400
    ST r3, [r2 + 0x100]
join:
    BSYNC B0
    ST r3, [r2 + 0x180]
    EXIT
.launch warp=8 entry=start regs=8
.launch warp=41 entry=start regs=8
.expect_trap warp=8 cause=4 pc=case2+4
.expect_trap warp=41 cause=4 pc=case2+4
.expect_mem addr=0x10080100 value=0x100
.expect_mem addr=0x10080104 value=0x201
.expect_mem addr=0x10080108 value=0
.expect_mem addr=0x1008010c value=0
.expect_mem addr=0x10080118 value=0
.expect_mem addr=0x10080170 value=0x11c
.expect_mem addr=0x10080174 value=0x21d
.expect_mem addr=0x10080178 value=0
.expect_mem addr=0x1008017c value=0
.expect_mem addr=0x10080180 value=0
.expect_mem addr=0x10290100 value=0x100
.expect_mem addr=0x10290174 value=0x21d
.expect_mem addr=0x10290178 value=0
