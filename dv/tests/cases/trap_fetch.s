# a branch into a line that the instruction cache answers with an error
.org 0x100
start:
    MOVI r1, 3
    BRA far
.org 0x2000
far:
    MOVI r2, 4
    EXIT
.fetch_error base=0x2000 limit=0x2040
.launch warp=4 entry=start regs=8
.expect_trap warp=4 cause=5 pc=far
