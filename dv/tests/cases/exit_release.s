# nested divergence in which an EXIT releases one of two waiting barriers.
# B0 holds the warp, B1 lanes 0 to 15 and B2 lanes 16 to 31. Lanes 16 to 23
# wait at B2, lanes 0 to 3 and 4 to 7 wait at B1 at two different BSYNCs, and
# lanes 8 to 15 then exit. The EXIT releases B1 and not B2, so lanes 0 to 3 and
# 4 to 7 become runnable each at their own resume address, and they run after
# lanes 24 to 31, which the lane pointer reaches first. The groups take
# tickets from a word of the warp in the order they run.
.macro TICKET first
    LD r8, [r0 + 0x80]
    IADDI r8, r8, 1
    ISETPI.EQ p5, r1, \first
    @p5 ST r8, [r0 + 0x80]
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
    MOVI r5, 0
    MOVI r8, 0
    ISETPI.LT p0, r1, 16
    ISETPI.LT p1, r1, 8
    ISETPI.LT p2, r1, 24
    ISETPI.LT p3, r1, 4
    BSSY B0
    @!p0 BRA outer_high

    BSSY B1
    @p1 BRA low_wait
    IADDI r5, r5, 1
    EXIT
low_wait:
    @p3 BRA lowest_wait
    IADDI r5, r5, 2
    BSYNC B1
    TICKET 4
    IADDI r5, r5, 4
    BRA outer_join
lowest_wait:
    IADDI r5, r5, 32
    BSYNC B1
    TICKET 0
    IADDI r5, r5, 64
    BRA outer_join

outer_high:
    BSSY B2
    @p2 BRA high_wait
    TICKET 24
    IADDI r5, r5, 8
    BRA high_join
high_wait:
    IADDI r5, r5, 16
high_join:
    BSYNC B2
outer_join:
    BSYNC B0
    ST r5, [r2 + 0x100]
    ST r8, [r2 + 0x180]
    EXIT
.data 0x100c0080
    .word 0
.data 0x10220080
    .word 0
.text
.launch warp=12 entry=start regs=16
.launch warp=34 entry=start regs=16
.expect_mem addr=0x100c0080 value=3
.expect_mem addr=0x100c0100 value=96
.expect_mem addr=0x100c010c value=96
.expect_mem addr=0x100c0110 value=6
.expect_mem addr=0x100c011c value=6
.expect_mem addr=0x100c0120 value=0
.expect_mem addr=0x100c013c value=0
.expect_mem addr=0x100c0140 value=16
.expect_mem addr=0x100c015c value=16
.expect_mem addr=0x100c0160 value=8
.expect_mem addr=0x100c017c value=8
.expect_mem addr=0x100c0180 value=2
.expect_mem addr=0x100c0190 value=3
.expect_mem addr=0x100c01a0 value=0
.expect_mem addr=0x100c01c0 value=0
.expect_mem addr=0x100c01e0 value=1
.expect_mem addr=0x100c01fc value=1
.expect_mem addr=0x10220080 value=3
.expect_mem addr=0x10220100 value=96
.expect_mem addr=0x10220110 value=6
.expect_mem addr=0x10220160 value=8
.expect_exit warp=12
.expect_exit warp=34
