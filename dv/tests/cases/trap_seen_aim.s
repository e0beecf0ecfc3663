# Each program loads from its window and then from outside it, and then issues control
# instructions that do not depend on either load. A program is launched again and again into the
# same slot, one warp at a time, and the poisoned result of each launch is timed against the first
# launch of its program, so that the fault is seen in the cycle one of those instructions issues.
# The older load is still outstanding then, so the trap event and the kill of the warp wait for it,
# and a squashed instruction that acted would have time to set a barrier, park lanes, switch groups
# or fetch. A branch target, a switch target and the line after a partial EXIT lie in lines that
# nothing else fetches.
.config stall=0 serial=1 fetch_min=8 fetch_max=8 lsu_min=100 lsu_max=100 aim=0x1f

.macro LOADS
    S2R r2, warpid
    SHLI r2, r2, 16
    LI r8, 0x10000000
    IADD r8, r8, r2
    MOVI r9, 0
.endm

.macro ROUND entry
.launch warp=0 cta=\@0 barrier=0 cta_warps=1 entry=\entry regs=16 reg_base=0
.launch warp=24 cta=\@1 barrier=1 cta_warps=1 entry=\entry regs=16 reg_base=0
.endm

.macro ROUNDS
ROUND bssy_set
ROUND bra_split
ROUND brx_split
ROUND exit_part
ROUND bsync_wait
ROUND yield_switch
ROUND clean
.endm

# a BSSY, and an EXIT of every lane that ends the warp
.org 0x1000
bssy_set:
    S2R r1, laneid
    LOADS
    LD r3, [r8 + 0]
fault_bssy:
    LD r4, [r9 + 0]
    MOVI r5, 1
    MOVI r6, 2
    MOVI r7, 3
    BSSY B5
    NOP
    EXIT

# a divergent BRA to a line of its own, whose EXIT switches to the fall-through line
.org 0x1200
bra_split:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    LOADS
    LD r3, [r8 + 0]
fault_bra:
    LD r4, [r9 + 0]
    MOVI r5, 1
    MOVI r6, 2
    MOVI r7, 3
    @p0 BRA bra_far
    EXIT
.org 0x1300
bra_far:
    EXIT

# a BRX whose guard-false lanes are parked
.org 0x1400
brx_split:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    LI r11, brx_far
    LOADS
    LD r3, [r8 + 0]
fault_brx:
    LD r4, [r9 + 0]
    MOVI r5, 1
    MOVI r6, 2
    @p0 BRX r11
    EXIT
.org 0x1500
brx_far:
    EXIT

# a BSSY, and a partial EXIT in the last word of its line
.org 0x1600
exit_part:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    LOADS
    MOVI r10, 0
    MOVI r12, 0
    LD r3, [r8 + 0]
fault_exit:
    LD r4, [r9 + 0]
    MOVI r5, 1
    MOVI r6, 2
    BSSY B0
    @p0 EXIT
    BSYNC B0
    EXIT

# a BSYNC that waits in a line of its own and switches to the fall-through line, whose BSYNC
# releases the barrier
.org 0x1800
bsync_wait:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    LOADS
    LD r3, [r8 + 0]
fault_bsync:
    LD r4, [r9 + 0]
    MOVI r5, 1
    BSSY B2
    @p0 BRA bsync_far
    BSYNC B2
    EXIT
.org 0x1900
bsync_far:
    BSYNC B2
    EXIT

# a YIELD in a line of its own that switches to the fall-through line, and a YIELD there that
# switches back
.org 0x1a00
yield_switch:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    LOADS
    LD r3, [r8 + 0]
fault_yield:
    LD r4, [r9 + 0]
    MOVI r5, 1
    @p0 BRA yield_far
    YIELD
    EXIT
.org 0x1b00
yield_far:
    YIELD
    EXIT

# a clean run in the same slot after each program. A launch clears every convergence barrier, so
# the guarded BSYNCs on the barriers that the programs above set pass, and the divergent branch
# reconverges at its own barrier.
.org 0x1c00
clean:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    @p0 BSYNC B5
    @p0 BSYNC B2
    BSSY B0
    @p0 BRA clean_taken
    NOP
clean_taken:
    BSYNC B0
    EXIT

ROUNDS
ROUNDS
ROUNDS
ROUNDS
ROUNDS
ROUNDS
ROUNDS

.expect_trap warp=0 cause=11 pc=fault_bssy
.expect_trap warp=24 cause=11 pc=fault_bra
.expect_trap warp=0 cause=11 pc=fault_brx
.expect_trap warp=24 cause=11 pc=fault_exit
.expect_trap warp=0 cause=11 pc=fault_bsync
.expect_trap warp=24 cause=11 pc=fault_yield
.expect_exit warp=0
