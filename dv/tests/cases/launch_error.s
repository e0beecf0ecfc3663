# launches that fail their checks queue a record and run nothing
.org 0x100
start:
    EXIT
.launch warp=9 entry=start regs=0
.launch warp=10 entry=start regs=8 mask=0
.launch warp=11 entry=start regs=8 reg_base=1020
.launch warp=13 entry=start regs=8 cta_warps=0
.launch warp=14 entry=start regs=8 cta=0x40 barrier=3 cta_warps=2
.launch warp=15 entry=start regs=8 cta=0x41 barrier=3 cta_warps=1
.expect_trap warp=9 cause=13 pc=start
.expect_trap warp=10 cause=13 pc=start
.expect_trap warp=11 cause=13 pc=start
.expect_trap warp=13 cause=13 pc=start
.expect_trap warp=15 cause=13 pc=start
