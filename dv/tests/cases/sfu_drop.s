# the warps of partition 0 load from outside their window and then stream SFU
# instructions, and the warps of partition 1 stream SFU instructions beside them.
# The poisoned result of a warp is held until the warp issues an SFU instruction
# while the port stays closed after the previous transfer, and is then returned
# so that the fault is seen three cycles after that issue. The instruction has
# reached its collector by then and must be withdrawn. A media instruction in
# the warm-up loop gives every shared port a dispatch to time.
.config lsu_min=24 lsu_max=48 port_bound=8 expect_sfu_drop=1 aim_sfu=1
.org 0x100
start:
    S2R r2, laneid
    I2F r5, r2
    S2R r1, warpid
    ISETPI.LT p1, r1, 24
    LI r9, 0x10000000
    SHLI r1, r1, 16
    IADD r9, r9, r1
    @p1 MOVI r9, 0
    MOVI r15, 0
warm:
    SIN r7, r5
    VADD8 r8, r2, r2
    IADDI r15, r15, 1
    ISETPI.LT p0, r15, 3
    @p0 BRA warm
fault:
    LD r4, [r9 + 0]
    SIN r16, r5
    COS r17, r5
    EX2 r18, r5
    SIN r19, r5
    COS r20, r5
    EX2 r21, r5
    SIN r22, r5
    COS r23, r5
    EX2 r24, r5
    SIN r25, r5
    COS r26, r5
    EX2 r27, r5
    SIN r28, r5
    COS r29, r5
    EX2 r30, r5
    SIN r31, r5
    COS r16, r5
    EX2 r17, r5
    SIN r18, r5
    COS r19, r5
    EX2 r20, r5
    SIN r21, r5
    COS r22, r5
    EX2 r23, r5
    SIN r24, r5
    COS r25, r5
    EX2 r26, r5
    SIN r27, r5
    COS r28, r5
    EX2 r29, r5
    SIN r30, r5
    COS r31, r5
    EX2 r16, r5
    SIN r17, r5
    COS r18, r5
    EX2 r19, r5
    SIN r20, r5
    COS r21, r5
    EX2 r22, r5
    SIN r23, r5
    EXIT
.launch warp=0 count=8 cta=64 barrier=0 cta_warps=8 entry=start regs=32
.launch warp=24 count=8 cta=65 barrier=1 cta_warps=8 entry=start regs=32
.expect_trap warp=0 cause=11 pc=fault
.expect_trap warp=7 cause=11 pc=fault
.expect_exit warp=24
.expect_exit warp=31
