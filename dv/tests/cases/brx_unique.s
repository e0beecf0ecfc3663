# BRX with one, two and 32 unique targets. Each unique target runs as a group
# of its own, first the target of the lowest lane and then the others by the
# lane pointer. The switches of a divergent branch and of the two targets leave
# the pointer at lane 18, so with one target a lane the groups run in the lane
# order 0, 18 to 31, 1 to 17, and each takes a ticket from a word of the warp.
.equ cases, 0x1000
.equ CASE_BYTES, 64

.macro CASE k
.org cases + CASE_BYTES * \k
    LD r8, [r0 + 0x80]
    IADDI r8, r8, 1
    ST r8, [r0 + 0x80]
    IADDI r5, r5, 32
    BRA all_join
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

    LI r6, one
    BRX r6
    IADDI r5, r5, 0x1000
one:
    IADDI r5, r5, 1

    ISETPI.LT p0, r1, 16
    BSSY B0
    @p0 BRA pointer_low
    IADDI r5, r5, 2
    BRA pointer_join
pointer_low:
    IADDI r5, r5, 4
pointer_join:
    BSYNC B0

    ANDI r7, r1, 1
    SHLI r7, r7, 4
    LI r6, two_even
    IADD r6, r6, r7
    BSSY B1
    BRX r6
two_even:
    IADDI r5, r5, 8
    BRA two_join
two_odd:
    IADDI r5, r5, 16
two_join:
    BSYNC B1

    SHLI r7, r1, 6
    LI r6, cases
    IADD r6, r6, r7
    BSSY B2
    BRX r6
    CASE 0
    CASE 1
    CASE 2
    CASE 3
    CASE 4
    CASE 5
    CASE 6
    CASE 7
    CASE 8
    CASE 9
    CASE 10
    CASE 11
    CASE 12
    CASE 13
    CASE 14
    CASE 15
    CASE 16
    CASE 17
    CASE 18
    CASE 19
    CASE 20
    CASE 21
    CASE 22
    CASE 23
    CASE 24
    CASE 25
    CASE 26
    CASE 27
    CASE 28
    CASE 29
    CASE 30
    CASE 31
.org cases + CASE_BYTES * 32
all_join:
    BSYNC B2
    ST r5, [r2 + 0x100]
    ST r8, [r2 + 0x180]
    EXIT
.data 0x100a0080
    .word 0
.data 0x10260080
    .word 0
.text
.launch warp=10 entry=start regs=16
.launch warp=38 entry=start regs=16
.expect_mem addr=0x100a0080 value=32
.expect_mem addr=0x100a0100 value=45
.expect_mem addr=0x100a0104 value=53
.expect_mem addr=0x100a013c value=53
.expect_mem addr=0x100a0140 value=43
.expect_mem addr=0x100a017c value=51
.expect_mem addr=0x100a0180 value=1
.expect_mem addr=0x100a0184 value=16
.expect_mem addr=0x100a01a0 value=23
.expect_mem addr=0x100a01c4 value=32
.expect_mem addr=0x100a01c8 value=2
.expect_mem addr=0x100a01fc value=15
.expect_mem addr=0x10260080 value=32
.expect_mem addr=0x10260180 value=1
.expect_mem addr=0x102601c4 value=32
.expect_mem addr=0x102601c8 value=2
.expect_exit warp=10
.expect_exit warp=38
