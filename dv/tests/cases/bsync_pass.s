# BSYNCs that no lane waits at: on barriers never set, on one that a BSSY with
# an empty lane mask leaves unset and on one just cleared by its release, with
# and without a guard. Then lanes outside a barrier pass a BSYNC at which its
# lanes arrive: lanes 16 to 31 pass a release of B6, and they pass B4 while
# lanes 0 to 7 wait there for lanes 8 to 15, which have yielded.
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    MOVI r5, 0
    ISETPI.LT p0, r1, 16
    ISETPI.LT p1, r1, 8
    ISETPI.GE p2, r1, 32
    ANDI r3, r1, 24
    ISETPI.EQ p3, r3, 8

    BSYNC B7
    IADDI r5, r5, 1
    @p0 BSYNC B8
    IADDI r5, r5, 2
    @p2 BSSY B9
    BSYNC B9
    IADDI r5, r5, 4

    @p0 BSSY B6
    @p1 BRA release_low
    IADDI r5, r5, 8
    BRA release_join
release_low:
    IADDI r5, r5, 16
release_join:
    BSYNC B6
    IADDI r5, r5, 32
    BSYNC B6
    IADDI r5, r5, 64

    @p0 BSSY B4
    BSSY B5
    @p3 BRA away
pass_site:
    BSYNC B4
    IADDI r5, r5, 128
    BRA pass_join
away:
    IADDI r5, r5, 256
    YIELD
    BRA pass_site
pass_join:
    BSYNC B5
    ST r5, [r2 + 0x100]
    EXIT
.launch warp=11 entry=start regs=8
.launch warp=35 entry=start regs=8
.expect_mem addr=0x100b0100 value=247
.expect_mem addr=0x100b011c value=247
.expect_mem addr=0x100b0120 value=495
.expect_mem addr=0x100b013c value=495
.expect_mem addr=0x100b0140 value=239
.expect_mem addr=0x100b017c value=239
.expect_mem addr=0x10230100 value=247
.expect_mem addr=0x10230120 value=495
.expect_mem addr=0x1023017c value=239
.expect_exit warp=11
.expect_exit warp=35
