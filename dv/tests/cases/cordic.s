# Rotation-mode CORDIC (Design of 2D Discrete Cosine Transform using CORDIC
# Architectures in VHDL, sections 4.2 and 4.3). Each lane rotates (K, 0) by
# its own angle, so the direction branch diverges lane by lane. Angles and
# results are Q30 radians and Q30 coordinates, and the output is rounded to Q15.

.equ cordic_regs, 12
.equ CORDIC_STEPS, 24
.equ CORDIC_GAIN, 652032874

.org 0x4000
cordic_entry:
    S2R r0, warpid
    SHLI r0, r0, 16
    LI r2, 0x10000000
    IADD r0, r0, r2
    S2R r1, laneid
    SHLI r1, r1, 2
    IADD r1, r0, r1
    LD r5, [r1 + 0x1000]
    LI r3, CORDIC_GAIN
    MOVI r4, 0
    MOVI r6, 0
    MOV r7, r0

cordic_step:
    LD r10, [r7 + 0]
    SRA r8, r4, r6
    SRA r9, r3, r6
    ISETPI.LT p0, r5, 0
    BSSY B0
    @p0 BRA cordic_negative
    ISUB r3, r3, r8
    IADD r4, r4, r9
    ISUB r5, r5, r10
    BRA cordic_next
cordic_negative:
    IADD r3, r3, r8
    ISUB r4, r4, r9
    IADD r5, r5, r10
cordic_next:
    BSYNC B0
    IADDI r6, r6, 1
    IADDI r7, r7, 4
    ISETPI.LT p1, r6, CORDIC_STEPS
    @p1 BRA cordic_step

    # round to Q15 and store x, y
    IADDI r3, r3, 0x4000
    SRAI r3, r3, 15
    IADDI r4, r4, 0x4000
    SRAI r4, r4, 15
    ISUB r2, r1, r0
    SHLI r2, r2, 1
    IADD r2, r2, r0
    ST r3, [r2 + 0x4000]
    ST r4, [r2 + 0x4004]
    BAR
    EXIT
