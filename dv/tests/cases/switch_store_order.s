# loads and stores of one warp keep program order across group switches: the
# low lanes store and wait at a barrier, the high lanes then load the words the
# low lanes have just stored and store their own, and after the release every
# lane loads a word stored by the other group
.config check_memory=1
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    XORI r8, r2, 64
    MOVI r10, 0
again:
    IADD r3, r1, r10
    ISETPI.LT p0, r1, 16
    BSSY B0
    @p0 BRA low
    LD r4, [r2 + 0x400 - 64]
    IADDI r5, r4, 0x30
    ST r5, [r2 + 0x480]
    BRA join
low:
    ST r3, [r2 + 0x400]
    IADDI r5, r3, 0x60
    ST r5, [r2 + 0x480]
join:
    BSYNC B0
    LD r6, [r8 + 0x480]
    IADD r7, r6, r10
    ST r7, [r2 + 0x500]
    IADDI r10, r10, 1
    ISETPI.LT p1, r10, 3
    @p1 BRA again
    EXIT
.launch warp=1 entry=start regs=16
.launch warp=9 entry=start regs=16
.launch warp=26 entry=start regs=16
.launch warp=44 entry=start regs=16
.expect_mem addr=0x10010500 value=0x34
.expect_mem addr=0x1001053c value=0x43
.expect_mem addr=0x10010540 value=0x64
.expect_mem addr=0x1001057c value=0x73
.expect_mem addr=0x102c0500 value=0x34
.expect_mem addr=0x102c057c value=0x73
.expect_exit warp=1
.expect_exit warp=44
