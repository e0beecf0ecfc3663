# YIELD in the first and in the second word of a 16-byte pair. The whole warp
# yields first, with no other lane runnable, so it selects itself again. Then
# two groups yield to each other in turn, and each time a group runs it takes a
# ticket from a word of the warp and shifts it into r6, so the low lanes end
# with tickets 1 and 3 and the high lanes with 2 and 4.
.macro TICKET first
    LD r8, [r0 + 0x80]
    IADDI r8, r8, 1
    ISETPI.EQ p5, r1, \first
    @p5 ST r8, [r0 + 0x80]
    SHLI r6, r6, 4
    OR r6, r6, r8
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
    MOVI r6, 0
    ISETPI.LT p0, r1, 16
    BRA single

.org 0x200
single:
    YIELD
    YIELD
    BSSY B0
    @p0 BRA low
    BRA high

.org 0x300
low:
    YIELD
    TICKET 0
    YIELD
    TICKET 0
    BRA join

.org 0x408
high:
    YIELD
    TICKET 16
    YIELD
    TICKET 16
    BRA join

.org 0x500
join:
    BSYNC B0
    ST r6, [r2 + 0x100]
    EXIT
.data 0x10050080
    .word 0
.data 0x101d0080
    .word 0
.text
.launch warp=5 entry=start regs=16
.launch warp=29 entry=start regs=16 mask=0x0f0f0f0f
.expect_mem addr=0x10050080 value=4
.expect_mem addr=0x10050100 value=0x13
.expect_mem addr=0x1005013c value=0x13
.expect_mem addr=0x10050140 value=0x24
.expect_mem addr=0x1005017c value=0x24
.expect_mem addr=0x101d0080 value=4
.expect_mem addr=0x101d0100 value=0x13
.expect_mem addr=0x101d0110 value=0
.expect_mem addr=0x101d0120 value=0x13
.expect_mem addr=0x101d0140 value=0x24
.expect_mem addr=0x101d016c value=0x24
.expect_mem addr=0x101d017c value=0
.expect_exit warp=5
.expect_exit warp=29
