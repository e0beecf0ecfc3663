# nested if/else on lane bits, with lanes exiting inside the inner branch;
# every surviving lane stores a code of the path it took
.org 0x100
start:
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r0
    MOVI r3, 0
    ANDI r4, r1, 1
    ISETPI.EQ p0, r4, 1
    ANDI r4, r1, 2
    ISETPI.EQ p1, r4, 2
    ISETPI.GE p2, r1, 24

    BSSY B0
    @p0 BRA outer_odd
    IADDI r3, r3, 10
    BSSY B1
    @p1 BRA inner_even_b
    IADDI r3, r3, 1
    BRA inner_even_join
inner_even_b:
    IADDI r3, r3, 2
    @p2 EXIT
inner_even_join:
    BSYNC B1
    BRA outer_join
outer_odd:
    IADDI r3, r3, 20
    BSSY B2
    @!p1 BRA inner_odd_b
    IADDI r3, r3, 3
    BRA inner_odd_join
inner_odd_b:
    IADDI r3, r3, 4
inner_odd_join:
    BSYNC B2
outer_join:
    BSYNC B0
    IADDI r3, r3, 100
    ST r3, [r2 + 0x100]
    EXIT
.launch warp=16 entry=start regs=8
.launch warp=40 entry=start regs=8 mask=0x0ffff0ff
.expect_mem addr=0x10100100 value=111
.expect_mem addr=0x10100104 value=124
.expect_mem addr=0x10100108 value=112
.expect_mem addr=0x1010010c value=123
.expect_mem addr=0x10100160 value=111
.expect_mem addr=0x10100168 value=0
.expect_mem addr=0x1010016c value=123
.expect_mem addr=0x10280100 value=111
.expect_mem addr=0x10280120 value=0
.expect_mem addr=0x10280134 value=124
.expect_exit warp=16
.expect_exit warp=40
