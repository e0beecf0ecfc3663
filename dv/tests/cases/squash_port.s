# odd warps of both partitions load from outside their window and then stream
# instructions to every port, so younger instructions sit in collectors,
# dispatch registers and shared-port requests when the fault is seen, while
# the even warps stream the same instructions through the shared ports
.config lsu_min=24 lsu_max=48
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r2, laneid
    SHLI r3, r2, 2
    IADD r3, r3, r0
    I2F r5, r2
    S2R r1, warpid
    ANDI r6, r1, 1
    ISETPI.EQ p1, r6, 1
    MOV r9, r3
    @p1 MOVI r9, 0
    MOVI r15, 0
warm:
    SIN r7, r5
    COS r8, r5
    IADDI r15, r15, 1
    ISETPI.LT p0, r15, 4
    @p0 BRA warm
fault:
    LD r4, [r9 + 0]
    SIN r16, r5
    LD r17, [r3 + 0x40]
    VADD8 r18, r2, r2
    COS r19, r5
    IMUL r20, r2, r2
    VABSD8 r21, r2, r3
    EX2 r22, r5
    IADDI r23, r2, 3
    SIN r24, r5
    LD r25, [r3 + 0x40]
    VADD8 r26, r2, r2
    COS r27, r5
    IMUL r28, r2, r2
    VABSD8 r29, r2, r3
    EX2 r30, r5
    IADDI r31, r2, 3
    SIN r16, r5
    LD r17, [r3 + 0x40]
    VADD8 r18, r2, r2
    COS r19, r5
    IMUL r20, r2, r2
    VABSD8 r21, r2, r3
    EX2 r22, r5
    IADDI r23, r2, 3
    SIN r24, r5
    LD r25, [r3 + 0x40]
    VADD8 r26, r2, r2
    COS r27, r5
    IMUL r28, r2, r2
    VABSD8 r29, r2, r3
    EX2 r30, r5
    IADDI r31, r2, 3
    SIN r16, r5
    LD r17, [r3 + 0x40]
    VADD8 r18, r2, r2
    COS r19, r5
    IMUL r20, r2, r2
    VABSD8 r21, r2, r3
    EX2 r22, r5
    IADDI r23, r2, 3
    EXIT
.launch warp=0 count=12 cta=64 barrier=0 cta_warps=12 entry=start regs=32
.launch warp=24 count=12 cta=65 barrier=1 cta_warps=12 entry=start regs=32
.expect_trap warp=1 cause=11 pc=fault
.expect_trap warp=35 cause=11 pc=fault
.expect_exit warp=0
.expect_exit warp=34
