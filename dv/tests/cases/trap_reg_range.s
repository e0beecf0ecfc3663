# a source register at the warp's register count traps with register range
.org 0x100
start:
    MOVI r1, 1
    MOVI r7, 2
    IADD r3, r1, r8
    EXIT
.launch warp=1 entry=start regs=8
.expect_trap warp=1 cause=2 pc=start+16
