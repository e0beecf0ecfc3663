# four warps of one CTA across both partitions: each stores, waits at the
# barrier, then reads its neighbour's word from the shared area
.org 0x100
start:
    LI r0, 0x18000000
    S2R r1, warpid
    ANDI r1, r1, 3
    SHLI r2, r1, 2
    IADD r2, r2, r0
    IADDI r3, r1, 0x50
    ST r3, [r2 + 0]
    BAR
    IADDI r4, r1, 1
    ANDI r4, r4, 3
    SHLI r4, r4, 2
    IADD r4, r4, r0
    LD r5, [r4 + 0]
    ST r5, [r2 + 0x40]
    BAR
    EXIT
.launch warp=20 entry=start regs=8 cta=0x77 barrier=5 cta_warps=4
.launch warp=21 entry=start regs=8 cta=0x77 barrier=5 cta_warps=4
.launch warp=26 entry=start regs=8 cta=0x77 barrier=5 cta_warps=4
.launch warp=27 entry=start regs=8 cta=0x77 barrier=5 cta_warps=4
.window warp=20 base=0x18000000 limit=0x18000100
.window warp=21 base=0x18000000 limit=0x18000100
.window warp=26 base=0x18000000 limit=0x18000100
.window warp=27 base=0x18000000 limit=0x18000100
.expect_mem addr=0x18000040 value=0x51
.expect_mem addr=0x18000044 value=0x52
.expect_mem addr=0x18000048 value=0x53
.expect_mem addr=0x1800004c value=0x50
