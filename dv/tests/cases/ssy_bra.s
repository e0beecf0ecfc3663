# a reconvergence push directly followed by a divergent branch on a predicate written long
# before, and two NOPs in a row, repeated in a loop: nothing behind a control instruction
# may issue before the stack unit has completed it.
.org 0x100
start:
    S2R r1, laneid
    ANDI r4, r1, 1
    ISETPI.EQ p0, r4, 1
    MOVI r3, 0
    MOVI r15, 0
loop:
    SSY join
    @p0 BRA odd
    IADDI r3, r3, 1
    SYNC join
odd:
    IADDI r3, r3, 2
    SYNC join
join:
    NOP
    NOP
    IADDI r15, r15, 1
    ISETPI.LT p1, r15, 12
    @p1 BRA loop
    EXIT
.launch warp=0 count=3 entry=start regs=8
.launch warp=24 count=3 entry=start regs=8
