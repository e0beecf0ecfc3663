# with WATCHDOG at 0 or 1 a warp traps before its first issue, and the record names its start PC.
# Warps 5, 6, 29 and 30 are the first in their slots since reset. Warps 2, 3, 26 and 27 first run a
# program elsewhere under the reset limit and are then launched again at a far PC.
.config watchdog=0 timing_traps=0x1000 expect_timing=1

.org 0x100000
work:
    S2R r1, laneid
    MOVI r2, 0
    MOVI r3, 6
loop:
    IADD r2, r2, r1
    IADDI r3, r3, -1
    ISETPI.NE p0, r3, 0
    @p0 BRA loop
    IADDI r2, r2, 1
    IADDI r2, r2, 2
    IADDI r2, r2, 3
    IADDI r2, r2, 4
    IADDI r2, r2, 5
    IADDI r2, r2, 6
    IADDI r2, r2, 7
    IADDI r2, r2, 8
    IADDI r2, r2, 9
    IADDI r2, r2, 10
    IADDI r2, r2, 11
    IADDI r2, r2, 12
    EXIT

.macro FAR name, addr
.org \addr
\name:
    MOVI r1, 1
    EXIT
.endm

    FAR far5, 0x1011b0
    FAR far29, 0x102230
    FAR far6, 0x1032b8
    FAR far30, 0x104340
    FAR far2, 0x1053c8
    FAR far26, 0x106450
    FAR far3, 0x1074d8
    FAR far27, 0x108560

.launch warp=5 entry=far5 regs=4
.launch warp=29 entry=far29 regs=4
.launch warp=6 entry=far6 regs=4 watchdog=1
.launch warp=30 entry=far30 regs=4
.launch warp=2 entry=work regs=4 watchdog=0xffffff
.launch warp=3 entry=work regs=4
.launch warp=26 entry=work regs=4
.launch warp=27 entry=work regs=4
.launch warp=2 entry=far2 regs=4 watchdog=0
.launch warp=26 entry=far26 regs=4
.launch warp=3 entry=far3 regs=4 watchdog=1
.launch warp=27 entry=far27 regs=4
.expect_exit warp=2
.expect_exit warp=3
.expect_exit warp=26
.expect_exit warp=27
.expect_trap warp=5 cause=12 pc=far5
.expect_trap warp=29 cause=12 pc=far29
.expect_trap warp=6 cause=12 pc=far6
.expect_trap warp=30 cause=12 pc=far30
.expect_trap warp=2 cause=12 pc=far2
.expect_trap warp=26 cause=12 pc=far26
.expect_trap warp=3 cause=12 pc=far3
.expect_trap warp=27 cause=12 pc=far27
