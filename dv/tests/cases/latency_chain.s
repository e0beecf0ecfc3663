# one warp per partition runs a chain of dependent ALU instructions, each followed by an
# FMA instruction that depends on nothing in flight, so that each pair issues back to back
# once the chain instruction wakes. The chain cycles through r1, r2, r5 and r6 (banks 1 and
# 2), and the FMA instructions read r0 (bank 0) and write r3 and r7 (bank 3), so with the RFC
# off no two reads or a read and a write meet on a bank. Every value dies within six
# instructions, so with the RFC on at most three live values (r0 and the last two links)
# compete for the six entries of the warp and every source hits.
.org 0x100
start:
latency_begin:
    S2R r0, laneid
    IMULI r3, r0, 3
    IADDI r1, r0, 1
    IMULI r7, r0, 5
    IADDI r2, r1, 2
    IMULI r3, r0, 6
    IADD r5, r2, r1
    IMULI r7, r0, 7
    IADD r6, r5, r2
    IMULI r3, r0, 8
    IADD r1, r6, r5
    IMULI r7, r0, 9
    IADD r2, r1, r6
    IMULI r3, r0, 10
    IADD r5, r2, r1
    IMULI r7, r0, 11
    IADD r6, r5, r2
    IMULI r3, r0, 12
    IADD r1, r6, r5
    IMULI r7, r0, 13
    IADD r2, r1, r6
    IMULI r3, r0, 14
    IADD r5, r2, r1
    IMULI r7, r0, 15
    IADD r6, r5, r2
    IMULI r3, r0, 16
    IADD r1, r6, r5
    IMULI r7, r0, 17
    IADD r2, r1, r6
    IMULI r3, r0, 18
    IADD r5, r2, r1
    IMULI r7, r0, 19
    IADD r6, r5, r2
    IMULI r3, r0, 20
    IADD r1, r6, r5
    IMULI r7, r0, 21
    IADD r2, r1, r6
    IMULI r3, r0, 22
    IADD r5, r2, r1
    IMULI r7, r0, 23
    IADD r6, r5, r2
    IMULI r3, r0, 24
    IADD r1, r6, r5
    IMULI r7, r0, 25
    IADD r2, r1, r6
    IMULI r3, r0, 26
    IADD r5, r2, r1
    IMULI r7, r0, 27
    IADD r6, r5, r2
    IMULI r3, r0, 28
latency_end:
    EXIT
.launch warp=0 entry=start regs=8
.launch warp=24 entry=start regs=8
