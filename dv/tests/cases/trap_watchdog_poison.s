# an older access of the warp faults, a good store behind it is presented before the poisoned
# result, and that result returns only after the watchdog has trapped the warp. The record
# names the watchdog, but the store was presented after a poisoned access, so it must write
# nothing. In warps 6 and 30 the load has a misaligned lane, and in warps 7 and 31 a store is
# answered with poison, at half rate in its high half.
.config watchdog=96 timing_traps=0x1000 expect_timing=1 lsu_min=150 lsu_max=200
.poison warp=7 access=1 half=1 latency=300
.poison warp=31 access=1 half=1 latency=300
.org 0x100

.macro BASE
    LI r1, 0x10000000
    S2R r2, warpid
    SHLI r2, r2, 16
    IADD r1, r1, r2
    S2R r2, laneid
    SHLI r3, r2, 2
    IADD r1, r1, r3
    IADDI r4, r2, 0x66
.endm

bad_load:
    BASE
    MOV r5, r1
    ISETPI.EQ p1, r2, 9
    @p1 IADDI r5, r5, 1
    LD r6, [r5 + 0x100]
    ST r4, [r1 + 0x200]
    IADD r7, r6, r6
    EXIT

bad_store:
    BASE
    LD r6, [r1 + 0x100]
    ST r4, [r1 + 0x180]
    ST r4, [r1 + 0x200]
    IADD r7, r6, r6
    EXIT

.launch warp=6 entry=bad_load regs=8
.launch warp=30 entry=bad_load regs=8
.launch warp=7 entry=bad_store regs=8
.launch warp=31 entry=bad_store regs=8
.expect_mem addr=0x10060200 value=0
.expect_mem addr=0x101e027c value=0
.expect_mem addr=0x10070200 value=0
.expect_mem addr=0x101f027c value=0
