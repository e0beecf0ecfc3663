# a code window whose base and limit are each the second word of a 16-byte pair.
# Warps reach the limit sequentially, from the first word of its pair and by a
# branch to that word. Five slots are launched again after their exits, with no
# invalidation between, so that the second run can hit in the L0 cache. A
# branch to the first word of the base's pair traps there.
.equ window_base, 0x00300288
.equ window_limit, 0x00300688

.org 0x00300280
below_base:
    MOVI r7, 7
base_entry:
    MOVI r1, 1
    BRA run_up
.org 0x00300300
branch_entry:
    MOVI r2, 2
    BRA last_inside
below_entry:
    MOVI r3, 3
    BRA below_base

.org 0x00300600
run_up:
    MOVI r3, 3
    IADDI r3, r3, 1
    IADDI r3, r3, 1
    IADDI r3, r3, 1
    IADDI r3, r3, 1
    IADDI r3, r3, 1
    IADDI r3, r3, 1
    IADDI r3, r3, 1
    IADDI r3, r3, 1
    IADDI r3, r3, 1
    IADDI r3, r3, 1
sequential_entry:
    MOVI r1, 11
    MOVI r2, 12
    MOVI r3, 13
    MOVI r4, 14
    MOVI r5, 15
last_inside:
    MOVI r6, 16
limit:
    EXIT
    MOVI r7, 17
    EXIT

.config code_base=window_base code_limit=window_limit
.launch warp=2 entry=sequential_entry regs=8
.launch warp=3 entry=last_inside regs=8
.launch warp=4 entry=branch_entry regs=8
.launch warp=5 entry=base_entry regs=8
.launch warp=6 entry=below_entry regs=8
.launch warp=26 entry=sequential_entry regs=8
.launch warp=27 entry=last_inside regs=8
.launch warp=2 entry=sequential_entry regs=8
.launch warp=3 entry=last_inside regs=8
.launch warp=4 entry=branch_entry regs=8
.launch warp=26 entry=sequential_entry regs=8
.launch warp=27 entry=last_inside regs=8
.expect_trap warp=2 cause=3 pc=limit
.expect_trap warp=3 cause=3 pc=limit
.expect_trap warp=4 cause=3 pc=limit
.expect_trap warp=5 cause=3 pc=limit
.expect_trap warp=6 cause=3 pc=below_base
.expect_trap warp=26 cause=3 pc=limit
.expect_trap warp=27 cause=3 pc=limit
