# a code window whose limit is the second word of the last pair of a line.
# One warp runs from the start of the window through three lines, and the
# others start at each word of the last line before the limit.
.equ window_limit, 0x00300EB8

.org 0x00300E00
chain_entry:
    MOVI r6, 0
    IADDI r1, r6, 1
    IADDI r2, r1, 2
    IADDI r3, r2, 3
    IADDI r4, r3, 4
    IADDI r5, r4, 5
    IADDI r6, r5, 6
    IADDI r1, r6, 7
    IADDI r2, r1, 8
    IADDI r3, r2, 9
    IADDI r4, r3, 10
    IADDI r5, r4, 11
    MOVI r1, 21
    MOVI r2, 22
    MOVI r3, 23
    MOVI r4, 24
entry_80:
    MOVI r5, 25
entry_88:
    MOVI r6, 26
entry_90:
    MOVI r1, 27
entry_98:
    MOVI r2, 28
entry_a0:
    MOVI r3, 29
entry_a8:
    MOVI r4, 30
entry_b0:
    MOVI r5, 31
limit:
    EXIT
    MOVI r6, 32
    EXIT

.config code_limit=window_limit
.launch warp=1 entry=chain_entry regs=8
.launch warp=2 entry=entry_80 regs=8
.launch warp=3 entry=entry_88 regs=8
.launch warp=4 entry=entry_90 regs=8
.launch warp=5 entry=entry_98 regs=8
.launch warp=6 entry=entry_a0 regs=8
.launch warp=7 entry=entry_a8 regs=8
.launch warp=8 entry=entry_b0 regs=8
.launch warp=30 entry=chain_entry regs=8
.launch warp=31 entry=entry_a0 regs=8
.launch warp=32 entry=entry_b0 regs=8
.launch warp=1 entry=chain_entry regs=8
.launch warp=8 entry=entry_b0 regs=8
.launch warp=30 entry=chain_entry regs=8
.expect_trap warp=1 cause=3 pc=limit
.expect_trap warp=2 cause=3 pc=limit
.expect_trap warp=3 cause=3 pc=limit
.expect_trap warp=4 cause=3 pc=limit
.expect_trap warp=5 cause=3 pc=limit
.expect_trap warp=6 cause=3 pc=limit
.expect_trap warp=7 cause=3 pc=limit
.expect_trap warp=8 cause=3 pc=limit
.expect_trap warp=30 cause=3 pc=limit
.expect_trap warp=31 cause=3 pc=limit
.expect_trap warp=32 cause=3 pc=limit
