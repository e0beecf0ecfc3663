# one warp per partition, with the RFC off so that every result writes its bank. An FFMA
# to r4 and an IADD to r8 (both bank 0) are issued so that their results can arrive in
# one cycle and meet at bank 0. The instruction behind them reads r4, and the one behind
# that is independent, so the dependent can be picked on the early wake-up, cancelled at
# its select while r4 waits for the bank, and must still issue once r4 is written. The
# loop runs the pair with zero, one and two instructions between them to meet the
# results in one cycle whatever the issue spacing is.
.config rfc=0
.org 0x100
start:
    S2R r1, laneid
    IADDI r2, r1, 3
    I2F r5, r1
    I2F r6, r2
    MOVI r7, 0x3f80
    SHLI r7, r7, 16
    MOVI r15, 0
loop:
    FFMA r4, r5, r6, r7
    IADD r8, r1, r2
    IADD r12, r4, r1
    MOVI r20, 5
    FFMA r4, r5, r6, r7
    IADDI r9, r1, 1
    IADD r8, r1, r2
    IADD r12, r4, r1
    MOVI r20, 6
    FFMA r4, r5, r6, r7
    IADDI r9, r1, 2
    IADDI r10, r1, 3
    IADD r8, r1, r2
    IADD r12, r4, r1
    MOVI r20, 7
    IADD r13, r12, r8
    IADDI r15, r15, 1
    ISETPI.LT p0, r15, 30
    @p0 BRA loop
    EXIT
.launch warp=0 entry=start regs=24
.launch warp=24 entry=start regs=24
