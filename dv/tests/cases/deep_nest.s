# fifteen convergence barriers nested one inside the other, with lanes leaving
# at every level for that level's join; the lanes left at the bottom diverge
# once more while a load of the warp is in flight, and every level reconverges
.macro LEVEL k
    BSSY B\k
    ISETPI.LE p0, r1, \k
    @p0 BRA stop\k
    IADDI r6, r6, 1
.endm

.macro JOIN k
stop\k:
    BSYNC B\k
    IADD r6, r6, r8
.endm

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
    MOVI r7, 0
    LI r8, 0x10000
    LEVEL 0
    LEVEL 1
    LEVEL 2
    LEVEL 3
    LEVEL 4
    LEVEL 5
    LEVEL 6
    LEVEL 7
    LEVEL 8
    LEVEL 9
    LEVEL 10
    LEVEL 11
    LEVEL 12
    LEVEL 13
    LEVEL 14

    LD r7, [r2 + 0x300]
    ANDI r4, r1, 1
    ISETPI.EQ p1, r4, 1
    BSSY B15
    @p1 BRA odd
    IADDI r6, r6, 0x1000
    BRA bottom
odd:
    IADDI r6, r6, 0x2000
bottom:
    BSYNC B15

    JOIN 14
    JOIN 13
    JOIN 12
    JOIN 11
    JOIN 10
    JOIN 9
    JOIN 8
    JOIN 7
    JOIN 6
    JOIN 5
    JOIN 4
    JOIN 3
    JOIN 2
    JOIN 1
    JOIN 0
    IADD r6, r6, r7
    ST r6, [r2 + 0x380]
    EXIT
.launch warp=18 entry=start regs=16
.launch warp=42 entry=start regs=16 mask=0x00ff00ff
.expect_mem addr=0x10120380 value=0x10000
.expect_mem addr=0x10120384 value=0x20001
.expect_mem addr=0x101203b8 value=0xf000e
.expect_mem addr=0x101203bc value=0xf201e
.expect_mem addr=0x101203c0 value=0xf101f
.expect_mem addr=0x101203fc value=0xf202e
.expect_mem addr=0x102a0380 value=0x10000
.expect_mem addr=0x102a039c value=0x80007
.expect_mem addr=0x102a03a0 value=0
.expect_mem addr=0x102a03c0 value=0xf101f
.expect_mem addr=0x102a03dc value=0xf2026
.expect_mem addr=0x102a03e0 value=0
.expect_exit warp=18
.expect_exit warp=42
