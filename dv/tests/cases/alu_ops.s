# one instruction of every execution-port opcode, results stored per lane
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    LI r3, 0x89ABCDEF
    IADD r4, r1, r3
    ISUB r5, r3, r1
    AND r6, r4, r5
    OR r7, r4, r5
    XOR r8, r4, r5
    SHL r9, r3, r1
    SHR r10, r3, r1
    SRA r11, r3, r1
    IMIN r12, r4, r1
    IMAX r13, r4, r1
    MOV r14, r13
    ISETPI.GT p3, r1, 9
    SEL r15, r4, r5, p3
    IABS r16, r4
    MOVHI r17, 0x8001
    XORI r18, r3, -1
    SHLI r19, r3, 3
    SHRI r20, r3, 3
    SRAI r21, r3, 3
    IMINI r22, r1, 7
    IMAXI r23, r1, 7
    ORI r24, r1, 0x40
    ANDI r25, r3, 0x0f0f
    IMUL r26, r3, r4
    IMAD r27, r3, r4, r1
    IMULHI r28, r3, r4
    IMULI r29, r3, -3
    I2F r30, r1
    I2F r31, r4
    FADD r32, r30, r31
    FMUL r33, r30, r31
    FFMA r34, r30, r31, r32
    FSETP.LT p4, r30, r33
    F2I r35, r33
    RCP r36, r30
    SQRT r37, r30
    SIN r38, r30
    COS r39, r30
    EX2 r40, r30
    LG2 r41, r30
    VADD8 r42, r3, r4
    VSUB8 r43, r3, r4
    VADD16 r44, r3, r4
    VSUB16 r45, r3, r4
    VADDS16 r46, r3, r4
    VSUBS16 r47, r3, r4
    VABSD8 r48, r3, r4
    VMIN8 r49, r3, r4
    VMAX8 r50, r3, r4
    VAVG8 r51, r3, r4
    VMUL16 r52, r3, r4
    ISETP.LTU p5, r3, r4
    @p4 IADDI r53, r1, 1000
    @!p5 IADDI r53, r1, 2000
    ST r53, [r2 + 0x500]
    ST r36, [r2 + 0x580]
    EXIT
.launch warp=22 entry=start regs=64
.launch warp=46 entry=start regs=64
.expect_exit warp=22
.expect_exit warp=46
