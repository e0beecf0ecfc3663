# a CTA of two warps with one launched times out at its barrier, and a warp
# that waits on a load longer than the watchdog limit is trapped
.org 0x100
alone:
    BAR
    EXIT
waiting:
    LI r1, 0x10000000
    S2R r2, warpid
    SHLI r2, r2, 16
    IADD r1, r1, r2
    LD r3, [r1 + 0]
    IADD r4, r3, r3
    LD r3, [r1 + 4]
    IADD r4, r3, r4
    EXIT
.config watchdog=0x10 bar_timeout=0x200 timing_traps=0x1400
.launch warp=23 entry=alone regs=4 cta=0x90 barrier=9 cta_warps=2
.launch warp=47 entry=waiting regs=8
