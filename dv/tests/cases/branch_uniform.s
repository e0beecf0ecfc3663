# branches taken or not taken by every lane of the running group, in the whole
# warp, in a partial launch and inside a divergent branch: BRA with a guard true
# or false in every lane, a uniform backward loop, BRX, EXIT and YIELD with an
# empty lane mask, a YIELD of the only group with a partial lane mask, and a BRX
# whose guard is true only in exited lanes. The BRX register holds a misaligned
# address, which must never be taken.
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
    LI r6, 0x00000c04
    ISETPI.LT p0, r1, 32
    ISETPI.GE p1, r1, 32
    ISETPI.GE p4, r1, 24
    ISETPI.LT p5, r1, 8

    @p0 BRA taken
    IADDI r5, r5, 0x1000
taken:
    IADDI r5, r5, 1
    @p1 BRA not_taken
    IADDI r5, r5, 2
not_taken:
    BRA plain
    IADDI r5, r5, 0x2000
plain:
    @p1 BRX r6
    IADDI r5, r5, 4
    @p4 EXIT
    @p4 BRX r6
    @!p0 EXIT
    @p1 YIELD
    @p5 YIELD

    MOVI r7, 3
back:
    IADDI r5, r5, 8
    IADDI r7, r7, -1
    ISETPI.GT p2, r7, 0
    @p2 BRA back

    BSSY B0
    @p5 BRA low
    @p0 BRA high_taken
    IADDI r5, r5, 0x4000
high_taken:
    @p1 BRX r6
    IADDI r5, r5, 512
    BRA merge
low:
    @p1 BRA merge
    IADDI r5, r5, 256
merge:
    BSYNC B0
    IADDI r5, r5, 64
    ST r5, [r2 + 0x100]
    EXIT
.launch warp=4 entry=start regs=8
.launch warp=33 entry=start regs=8 mask=0x00ff00ff
.expect_mem addr=0x10040100 value=351
.expect_mem addr=0x1004011c value=351
.expect_mem addr=0x10040120 value=607
.expect_mem addr=0x1004015c value=607
.expect_mem addr=0x10040160 value=0
.expect_mem addr=0x1004017c value=0
.expect_mem addr=0x10210100 value=351
.expect_mem addr=0x10210120 value=0
.expect_mem addr=0x10210140 value=607
.expect_mem addr=0x1021015c value=607
.expect_mem addr=0x10210160 value=0
.expect_exit warp=4
.expect_exit warp=33
