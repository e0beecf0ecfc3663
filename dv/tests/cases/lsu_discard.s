# loads and stores of one warp after a poisoned access. Stores do not wait for older loads and
# stores, so the younger accesses of each faulting warp can reach the port before the poisoned
# result and must be discarded. A store that reads back its own words checks the order of the
# port, and a misaligned lane in lanes 16 to 31 faults only the high half at half rate. The
# whole memory is compared with the model at the end.
.poison warp=3 access=1 latency=150
.poison warp=27 access=1 half=1 latency=150
.org 0x100

.macro BASE
    LI r1, 0x10000000
    S2R r3, warpid
    SHLI r3, r3, 16
    IADD r1, r1, r3
    S2R r2, laneid
    SHLI r3, r2, 2
    IADD r1, r1, r3
    IADDI r4, r2, 0x40
.endm

readback:
    BASE
    ST r4, [r1 + 0x300]
    LD r5, [r1 + 0x300]
    IADDI r5, r5, 1
    ST r5, [r1 + 0x380]
    LD r6, [r1 + 0x380]
    ST r6, [r1 + 0x300]
    EXIT

outside:
    BASE
    LI r6, 0x30000000
outside_fault:
    LD r7, [r6 + 0]
    ST r4, [r1 + 0x400]
    ST r4, [r1 + 0x480]
    LD r7, [r1 + 0x400]
    ST r7, [r1 + 0x500]
    EXIT

aimed:
    BASE
    ST r4, [r1 + 0x600]
aimed_fault:
    ST r4, [r1 + 0x680]
    ST r4, [r1 + 0x700]
    LD r5, [r1 + 0x600]
    ST r5, [r1 + 0x780]
    EXIT

split:
    BASE
    ISETPI.EQ p1, r2, 20
    @p1 IADDI r1, r1, 2
split_fault:
    ST r4, [r1 + 0x800]
    ST r4, [r1 + 0x880]
    EXIT

.launch warp=1 entry=readback regs=8
.launch warp=25 entry=readback regs=8
.launch warp=2 entry=outside regs=8
.launch warp=26 entry=outside regs=8
.launch warp=3 entry=aimed regs=8
.launch warp=27 entry=aimed regs=8
.launch warp=4 entry=split regs=8
.launch warp=28 entry=split regs=8
.expect_exit warp=1
.expect_exit warp=25
.expect_mem addr=0x10010300 value=0x41
.expect_mem addr=0x1019037c value=0x60
.expect_trap warp=2 cause=11 pc=outside_fault
.expect_trap warp=26 cause=11 pc=outside_fault
.expect_trap warp=3 cause=11 pc=aimed_fault
.expect_trap warp=27 cause=11 pc=aimed_fault
.expect_trap warp=4 cause=11 pc=split_fault
.expect_trap warp=28 cause=11 pc=split_fault
.expect_mem addr=0x10030600 value=0x40
.expect_mem addr=0x101b067c value=0x5f
