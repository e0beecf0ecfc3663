# every warp loads from outside its window and then streams seven SFU instructions that do
# not depend on the load. At half rate the SFU is busy for eight cycles after each half, so
# when the poisoned result arrives a younger SFU instruction of the warp has often sent its
# low half and not its high half, and the high half must still be sent. The warps are
# launched far apart, so each has the SFU to itself.
.org 0x100
start:
    S2R r1, laneid
    I2F r1, r1
    LI r0, 0x30000000
bad_load:
    LD r2, [r0 + 0]
    SIN r3, r1
    COS r4, r1
    EX2 r5, r1
    SIN r6, r1
    COS r7, r1
    EX2 r8, r1
    SIN r9, r1
    EXIT
.launch warp=0 count=3 cta=64 barrier=0 cta_warps=3 entry=start regs=16
.launch warp=3 count=3 cta=65 barrier=1 cta_warps=3 entry=start regs=16
.launch warp=6 count=3 cta=66 barrier=2 cta_warps=3 entry=start regs=16
.launch warp=9 count=3 cta=67 barrier=3 cta_warps=3 entry=start regs=16
.launch warp=12 count=3 cta=68 barrier=4 cta_warps=3 entry=start regs=16
.launch warp=15 count=3 cta=69 barrier=5 cta_warps=3 entry=start regs=16
.launch warp=18 count=3 cta=70 barrier=6 cta_warps=3 entry=start regs=16
.launch warp=21 count=3 cta=71 barrier=7 cta_warps=3 entry=start regs=16
.launch warp=24 count=3 cta=72 barrier=8 cta_warps=3 entry=start regs=16
.launch warp=27 count=3 cta=73 barrier=9 cta_warps=3 entry=start regs=16
.launch warp=30 count=3 cta=74 barrier=10 cta_warps=3 entry=start regs=16
.launch warp=33 count=3 cta=75 barrier=11 cta_warps=3 entry=start regs=16
.launch warp=36 count=3 cta=76 barrier=12 cta_warps=3 entry=start regs=16
.launch warp=39 count=3 cta=77 barrier=13 cta_warps=3 entry=start regs=16
.launch warp=42 count=3 cta=78 barrier=14 cta_warps=3 entry=start regs=16
.launch warp=45 count=3 cta=79 barrier=15 cta_warps=3 entry=start regs=16
.expect_trap warp=0 cause=11 pc=bad_load
.expect_trap warp=1 cause=11 pc=bad_load
.expect_trap warp=2 cause=11 pc=bad_load
.expect_trap warp=3 cause=11 pc=bad_load
.expect_trap warp=4 cause=11 pc=bad_load
.expect_trap warp=5 cause=11 pc=bad_load
.expect_trap warp=6 cause=11 pc=bad_load
.expect_trap warp=7 cause=11 pc=bad_load
.expect_trap warp=8 cause=11 pc=bad_load
.expect_trap warp=9 cause=11 pc=bad_load
.expect_trap warp=10 cause=11 pc=bad_load
.expect_trap warp=11 cause=11 pc=bad_load
.expect_trap warp=12 cause=11 pc=bad_load
.expect_trap warp=13 cause=11 pc=bad_load
.expect_trap warp=14 cause=11 pc=bad_load
.expect_trap warp=15 cause=11 pc=bad_load
.expect_trap warp=16 cause=11 pc=bad_load
.expect_trap warp=17 cause=11 pc=bad_load
.expect_trap warp=18 cause=11 pc=bad_load
.expect_trap warp=19 cause=11 pc=bad_load
.expect_trap warp=20 cause=11 pc=bad_load
.expect_trap warp=21 cause=11 pc=bad_load
.expect_trap warp=22 cause=11 pc=bad_load
.expect_trap warp=23 cause=11 pc=bad_load
.expect_trap warp=24 cause=11 pc=bad_load
.expect_trap warp=25 cause=11 pc=bad_load
.expect_trap warp=26 cause=11 pc=bad_load
.expect_trap warp=27 cause=11 pc=bad_load
.expect_trap warp=28 cause=11 pc=bad_load
.expect_trap warp=29 cause=11 pc=bad_load
.expect_trap warp=30 cause=11 pc=bad_load
.expect_trap warp=31 cause=11 pc=bad_load
.expect_trap warp=32 cause=11 pc=bad_load
.expect_trap warp=33 cause=11 pc=bad_load
.expect_trap warp=34 cause=11 pc=bad_load
.expect_trap warp=35 cause=11 pc=bad_load
.expect_trap warp=36 cause=11 pc=bad_load
.expect_trap warp=37 cause=11 pc=bad_load
.expect_trap warp=38 cause=11 pc=bad_load
.expect_trap warp=39 cause=11 pc=bad_load
.expect_trap warp=40 cause=11 pc=bad_load
.expect_trap warp=41 cause=11 pc=bad_load
.expect_trap warp=42 cause=11 pc=bad_load
.expect_trap warp=43 cause=11 pc=bad_load
.expect_trap warp=44 cause=11 pc=bad_load
.expect_trap warp=45 cause=11 pc=bad_load
.expect_trap warp=46 cause=11 pc=bad_load
.expect_trap warp=47 cause=11 pc=bad_load
