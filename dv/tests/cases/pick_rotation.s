# nine warps per partition run the same straight-line ALU and FMA code with no load, SFU
# result, branch or barrier, so the only demotion is the quantum one. The first eight
# launched take the eight active slots in launch order and the ninth waits. The warps are
# launched out of warp-number order, alternating between the partitions, and each
# partition's nine form one CTA.
.macro STEP
    IADDI r2, r0, 3
    XOR r3, r2, r1
    IMUL r4, r3, r2
    IADD r5, r4, r0
    SHLI r6, r1, 2
    IMAD r7, r5, r6, r3
    OR r8, r7, r6
    IADD r0, r8, r2
.endm
.org 0x100
start:
    S2R r0, laneid
    S2R r1, warpid
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    STEP
    EXIT
.launch warp=5 cta=256 barrier=0 cta_warps=9 entry=start regs=16
.launch warp=27 cta=257 barrier=1 cta_warps=9 entry=start regs=16
.launch warp=2 cta=256 barrier=0 cta_warps=9 entry=start regs=16
.launch warp=32 cta=257 barrier=1 cta_warps=9 entry=start regs=16
.launch warp=7 cta=256 barrier=0 cta_warps=9 entry=start regs=16
.launch warp=25 cta=257 barrier=1 cta_warps=9 entry=start regs=16
.launch warp=0 cta=256 barrier=0 cta_warps=9 entry=start regs=16
.launch warp=30 cta=257 barrier=1 cta_warps=9 entry=start regs=16
.launch warp=3 cta=256 barrier=0 cta_warps=9 entry=start regs=16
.launch warp=24 cta=257 barrier=1 cta_warps=9 entry=start regs=16
.launch warp=6 cta=256 barrier=0 cta_warps=9 entry=start regs=16
.launch warp=31 cta=257 barrier=1 cta_warps=9 entry=start regs=16
.launch warp=1 cta=256 barrier=0 cta_warps=9 entry=start regs=16
.launch warp=26 cta=257 barrier=1 cta_warps=9 entry=start regs=16
.launch warp=4 cta=256 barrier=0 cta_warps=9 entry=start regs=16
.launch warp=29 cta=257 barrier=1 cta_warps=9 entry=start regs=16
.launch warp=8 cta=256 barrier=0 cta_warps=9 entry=start regs=16
.launch warp=28 cta=257 barrier=1 cta_warps=9 entry=start regs=16
