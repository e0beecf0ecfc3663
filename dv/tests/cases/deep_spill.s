# nesting twenty deep spills the stack; a divergent branch at full depth runs
# while a load of the same warp is in flight, and every level reconverges
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    ST r1, [r2 + 0x300]
    MOVI r6, 0
    SSY j20
    SSY j19
    SSY j18
    SSY j17
    SSY j16
    SSY j15
    SSY j14
    SSY j13
    SSY j12
    SSY j11
    SSY j10
    SSY j9
    SSY j8
    SSY j7
    SSY j6
    SSY j5
    SSY j4
    SSY j3
    SSY j2
    SSY j1
    LD r3, [r2 + 0x300]
    ANDI r4, r1, 1
    ISETPI.EQ p0, r4, 1
    SSY j0
    @p0 BRA odd
    IADDI r6, r6, 1
    SYNC j0
odd:
    IADDI r6, r6, 2
    SYNC j0
j0:
    SYNC j1
j1:
    IADDI r6, r6, 4
    SYNC j2
j2:
    SYNC j3
j3:
    SYNC j4
j4:
    SYNC j5
j5:
    SYNC j6
j6:
    SYNC j7
j7:
    SYNC j8
j8:
    SYNC j9
j9:
    SYNC j10
j10:
    SYNC j11
j11:
    SYNC j12
j12:
    SYNC j13
j13:
    SYNC j14
j14:
    SYNC j15
j15:
    SYNC j16
j16:
    SYNC j17
j17:
    SYNC j18
j18:
    SYNC j19
j19:
    SYNC j20
j20:
    IADD r6, r6, r3
    ST r6, [r2 + 0x380]
    EXIT
.launch warp=18 entry=start regs=8
.launch warp=42 entry=start regs=8 mask=0x00ff00ff
.expect_mem addr=0x10120380 value=5
.expect_mem addr=0x10120384 value=7
.expect_mem addr=0x101203fc value=37
.expect_exit warp=18
.expect_exit warp=42
