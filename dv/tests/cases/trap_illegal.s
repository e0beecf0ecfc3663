# a nonzero reserved field traps with illegal encoding; the older store retires
.org 0x100
start:
    MOVI r1, 7
    LI r2, 0x10000000
    ST r1, [r2 + 0]
    .dword 0x0100000000000710
    ST r1, [r2 + 4]
    EXIT
.launch warp=0 entry=start regs=8
.expect_trap warp=0 cause=1 pc=start+32
.expect_mem addr=0x10000000 value=7
.expect_mem addr=0x10000004 value=0
