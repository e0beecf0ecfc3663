# indirect branches out of the code window and to a misaligned PC
.org 0x100
start:
    LI r1, 0x9000
    BRX r1
    EXIT
misaligned:
    LI r1, target+4
    BRX r1
target:
    EXIT
.config code_base=0x100 code_limit=0x8000
.launch warp=2 entry=start regs=8
.launch warp=3 entry=misaligned regs=8
.expect_trap warp=2 cause=3 pc=0x9000
.expect_trap warp=3 cause=4 pc=target+4
