# eight warps per partition load from outside their windows and run a chain of seven
# dependent ALU, FMA and media instructions behind the load. The poisoned result returns
# after a random load latency, so at half rate the trap often finds a younger instruction
# between its two port transfers, whose high half must still be sent.
.org 0x100
start:
    S2R r1, laneid
    LI r0, 0x30000000
bad_load:
    LD r2, [r0 + 0]
    IMULI r3, r1, 3
    IMUL r4, r3, r3
    IADD r5, r4, r3
    VADD8 r6, r5, r4
    IMAD r7, r6, r5, r4
    XOR r8, r7, r6
    VMAX8 r9, r8, r7
    EXIT
.launch warp=0 count=8 entry=start regs=16
.launch warp=24 count=8 entry=start regs=16
.expect_trap warp=0 cause=11 pc=bad_load
.expect_trap warp=1 cause=11 pc=bad_load
.expect_trap warp=2 cause=11 pc=bad_load
.expect_trap warp=3 cause=11 pc=bad_load
.expect_trap warp=4 cause=11 pc=bad_load
.expect_trap warp=5 cause=11 pc=bad_load
.expect_trap warp=6 cause=11 pc=bad_load
.expect_trap warp=7 cause=11 pc=bad_load
.expect_trap warp=24 cause=11 pc=bad_load
.expect_trap warp=25 cause=11 pc=bad_load
.expect_trap warp=26 cause=11 pc=bad_load
.expect_trap warp=27 cause=11 pc=bad_load
.expect_trap warp=28 cause=11 pc=bad_load
.expect_trap warp=29 cause=11 pc=bad_load
.expect_trap warp=30 cause=11 pc=bad_load
.expect_trap warp=31 cause=11 pc=bad_load
