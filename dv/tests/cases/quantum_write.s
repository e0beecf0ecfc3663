# YIELD_QUANTUM is 200 at the first launches and is written to 0 in mid-run,
# while those warps still spin. Warp 2 is launched again after its exit, and a
# quantum of 0 acts as 1, so in the second run each spinner loads the flag twice
# where it loaded it 201 times in the first runs. Lane 5 releases the flag.
.config yield_quantum=200 quantum_write_at=2000 quantum_write_value=0

.macro SPIN offset
    LI r0, 0x10000000
    S2R r1, warpid
    SHLI r1, r1, 16
    IADD r0, r0, r1
    IADDI r3, r0, \offset
    S2R r1, laneid
    SHLI r2, r1, 2
    IADD r2, r2, r3
    MOVI r6, 0
    MOVI r7, 1
    ISETPI.NE p0, r1, 5
    BSSY B0
    @p0 BRA spin\@
    ST r7, [r3 + 0]
    BRA join\@
spin\@:
    LD r4, [r3 + 0]
    IADDI r6, r6, 1
    ISETPI.EQ p1, r4, 0
    @p1 BRA spin\@
join\@:
    BSYNC B0
    ST r6, [r2 + 0x100]
    EXIT
.endm

.org 0x100
first:
    SPIN 0x80
.org 0x200
second:
    SPIN 0x400
.launch warp=2 entry=first regs=8
.launch warp=27 entry=first regs=8
.launch warp=2 entry=second regs=8
.expect_mem addr=0x10020080 value=1
.expect_mem addr=0x10020180 value=201
.expect_mem addr=0x10020194 value=0
.expect_mem addr=0x100201fc value=201
.expect_mem addr=0x10020400 value=1
.expect_mem addr=0x10020500 value=2
.expect_mem addr=0x10020514 value=0
.expect_mem addr=0x1002057c value=2
.expect_mem addr=0x101b0080 value=1
.expect_mem addr=0x101b0180 value=201
.expect_mem addr=0x101b01fc value=201
.expect_exit warp=2
.expect_exit warp=27
