# a convergence barrier set directly before a divergent branch on a predicate written long
# before, and two NOPs in a row, repeated in a loop: nothing behind a control instruction
# may issue before the SIMT unit has completed it.
.org 0x100
start:
    S2R r1, laneid
    ANDI r4, r1, 1
    ISETPI.EQ p0, r4, 1
    MOVI r3, 0
    MOVI r15, 0
loop:
    BSSY B0
    @p0 BRA odd
    IADDI r3, r3, 1
    BRA join
odd:
    IADDI r3, r3, 2
join:
    BSYNC B0
    NOP
    NOP
    IADDI r15, r15, 1
    ISETPI.LT p1, r15, 12
    @p1 BRA loop
    EXIT
.launch warp=0 count=3 entry=start regs=16
.launch warp=24 count=3 entry=start regs=16
.expect_exit warp=0
.expect_exit warp=2
.expect_exit warp=24
.expect_exit warp=26
