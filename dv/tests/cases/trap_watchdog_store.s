# a store is presented while an older load is outstanding, and an instruction
# that reads the load waits longer than the watchdog limit; the watchdog
# squashes the store, which the memory system still performs
.config watchdog=96 timing_traps=0x1000 expect_timing=1 lsu_min=150 lsu_max=200
.org 0x100
start:
    LI r1, 0x10000000
    S2R r2, warpid
    SHLI r2, r2, 16
    IADD r1, r1, r2
    S2R r2, laneid
    SHLI r3, r2, 2
    IADD r1, r1, r3
    IADDI r4, r2, 0x55
    LD r5, [r1 + 0x100]
    ST r4, [r1 + 0x200]
    IADD r6, r5, r5
    EXIT
.launch warp=6 entry=start regs=8
.launch warp=30 entry=start regs=8
.expect_mem addr=0x10060200 value=0x55
.expect_mem addr=0x1006027c value=0x74
.expect_mem addr=0x101e0200 value=0x55
