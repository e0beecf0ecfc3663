# seven values with near next uses are live at once, more than the six cache
# entries of a warp, so dirty entries are evicted while the collectors of
# sixteen warps read registers of the same banks.
.config expect_evictions=1
.org 0x100
start:
    S2R r0, laneid
    MOVI r20, 0
round:
    IADDI r1, r0, 1
    IADDI r2, r0, 2
    IADDI r3, r0, 3
    IADDI r4, r0, 4
    IADDI r5, r0, 5
    IADDI r6, r0, 6
    IADDI r7, r0, 7
    IADD r8, r1, r5
    IADD r9, r2, r6
    IADD r10, r3, r7
    IADD r11, r4, r8
    IADD r12, r1, r9
    IADD r13, r5, r10
    IMAD r14, r6, r11, r12
    IMAD r15, r7, r13, r2
    IADD r16, r14, r15
    IADD r0, r16, r3
    ANDI r0, r0, 31
    IADDI r20, r20, 1
    ISETPI.LT p0, r20, 20
    @p0 BRA round
    EXIT
.launch warp=0 count=8 entry=start regs=24
.launch warp=24 count=8 entry=start regs=24
