# warp 5 stores to a word it shares with warp 29 of its CTA while its long
# load is outstanding, and then waits on that load until the watchdog traps
# it; the store was presented, so it is still performed. Warp 29 waits at the
# CTA barrier and may leave it only once warp 5 has drained, so its own store
# to the shared word lands last
.config watchdog=96 timing_traps=0x1000 expect_timing=1 lsu_min=150 lsu_max=200
.org 0x100
first:
    LI r0, 0x18000000
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    IADDI r3, r1, 0x500
    LD r4, [r2 + 0x80]
    ST r3, [r2 + 0]
    ST r3, [r2 + 0x100]
    IADD r5, r4, r4
    BAR
    EXIT
second:
    LI r0, 0x18000000
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    IADDI r3, r1, 0x700
    BAR
    ST r3, [r2 + 0]
    EXIT
.launch warp=5 entry=first regs=8 cta=0x55 barrier=3 cta_warps=2
.launch warp=29 entry=second regs=8 cta=0x55 barrier=3 cta_warps=2
.window warp=5 base=0x18000000 limit=0x18000200
.window warp=29 base=0x18000000 limit=0x18000200
.expect_mem addr=0x18000000 value=0x700
.expect_mem addr=0x1800007c value=0x71f
.expect_mem addr=0x18000100 value=0x500
.expect_mem addr=0x1800017c value=0x51f
.expect_exit warp=29
