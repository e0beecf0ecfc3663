# warp 6 exits with its misaligned load still outstanding, so its exit event
# comes before the poisoned result and the kill that follows it. The warp is
# counted at the CTA barrier once, on the exit event. Warp 33 reaches the
# barrier only after the exit record of warp 6, through three dependent
# loads, and must be released by its own arrival
.config lsu_min=40 lsu_max=40
.org 0x100
first:
    LI r1, 0x18000002
fault:
    LD r2, [r1 + 0]
    EXIT
second:
    LI r0, 0x18000000
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    LD r3, [r2 + 0]
    ANDI r3, r3, 0
    IADD r4, r2, r3
    LD r5, [r4 + 0x80]
    ANDI r5, r5, 0
    IADD r4, r4, r5
    LD r6, [r4 + 0x100]
    ANDI r6, r6, 0
    IADD r4, r4, r6
    BAR
    IADDI r7, r1, 0x900
    ST r7, [r4 + 0x200]
    EXIT
.launch warp=6 entry=first regs=8 cta=0x66 barrier=9 cta_warps=2
.launch warp=33 entry=second regs=8 cta=0x66 barrier=9 cta_warps=2
.window warp=6 base=0x18000000 limit=0x18000400
.window warp=33 base=0x18000000 limit=0x18000400
.expect_trap warp=6 cause=11 pc=fault
.expect_mem addr=0x18000200 value=0x900
.expect_mem addr=0x1800027c value=0x91f
.expect_exit warp=33
