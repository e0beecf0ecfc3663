# 8x8 two-dimensional DCT, one block per lane, rows then columns.
# The 1-D transform is Chen's butterfly flow graph (Design of 2D Discrete
# Cosine Transform using CORDIC Architectures in VHDL, section 3.1), and the
# 2-D transform uses row-column separability (same thesis, section 2.3.3).
# The row pass leaves its results in r16..r79, so the column pass reads the
# transpose by register number and no memory round trip is needed.
# Row results carry 3 fraction bits; constants are Q14.

.equ dct_regs, 88
.equ DCT_A, 11585
.equ DCT_B, 15137
.equ DCT_C, 6270
.equ DCT_D, 16069
.equ DCT_E, 13623
.equ DCT_F, 9102
.equ DCT_G, 3196


# one 8-point transform; TS, DS, ES and OS are the pass's shifts
.macro dct8 i0, i1, i2, i3, i4, i5, i6, i7, o0, o1, o2, o3, o4, o5, o6, o7, ts, ds, es, os
    IADD r80, \i0, \i7
    IADD r81, \i1, \i6
    IADD r82, \i2, \i5
    IADD r83, \i3, \i4
    ISUB r84, \i0, \i7
    ISUB r85, \i1, \i6
    ISUB r86, \i2, \i5
    ISUB r87, \i3, \i4

    # even half
    IADD \o0, r80, r83
    ISUB \o2, r80, r83
    IADD \o4, r81, r82
    ISUB \o6, r81, r82
    IADD r80, \o0, \o4
    ISUB r81, \o0, \o4
    IMULI r80, r80, DCT_A
    IMULI r81, r81, DCT_A
    IADD r80, r80, r4
    IADD r81, r81, r4
    SRAI \o0, r80, \es
    SRAI \o4, r81, \es
    IMULI r82, \o2, DCT_B
    IMULI r83, \o6, DCT_C
    IADD r82, r82, r83
    IMULI r83, \o2, DCT_C
    IMULI \o6, \o6, DCT_B
    ISUB r83, r83, \o6
    IADD r82, r82, r4
    IADD r83, r83, r4
    SRAI \o2, r82, \es
    SRAI \o6, r83, \es

    # odd half
    ISUB r80, r85, r86
    IADD r81, r85, r86
    IMULI r80, r80, DCT_A
    IMULI r81, r81, DCT_A
    IADD r80, r80, r6
    IADD r81, r81, r6
    SRAI r80, r80, \ts
    SRAI r81, r81, \ts
    SHLI r87, r87, \ds
    SHLI r84, r84, \ds
    IADD r82, r87, r80
    ISUB r83, r87, r80
    ISUB r85, r84, r81
    IADD r86, r84, r81

    IMULI r80, r86, DCT_D
    IMULI r81, r82, DCT_G
    IADD r80, r80, r81
    IADD r80, r80, r5
    SRAI \o1, r80, \os
    IMULI r80, r86, DCT_G
    IMULI r81, r82, DCT_D
    ISUB r80, r80, r81
    IADD r80, r80, r5
    SRAI \o7, r80, \os
    IMULI r80, r85, DCT_F
    IMULI r81, r83, DCT_E
    IADD r80, r80, r81
    IADD r80, r80, r5
    SRAI \o5, r80, \os
    IMULI r80, r85, DCT_E
    IMULI r81, r83, DCT_F
    ISUB r80, r80, r81
    IADD r80, r80, r5
    SRAI \o3, r80, \os
.endm

.macro row n, o0, o1, o2, o3, o4, o5, o6, o7
    LD r8, [r1 + 32*\n + 0]
    LD r9, [r1 + 32*\n + 4]
    LD r10, [r1 + 32*\n + 8]
    LD r11, [r1 + 32*\n + 12]
    LD r12, [r1 + 32*\n + 16]
    LD r13, [r1 + 32*\n + 20]
    LD r14, [r1 + 32*\n + 24]
    LD r15, [r1 + 32*\n + 28]
    dct8 r8, r9, r10, r11, r12, r13, r14, r15, \o0, \o1, \o2, \o3, \o4, \o5, \o6, \o7, 11, 3, 12, 15
.endm

.macro column n, i0, i1, i2, i3, i4, i5, i6, i7
    dct8 \i0, \i1, \i2, \i3, \i4, \i5, \i6, \i7, r8, r9, r10, r11, r12, r13, r14, r15, 14, 0, 18, 18
    ST r8, [r2 + 4*\n + 0]
    ST r9, [r2 + 4*\n + 32]
    ST r10, [r2 + 4*\n + 64]
    ST r11, [r2 + 4*\n + 96]
    ST r12, [r2 + 4*\n + 128]
    ST r13, [r2 + 4*\n + 160]
    ST r14, [r2 + 4*\n + 192]
    ST r15, [r2 + 4*\n + 224]
.endm

.org 0x1000
dct_entry:
    # lane block addresses
    S2R r0, warpid
    SHLI r0, r0, 16
    LI r3, 0x10000000
    IADD r0, r0, r3
    S2R r3, laneid
    SHLI r3, r3, 8
    IADD r1, r0, r3
    IADDI r1, r1, 0x1000
    IADDI r2, r1, 0x3000

    # row pass
    MOVI r4, 2048
    LI r5, 16384
    MOVI r6, 1024
    row 0, r16, r17, r18, r19, r20, r21, r22, r23
    row 1, r24, r25, r26, r27, r28, r29, r30, r31
    row 2, r32, r33, r34, r35, r36, r37, r38, r39
    row 3, r40, r41, r42, r43, r44, r45, r46, r47
    row 4, r48, r49, r50, r51, r52, r53, r54, r55
    row 5, r56, r57, r58, r59, r60, r61, r62, r63
    row 6, r64, r65, r66, r67, r68, r69, r70, r71
    row 7, r72, r73, r74, r75, r76, r77, r78, r79

    # column pass over the transpose
    LI r4, 131072
    LI r5, 131072
    LI r6, 8192
    column 0, r16, r24, r32, r40, r48, r56, r64, r72
    column 1, r17, r25, r33, r41, r49, r57, r65, r73
    column 2, r18, r26, r34, r42, r50, r58, r66, r74
    column 3, r19, r27, r35, r43, r51, r59, r67, r75
    column 4, r20, r28, r36, r44, r52, r60, r68, r76
    column 5, r21, r29, r37, r45, r53, r61, r69, r77
    column 6, r22, r30, r38, r46, r54, r62, r70, r78
    column 7, r23, r31, r39, r47, r55, r63, r71, r79

    BAR
    EXIT
