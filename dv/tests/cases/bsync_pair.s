# a BSYNC that waits, in the first and in the second word of a 16-byte pair.
# In the first region the low lanes wait in the first word and the high lanes
# release them at the same BSYNC, and in the second the high lanes wait in the
# second word. In the third the low lanes wait at a BSYNC in the first word and
# the high lanes release them at another in the second word, after which every
# lane continues behind the releasing BSYNC, so the store behind the waiting one
# never runs. Each group takes a ticket when it runs and shifts it into r6.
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
    MOVI r9, 0x5a
    ISETPI.LT p0, r1, 16
    BRA first_word

.org 0x200
first_word:
    BSSY B0
    @p0 BRA first_low
    TICKET 16
    BRA first_join
first_low:
    TICKET 0
    BRA first_join
.org 0x300
first_join:
    BSYNC B0
    BRA second_word

.org 0x400
second_word:
    BSSY B1
    @!p0 BRA second_high
    TICKET 0
    BRA second_join
second_high:
    TICKET 16
    BRA second_join
.org 0x508
second_join:
    BSYNC B1
    BRA two_sites

.org 0x600
two_sites:
    BSSY B2
    @p0 BRA sites_low
    TICKET 16
    BRA sites_high_join
sites_low:
    TICKET 0
    BRA sites_low_join
.org 0x700
sites_low_join:
    BSYNC B2
    ST r9, [r2 + 0x200]
    EXIT
.org 0x808
sites_high_join:
    BSYNC B2
    ST r6, [r2 + 0x100]
    EXIT
.data 0x10060080
    .word 0
.data 0x10200080
    .word 0
.text
.launch warp=6 entry=start regs=16
.launch warp=32 entry=start regs=16 mask=0x800f000f
.expect_mem addr=0x10060080 value=6
.expect_mem addr=0x10060100 value=0x145
.expect_mem addr=0x1006013c value=0x145
.expect_mem addr=0x10060140 value=0x236
.expect_mem addr=0x1006017c value=0x236
.expect_mem addr=0x10060200 value=0
.expect_mem addr=0x1006027c value=0
.expect_mem addr=0x10200080 value=6
.expect_mem addr=0x10200100 value=0x145
.expect_mem addr=0x10200110 value=0
.expect_mem addr=0x1020014c value=0x236
.expect_mem addr=0x10200150 value=0
.expect_mem addr=0x1020017c value=0x236
.expect_mem addr=0x10200200 value=0
.expect_mem addr=0x1020027c value=0
.expect_exit warp=6
.expect_exit warp=32
