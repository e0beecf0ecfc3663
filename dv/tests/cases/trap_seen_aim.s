# Each program loads from its window and then from outside it, and then issues control
# instructions that do not depend on either load. A program is launched again and again into the
# same slot, one warp at a time, and the poisoned result of each launch is timed against the first
# launch of its program, so that the fault is seen in the cycle one of those instructions issues.
# The older load is still outstanding then, so the trap event and the kill of the warp wait for it,
# and a squashed instruction that acted would have time to spill, fill or fetch. Spill stores
# return sooner than loads, so that a fill is not held back by them until the kill. A branch target
# and the line after a partial EXIT lie in lines that nothing else fetches.
.config stall=0 serial=1 fetch_min=8 fetch_max=8 lsu_min=100 lsu_max=100 stack_latency=24 aim=0x1f

.macro SSY8 target
    SSY \target
    SSY \target
    SSY \target
    SSY \target
    SSY \target
    SSY \target
    SSY \target
    SSY \target
.endm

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
ROUND ssy_spill
ROUND bra_spill
ROUND brx_spill
ROUND exit_part
ROUND clean
.endm

# an SSY at a full stack spills, and an EXIT of every lane drops the entries and fills
.org 0x1000
ssy_spill:
    S2R r1, laneid
    LOADS
    SSY8 ssy_out
    LD r3, [r8 + 0]
fault_ssy:
    LD r4, [r9 + 0]
    MOVI r5, 1
    MOVI r6, 2
    MOVI r7, 3
    SSY ssy_out
    NOP
    EXIT
ssy_out:
    EXIT

# a divergent BRA at a full stack spills and jumps to a line of its own, whose EXIT pops to the
# fall-through line
.org 0x1200
bra_spill:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    LOADS
    SSY8 bra_out
    LD r3, [r8 + 0]
fault_bra:
    LD r4, [r9 + 0]
    MOVI r5, 1
    MOVI r6, 2
    MOVI r7, 3
    @p0 BRA bra_far
    EXIT
bra_out:
    EXIT
.org 0x1300
bra_far:
    EXIT

# a BRX whose guard-false lanes are pushed at a full stack
.org 0x1400
brx_spill:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    LI r11, brx_far
    LOADS
    SSY8 brx_out
    LD r3, [r8 + 0]
fault_brx:
    LD r4, [r9 + 0]
    MOVI r5, 1
    MOVI r6, 2
    @p0 BRX r11
    EXIT
brx_out:
    EXIT
.org 0x1500
brx_far:
    EXIT

# an SSY below a full stack, and a partial EXIT in the last word of its line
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
    SSY exit_join
    @p0 EXIT
    SYNC exit_join
exit_join:
    EXIT

# a clean run in the same slot after each program, which spills and fills through a divergent branch
.org 0x1800
clean:
    S2R r1, laneid
    ISETPI.LT p0, r1, 16
    SSY8 clean_out
    SSY clean_join
    @p0 BRA clean_taken
    NOP
    SYNC clean_join
clean_taken:
    SYNC clean_join
clean_join:
    SYNC clean_out
clean_out:
    EXIT

ROUNDS
ROUNDS
ROUNDS
ROUNDS
ROUNDS
ROUNDS
ROUNDS

.expect_trap warp=0 cause=11 pc=fault_ssy
.expect_trap warp=24 cause=11 pc=fault_bra
.expect_trap warp=0 cause=11 pc=fault_brx
.expect_trap warp=24 cause=11 pc=fault_exit
.expect_exit warp=0
