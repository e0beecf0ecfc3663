# Angle decomposition into micro-rotations (Generic-Precision algorithm for
# DCT-Cordic architectures, section 3.1). Each lane repeats the nearest
# micro-rotation atan(2^-i) until its residual angle is within its own
# precision, so the trip count differs per lane and the loop diverges. The
# rotation of (1, 0) is applied with each step's gain cos(atan(2^-i)), so
# the result is (cos, sin) of the decomposed angle. Angles and coordinates
# are Q30, gains Q31, and the output is rounded to Q15.

.equ angle_regs, 18

.org 0x6000
angle_entry:
    S2R r0, warpid
    SHLI r0, r0, 16
    LI r2, 0x10000000
    IADD r0, r0, r2
    S2R r1, laneid
    SHLI r1, r1, 3
    IADD r1, r0, r1
    LD r5, [r1 + 0x1000]
    LD r6, [r1 + 0x1004]
    LI r3, 0x40000000
    MOVI r4, 0
    MOVI r7, 0

    BSSY B0
    IABS r8, r5
    ISETP.GT p2, r8, r6
    @!p2 BRA angle_exit

angle_loop:
    # nearest micro-rotation index from the residual's leading one
    SHRI r9, r8, 8
    I2F r9, r9
    SHRI r9, r9, 23
    MOVI r17, 148
    ISUB r9, r17, r9
    SHLI r17, r9, 2
    IADD r17, r17, r0
    LD r10, [r17 + 0x0]
    LD r11, [r17 + 0x4]
    LD r14, [r17 + 0x80]
    LD r15, [r17 + 0x84]
    IADD r12, r10, r11
    SRAI r12, r12, 1
    ISETP.GE p0, r8, r12
    IADDI r13, r9, 1
    SEL r13, r9, r13, p0
    SEL r10, r10, r11, p0
    SEL r14, r14, r15, p0

    # rotate toward the residual's sign
    SRA r15, r4, r13
    SRA r16, r3, r13
    ISETPI.LT p1, r5, 0
    ISUB r11, r3, r15
    IADD r3, r3, r15
    SEL r3, r3, r11, p1
    ISUB r11, r4, r16
    IADD r4, r4, r16
    SEL r4, r11, r4, p1
    ISUB r11, r5, r10
    IADD r5, r5, r10
    SEL r5, r5, r11, p1
    IMULHI r3, r3, r14
    SHLI r3, r3, 1
    IMULHI r4, r4, r14
    SHLI r4, r4, 1
    IADDI r7, r7, 1

    IABS r8, r5
    ISETP.GT p2, r8, r6
    @p2 BRA angle_loop
angle_exit:
    BSYNC B0

    # round to Q15 and store x, y, trip count and residual
    IADDI r3, r3, 0x4000
    SRAI r3, r3, 15
    IADDI r4, r4, 0x4000
    SRAI r4, r4, 15
    ISUB r2, r1, r0
    SHLI r2, r2, 1
    IADD r2, r2, r0
    ST r3, [r2 + 0x4000]
    ST r4, [r2 + 0x4004]
    ST r7, [r2 + 0x4008]
    ST r5, [r2 + 0x400c]
    BAR
    EXIT
