# SYNC on an empty stack, and SYNC against the wrong reconvergence point
.org 0x100
underflow:
    SYNC underflow_next
underflow_next:
    EXIT
mismatch:
    SSY mismatch_join
    NOP
    SYNC mismatch_other
mismatch_other:
    EXIT
mismatch_join:
    EXIT
.launch warp=5 entry=underflow regs=4
.launch warp=29 entry=mismatch regs=4
.expect_trap warp=5 cause=6 pc=underflow
.expect_trap warp=29 cause=7 pc=mismatch+16
