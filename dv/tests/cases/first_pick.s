# at half rate the partitions share one SFU credit. The warp of partition 0 is launched
# first and takes the credit with its SFU instruction, and the testbench holds the SFU port
# not ready while the eight warps of partition 1 arrive, each with an SFU instruction at its
# head. When the port opens and the credit returns, every warp of partition 1 is a candidate
# in its first pick after reset, which must take the oldest by launch order. The SFU
# instructions are guarded by P0, which is false after launch, so they write nothing.
.org 0x100
start:
    @p0 SIN r2, r1
    S2R r0, laneid
    IADDI r1, r0, 1
    IMULI r3, r1, 3
    EXIT
.launch warp=3 entry=start regs=8
.launch warp=29 entry=start regs=8
.launch warp=26 entry=start regs=8
.launch warp=31 entry=start regs=8
.launch warp=24 entry=start regs=8
.launch warp=30 entry=start regs=8
.launch warp=27 entry=start regs=8
.launch warp=25 entry=start regs=8
.launch warp=28 entry=start regs=8
