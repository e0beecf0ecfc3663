Interface
=========

The block has one clock and one reset. Every port below is sampled and driven on
the rising edge of ``clk``. Types named in the tables are the packed structs of
the package ``orw_pkg``, and widths come from its constants. Arrays marked
[P] have one element per partition (two), and [W] one element per warp slot
(48). Warp slots 0 to 23 belong to partition 0 and 24 to 47 to partition 1.

The top module ``orw_top`` has one parameter, ``HalfRate``. At 0 the block is
the full-rate variant and at 1 the half-rate variant.

Clock and reset
---------------

==========  =====  ==================================================
Port        Dir    Description
==========  =====  ==================================================
clk         in     core clock, 2.6 ns
rst_n       in     asynchronous active-low reset, whose release must
                   be synchronous to clk
==========  =====  ==================================================

While ``rst_n`` is low every valid and ready output is low, so no port accepts
or offers a transfer. Ready outputs come from flops and rise in the first clock
edge after the release, so the first cycle in which a transfer can take place is
the second cycle with ``rst_n`` high. Every warp slot and barrier is free after
reset, the error queue is empty, the counters are zero and the registers hold
their reset values. A reset in
mid-traffic discards every warp, every outstanding fetch and every dispatched
instruction: results that return after the reset for instructions dispatched
before it must not be presented, because their tags are unknown to the block.
The block has a single reset domain.

Handshakes
----------

Every valid/ready port follows the usual rules. A transfer takes place in a cycle
in which valid and ready are both high. A valid output never depends on the
ready input of the same port, and once raised it stays high with a stable
payload until the transfer. A ready output of a result port depends only on the
state of the block, never on the valid or payload of that port in the same
cycle.

Instruction fetch
-----------------

Each partition has an AXI4 read manager with a 128-bit data bus to the L1
instruction cache.

==============  =====  =======  ==================================================
Port            Dir    Width    Description
==============  =====  =======  ==================================================
icache_arvalid  out    [P]      address valid
icache_arready  in     [P]      address ready
icache_arid     out    1 [P]    miss register
icache_araddr   out    32 [P]   64-byte aligned line address
icache_arlen    out    8 [P]    always 3 (four beats)
icache_arsize   out    3 [P]    always 4 (16 bytes)
icache_arburst  out    2 [P]    always INCR
icache_rvalid   in     [P]      read data valid
icache_rready   out    [P]      read data ready
icache_rid      in     1 [P]    miss register of the beat
icache_rdata    in     128 [P]  beat data
icache_rresp    in     2 [P]    OKAY, or SLVERR or DECERR for a fetch error
icache_rlast    in     [P]      last beat
==============  =====  =======  ==================================================

At most two bursts are outstanding per partition, one per ARID. Beats of the two
IDs may interleave in any order. Beats of one ID arrive in address order. An
error response on any beat makes the whole line a fetch error, and every warp
that fetches a PC in that line traps with fetch error when the PC would issue.
A line is not kept in the L0 cache after an error.

Warp launch and exit
--------------------

============  =====  =========  ====================================================
Port          Dir    Type       Description
============  =====  =========  ====================================================
launch_valid  in                launch request
launch_ready  out               high from the second cycle after reset
launch        in     launch_t   warp slot, CTA, barrier, warp count, start PC, lane
                                mask, register base and count
exit_valid    out               exit record valid
exit_ready    in                exit record ready
exit          out    exit_t     warp slot, CTA, trapped flag and cause
warp_free     out    [W]        slot is free for a launch
barrier_free  out    [16]       barrier id is free for a new CTA
============  =====  =========  ====================================================

=============  ======  =========================================================
launch_t       Width   Meaning
=============  ======  =========================================================
warp           6       warp slot, 0 to 47
cta            16      CTA id, reported in exit and error records
barrier        4       barrier id of the CTA
cta_warps      6       number of warps in the CTA, 1 to 48
start_pc       32      first instruction
mask           32      lanes that run
reg_base       10      first register-file row of the warp in its partition
reg_count      9       registers per thread, 1 to 256
=============  ======  =========================================================

Register r of the warp lives in row reg_base + r of its partition's register
file. A launch is checked before it touches any state. It fails when the slot is
not free, reg_count is 0 or above 256, reg_base + reg_count is above 1024,
cta_warps is 0 or above 48, the mask is empty,
the barrier id belongs to another CTA, or the CTA already has cta_warps warps
or gave another cta_warps before. A failed launch is still accepted, changes no
slot, and queues an error record {warp, cta, start_pc, launch error, mask}.
Launches of the warps of one CTA may arrive at any time and in any order. A
CTA is named by its barrier id. The cta field is reported in records and
compared only with the CTA that holds a busy barrier id, so one CTA id launched
on two barrier ids makes two CTAs.

After a launch that passes its checks, the slot's ``warp_free`` bit, and for a
new CTA its ``barrier_free`` bit, are low from the second cycle after the launch
is accepted.

A warp ends when all its lanes have exited or it traps. After it ends, the
block waits until every instruction of the warp has written back or been
squashed and its register-file cache entries are written back. Then it sends one exit record. The slot's
``warp_free`` bit rises in the cycle after the record is accepted. A launch
into the slot accepted in the cycle in which the record is accepted, or later,
finds the slot free. If an instruction older than an EXIT
traps while the warp drains, the exit record reports the trap. A barrier id is
free again when every warp of its CTA has ended.

Execution ports
---------------

Each partition owns an ALU and an FMA port. The SFU, load-store (LSU) and media
ports are shared by the partitions.

=================================  ======  ============  ================================
Port                               Dir     Type          Description
=================================  ======  ============  ================================
alu_dispatch_valid, _ready         out/in  [P]           ALU dispatch handshake
alu_dispatch                       out     dispatch_t    ALU instruction
fma_dispatch_valid, _ready         out/in  [P]           FMA dispatch handshake
fma_dispatch                       out     dispatch_t    FMA instruction
sfu_dispatch_valid, _ready         out/in                SFU dispatch handshake
sfu_dispatch                       out     dispatch_t
lsu_dispatch_valid, _ready         out/in                LSU dispatch handshake
lsu_dispatch                       out     dispatch_t
media_dispatch_valid, _ready       out/in                media dispatch handshake
media_dispatch                     out     dispatch_t
alu_result_valid, _ready           in/out  [P]           ALU result handshake
alu_result                         in      result_t
fma_result_valid, _ready           in/out  [P]           FMA result handshake
fma_result                         in      result_t
sfu_result_valid, _ready           in/out                SFU result handshake
sfu_result                         in      result_t
lsu_result_valid, _ready           in/out                LSU result handshake
lsu_result                         in      result_t
media_result_valid, _ready         in/out                media result handshake
media_result                       in      result_t
=================================  ======  ============  ================================

==========  ======  =============================================================
dispatch_t  Width   Meaning
==========  ======  =============================================================
tag         10      tag_t, returned with the result
opcode      8       opcode of the instruction
func        3       compare code of ISETP, ISETPI and FSETP, selector of S2R
mask        32      lanes to execute
pred_value  32      lanes of the SEL predicate
imm_valid   1       immediate form
imm         16      imm16
operand     3x1024  source operands, lane l at bits 32l+31 to 32l
==========  ======  =============================================================

Operand i holds source i of the instruction in the order a, b, c. For ST,
operand 0 is the address register and operand 1 the data register. Lanes outside
``mask`` carry no meaning.

==========  ======  =============================================================
result_t    Width   Meaning
==========  ======  =============================================================
tag         10      the dispatch tag
mask        32      lanes written, equal to the dispatch mask
data        1024    result lanes
pred_value  32      predicate result of ISETP, ISETPI and FSETP
poison      1       the instruction faulted
==========  ======  =============================================================

=========  ======  ==============================================================
tag_t      Width   Meaning
=========  ======  ==============================================================
partition  1       partition of the instruction
warp       5       warp within the partition
entry      3       pending-write entry of the instruction
half       1       half-rate half (0 for lanes 0 to 15, 1 for lanes 16 to 31)
=========  ======  ==============================================================

Every dispatch returns exactly one result with the same tag, in any order and
with any latency. A store returns a result too, with no data. A poisoned result
traps its warp. A shared result port is ready only when both partitions can take
a result, so its ready does not depend on the tag.

At full rate every instruction is one dispatch with ``tag.half`` = 0. At half
rate a port carries 16 lanes in the low 512 bits of each operand and of the data.
Each instruction is two dispatches on its port, lanes 0 to 15 with ``tag.half``
= 0 and later lanes 16 to 31 with ``tag.half`` = 1. In dispatches and results,
``mask`` and ``pred_value`` hold the half's lanes in their low 16 bits. Both
halves carry operands read before the first half is dispatched. On a shared
port, dispatches of other instructions may come between the two halves. Each
half returns its own result.

An SFU dispatch follows the previous one by at least four cycles at full rate
and eight at half rate, so ``sfu_dispatch_valid`` stays low in the three (or
seven) cycles after each SFU transfer. A partition presents one request per
shared port, so an instruction whose operands have been read can wait in its
collector behind an earlier request of its partition, and a load or store
waits behind every older load or store of its warp. Every instruction for a
shared port is dispatched within 8 cycles, not counting the cycles in which
that port's ready is low. The 8 cycles count from the later of two cycles: the
cycle in which its dispatch would be valid on a private port (Architecture
manual, Latencies), and the cycle after its partition's previous transfer on
that port, at half rate the transfer of the previous instruction's high half.

Load-store port
~~~~~~~~~~~~~~~

The LSU port carries the loads and stores of programs. An access is
one dispatch, so at half rate each LD or ST is two accesses, its low half and
its high half. A warp is named by ``tag.partition`` and ``tag.warp``. The
load-store unit must handle the loads and stores of programs as follows.

* The accesses of one warp are performed in the order in which they are
  presented. A load returns the words of every store of its warp presented
  before it and of none presented after it. Results may still return in any
  order.
* The result of a store, and at half rate of either half of a store, is
  returned only once the store has been performed or is known not to be
  performed. A performed store is seen by every access presented after its
  result has been returned, from any warp.
* An access with a lane whose address is not 4-byte aligned, or lies outside
  the memory the warp may use, is answered with ``poison`` set and writes no
  lane. At half rate the two halves of a store are performed together, after
  the high half has been presented, and a store with such a lane in either half
  writes neither half.
* Once the unit has answered an access of a warp with ``poison``, it performs no
  access of that warp presented after the poisoned one, until
  ``lsu_warp_done`` names the warp. It still answers each of these accesses,
  with ``poison`` set and no data, and does not wait for the pulse to do so.
  Which accesses are discarded follows from the order of presentation alone,
  so an access presented before the poisoned result is returned, or in the same
  cycle, is discarded as well.
* At half rate the unit must accept the high half of a store whose low half it
  holds. Its ready must not wait for the performance of a store whose high half
  has not been presented.

The block presents the loads and stores of one warp in program order. At half
rate the high half of an LD or ST follows its low half with no load or store of
the same warp between them, although accesses of other warps may come between. Every load or store that follows a
poisoned load or store of its warp belongs to an instruction younger than the
faulting one, which the block squashes, so the discarded accesses are those
that a precise trap leaves without effect. The poison of a discarded result
keeps write-back from writing its register even when it returns before the
result of the faulting access.

=====================  =====  =====  ====================================================
Port                   Dir    Width  Description
=====================  =====  =====  ====================================================
lsu_warp_done_valid    out    [P]    a warp of the partition has ended and drained
lsu_warp_done          out    5 [P]  the warp within the partition, as in ``tag.warp``
=====================  =====  =====  ====================================================

``lsu_warp_done_valid`` has no ready. It is high for one cycle for every warp
that ends, trapped or not, in the cycle after its exit record is accepted,
which is the cycle in which the slot's ``warp_free`` bit rises. At most one of
the two valid bits is high in a cycle. By then every access of the warp has been
presented and answered, and the next access with the same partition and warp
belongs to a later launch into the slot. The load-store unit ends the discard of
the warp with the pulse. A pulse for a warp that had no poisoned access changes
nothing.

The pulse is low while ``rst_n`` is low. A reset discards every warp without a
pulse, so the load-store unit must end every discard while ``rst_n`` is low, in
the same way as it drops the results of accesses presented before the reset.

Protocol model
^^^^^^^^^^^^^^

The rules of this subsection are checked by the Murphi message model
``model/lsu_order.m``, which ``make model`` runs. One warp runs ST, LD, ALU and
ST on one word, followed by BAR or EXIT, which is chosen at each launch. The
first store writes 1 and the second 2 into both halves of the word, so the
value of the load and of the word at the exit record show which stores were
performed and in what order. The block issues under the hazard rules for
stores, BAR and control instructions (see Scoreboard in the Architecture
manual), presents the accesses in program order, squashes and withdraws on a
fault, retires in order and sends the exit record after the drain. The
load-store unit keeps the accesses in the order of presentation, performs the
two halves of a store together, discards after a poisoned access and answers
every access. Each answer is delivered by its own rule in any order, and a
message that the receiving state does not expect is an error. A second warp
presents loads of its own at any time.

Any half of a load or store can have a bad address, chosen when it is
presented, and the ALU result can be poisoned. The ALU instruction stands for
every instruction whose fault the block sees itself. The watchdog can fire in
any state in which the warp is not at its barrier, a reset can come once in
any state, and the slot is launched again after each exit record. The
properties checked are listed below.

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - memory
     - At the exit record the word holds the value of the last store older than
       the oldest instruction without effect. That is the oldest faulting
       instruction, or under the watchdog the oldest store not yet presented
       when it fired, if that is older.
   * - load data
     - A load that retires unsquashed returns the value of the last older
       store in both halves.
   * - precise trap
     - The trap record names the oldest faulting instruction, and no
       instruction younger than a fault retires unsquashed.
   * - barrier
     - Every older store has been performed when the warp leaves its barrier.
   * - order
     - The load-store unit receives the accesses of the warp in program order,
       half by half.
   * - one answer
     - No access is answered twice, no answer arrives for an access that is not
       outstanding, no access is presented while the unit holds one with the
       same tag, and the unit holds nothing of the warp at its exit record.
   * - other warps
     - No load of the second warp is discarded.
   * - deadlock
     - From every reachable state, a state is reachable in which the slot is
       free, no ``lsu_warp_done`` pulse is pending and the unit holds nothing.

Each rule that the model needs has a switch, a Murphi constant near the top of
the model that is true in the protocol as specified. ``make model-cex`` sets
each switch to false in a copy and requires the checker to report an error.
The failing case given for each is one trace that the checker reported (with
two threads the trace can differ between runs). The directed test that covers
each switch, where the testbench can produce its case, is listed in the known
issues. ST1, LD, ALU and ST2 name the instructions of the program.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - switch
     - rule
     - failing case with the switch false
   * - ``FIX_PORT_ORDER``
     - The unit performs the accesses of a warp in the order of presentation.
     - Both halves of ST1 and LD are presented. The unit performs the low half
       of LD first, and LD retires with 0 in that half.
   * - ``FIX_HALF_TOGETHER``
     - The two halves of a store are performed together, and neither when
       either faults.
     - The high half of ST1 is bad. The unit writes the low half alone, so the
       faulting store changes memory.
   * - ``FIX_STORE_ACK``
     - A store is answered only once it has been performed or is known not to
       be performed.
     - ST1 is presented and the watchdog fires. The unit answers both halves
       before performing them, and the exit record is sent before ST1 is
       performed.
   * - ``FIX_DISCARD``
     - After a poisoned answer the unit performs no later access of the warp.
     - The high half of LD is bad and ST2 is presented after it. ST2 is
       performed and the word holds 2.
   * - ``FIX_DISCARD_ORDER``
     - The discard starts at the poisoned access in the order of presentation,
       not when its answer is returned.
     - The low half of ST1 is bad. LD and ST2 are presented before the
       poisoned answer is delivered, so ST2 escapes the discard and writes the
       word.
   * - ``FIX_DISCARD_NO_WAIT``
     - Discarded accesses are answered without waiting for the pulse.
     - The low half of LD is bad. The unit holds the discarded high half until
       the pulse, the exit record waits for its answer, and the slot is never
       freed.
   * - ``FIX_DISCARD_WARP``
     - The discard holds for the warp of the poisoned access only.
     - The high half of ST1 is bad, and a load of the second warp that the
       unit holds at that time is answered with poison.
   * - ``FIX_RESET_DISCARD``
     - A reset ends every discard.
     - The high half of ST1 is bad and a reset follows. In the next launch ST1
       is discarded, and the trap names ST1 although it has no bad lane.
   * - ``FIX_RESET_ANSWERS``
     - No answer for an access presented before a reset is returned after it.
     - The unit answers ST1 and a reset follows. The answers are delivered
       after the reset, for a warp that no longer exists.
   * - ``FIX_RESET_ACCESSES``
     - An access presented before a reset and not performed by then is never
       performed.
     - ST1 is presented and a reset follows. The next launch presents ST1 with
       the same tag while the unit still holds the old one. Without that check,
       the old ST1 is performed after the next launch and writes its word.
   * - ``FIX_PRESENT_ORDER``
     - The collectors present the loads and stores of a warp in program order.
     - The low half of LD is presented before ST1. If it is bad, ST1 is
       discarded and the trap names ST1, which did not fault.
   * - ``FIX_HALF_ADJACENT``
     - No access of the warp comes between the two halves of an access.
     - The low half of LD, the low half of ST2 and the high half of LD are
       presented in that order. LD returns 1 in its low half and 2 in its high
       half.
   * - ``FIX_SEND_HIGH``
     - The high half of a squashed access whose low half was presented is
       still sent.
     - The watchdog fires after the low half of ST2 was presented. The high
       half is withdrawn, the unit waits for it, and the warp never drains.
   * - ``FIX_WITHDRAW``
     - A squashed access that was not presented is withdrawn.
     - The watchdog fires after ST1 issues and before it is presented. ST1 is
       presented later and performed.
   * - ``FIX_STORE_WAIT``
     - A store issues only after every older ALU, FMA, SFU, media and control
       instruction has completed.
     - ST2 is presented while the ALU instruction is in flight, and the ALU
       result is poisoned. Nothing discards ST2, and the word holds 2.
   * - ``FIX_BAR_WAIT``
     - BAR issues only when the warp has no valid entry.
     - BAR issues with both stores in flight, and the warp leaves the barrier
       before they are performed.
   * - ``FIX_DONE_AFTER_DRAIN``
     - The pulse follows the exit record, which follows the drain.
     - The high half of LD is bad and ST2 is queued behind it. The pulse comes
       when the trap ends the warp, and the unit then performs ST2.
   * - ``FIX_DONE_BEFORE_LAUNCH``
     - The unit has taken the pulse before the next launch into the slot.
     - ST1 faults and the slot is launched again before the pulse arrives. The
       new ST1 is discarded and the trap names it.

The following points were left open by the rules above and were decided for
the model.

* The unit drops every access that it holds and has not performed when a reset
  comes. The rules above only say that no result is returned for it, and
  ``FIX_RESET_ACCESSES`` shows that a store performed after the next launch
  changes the memory of the new program.
* A store that is presented and not discarded counts as performed under the
  watchdog, as in Traps and squashed instructions. A store presented after a
  poisoned access of its warp is discarded, even when the watchdog fires
  before the poisoned result is released.
* The unit answers a store whose low half is bad once the high half has
  arrived. The rules allow an earlier answer. It changes nothing that the block
  sees, because no access of the warp comes between the halves and the entry
  completes with its second half.
* Load data are checked at retire. A half that arrives clean before the
  poisoned other half of a faulting load can be written, and a trapped warp
  never reads that register again.
* A fault is seen, and the younger instructions are squashed, in the step that
  releases the poisoned result or the ALU result.

The model leaves out the following.

* The SIMT unit and its group switches.
* Register hazards, the limit of eight pending entries, collector and credit
  limits and the port arbiter. Only the hazard rules of stores, BAR and
  control instructions are kept.
* Cycle timing. The watchdog fires in any state rather than at its limit, and
  neither an instruction that issues in the cycle a fault is seen nor the
  barrier timeout is modelled.
* Faults, stores and the discard of the second warp, a second partition, and a
  barrier of more than one warp.
* The name in the watchdog's trap record, which is not checked.
* More than one word of memory.

The figures below are from ``make model`` on two threads of a shared machine.
Setting ``HALF_COUNT`` to 1 gives the full-rate port. No make target runs that
configuration. One run of a copy of the model with that setting passed with
17,016 states in 1 s. The half-rate switches give no counterexample at full
rate.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - time
   * - lsu_order
     - 190,932
     - 12 s

Register block
--------------

The registers are reached through an APB4 completer with 32-bit data. A transfer
completes in its first access cycle. ``apb_pslverr`` is raised for an unmapped
address, a write to a read-only register, a read of a write-only register, or a
write whose ``apb_pstrb`` is not 0xF, and such a write changes nothing.
``apb_pprot`` is ignored.

===========  =====  =====  =======================================================
Port         Dir    Width  Description
===========  =====  =====  =======================================================
apb_psel     in     1      select
apb_penable  in     1      access phase
apb_pwrite   in     1      write
apb_paddr    in     12     byte address
apb_pwdata   in     32     write data
apb_pstrb    in     4      write strobes
apb_pprot    in     3      protection (ignored)
apb_prdata   out    32     read data
apb_pready   out    1      ready, high from the second cycle after reset
apb_pslverr  out    1      error
irq          out    1      interrupt, level
===========  =====  =====  =======================================================

======  ===============  ======  ============  ===================================================
Offset  Name             Access  Reset         Fields
======  ===============  ======  ============  ===================================================
0x000   CTRL             RW      0x00000001    [0] RFC_EN, [1] ICACHE_INV (write 1 to invalidate,
                                               reads 0), [2] IRQ_EN_NOT_EMPTY, [3] IRQ_EN_OVERFLOW
0x004   QUANTUM          RW      0x00000400    [15:0] cycles an active warp keeps its slot while a
                                               ready pending warp waits
0x008   CODE_BASE        RW      0x00000000    [31:3] first valid PC
0x00C   CODE_LIMIT       RW      0xFFFFFFF8    [31:3] end of the code window (exclusive)
0x010   BAR_TIMEOUT      RW      0x00FFFFFF    [23:0] barrier timeout in cycles
0x014   WATCHDOG         RW      0x00FFFFFF    [23:0] watchdog limit in cycles
0x018   ERRQ_STATUS      RW1C    0x00000000    [5:0] records held (read only), [8] overflow, write 1
                                               to clear it and ERRQ_LOST
0x01C   ERRQ_LOST        RO      0x00000000    records lost while the queue was full
0x020   ERRQ_POP         WO                    any write removes the head record
0x024   ERRQ_INFO        RO      0x00000000    head record: [5:0] warp, [11:8] cause, [31:16] CTA
0x028   ERRQ_PC          RO      0x00000000    head record PC
0x02C   ERRQ_MASK        RO      0x00000000    head record lane mask
0x030   COUNTER_CLEAR    WO                    any write clears every counter
0x034   ID               RO      0x00003000    [0] half rate, [15:8] warp slots (48)
0x038   YIELD_QUANTUM    RW      0x00000040    [7:0] taken backward branches before a group
                                               yields to another runnable lane (0 acts as
                                               1), latched by each warp at its launch
0x040   CYCLES           RO      0             cycles since the counters were cleared
0x044   ISSUED_P0        RO      0             instructions issued by partition 0
0x048   ISSUED_P1        RO      0             instructions issued by partition 1
0x04C   BANK_READS       RO      0             row reads of the main banks by collectors
0x050   BANK_WRITES      RO      0             row writes of the main banks
0x054   RFC_READ_HITS    RO      0             source operands served wholly by the RFC
0x058   RFC_ALLOCS       RO      0             RFC allocations
0x05C   RFC_EVICTIONS    RO      0             dirty RFC entries written to the banks
0x060   BANK_CONFLICTS   RO      0             cycles in which a bank read waited for its bank
0x064   PORT_WAIT        RO      0             cycles in which a ready shared-port request waited
0x068   SWITCHES         RO      0             group selections after a switch
0x06C   YIELDS           RO      0             switches made by YIELD or by the quantum
0x070   ICACHE_MISSES    RO      0             line fills started, one AXI burst each (a
                                               lookup that joins a fill in progress is not
                                               counted)
0x074   TRAPS            RO      0             warp traps (launch errors are not counted)
======  ===============  ======  ============  ===================================================

Bits outside the listed fields read as zero and ignore writes. The counters are
32 bits wide and wrap. The ID register reads 0x00003001 in the half-rate
variant.

The error queue holds 32 records. The head record reads as zero when the queue
is empty, and ERRQ_POP on an empty queue does nothing. A pop acts in its access
cycle, so the head registers and ERRQ_STATUS show the next record from the
following cycle. Up to three records can arrive in one cycle, from the two
partitions and from a failed launch, and they enter in that order. A record
that finds the queue full is counted in ERRQ_LOST and sets the overflow bit,
which stays set until it is cleared. When a record is lost in the cycle that
the overflow bit is cleared, the bit stays set and ERRQ_LOST counts that
record. A pop in the same cycle makes room for one
arriving record.

``irq`` is high while IRQ_EN_NOT_EMPTY is set and the queue is not empty, or
while IRQ_EN_OVERFLOW is set and the overflow bit is set.

Clearing RFC_EN writes every dirty register-file cache entry back to the banks
and stops new allocations. The results of programs do not depend on RFC_EN.
Writing ICACHE_INV invalidates both L0 caches. Fetches that are outstanding at
that moment complete, and their lines are not kept. Changes of CODE_BASE and
CODE_LIMIT apply to fetches that start after the write, and should be made while
no warp runs. A new watchdog limit or barrier timeout applies to the counts in
progress. A new YIELD_QUANTUM applies to the warps launched after it.

Trace
-----

Each partition has a trace port with three records per cycle, all without
ready.

=========================  =====  ===============  =============================================
Port                       Dir    Type             Description
=========================  =====  ===============  =============================================
trace_issue_valid          out    [P]              an instruction issued
trace_issue                out    trace_issue_t    warp slot, entry, sequence, PC, lane mask,
                                                   opcode
trace_stall_valid          out    [P]              nothing issued in this cycle
trace_stall                out    stall_reason_e   reason why nothing issued
trace_retire_valid         out    [P]              an instruction retired
trace_retire               out    trace_retire_t   warp slot, sequence, squashed
=========================  =====  ===============  =============================================

Every issued instruction has an issue record, including control instructions,
NOPs and instructions that carry a fetch or decode fault. Sequence numbers count
the issued instructions of a warp from 0 at launch and wrap at 16 bits. Every
issued instruction later has exactly one retire record, and the retire records
of a warp are in program order. ``squashed`` is set when the instruction had no
architectural effect, because it faulted or is younger than a fault. The entry
field of the issue record is the ``tag.entry`` of its dispatch, so results can be
matched to issue records by warp and entry. An entry is reused only after its
retire record.

From the first rising edge of ``clk`` after the release of ``rst_n``, exactly
one of ``trace_issue_valid`` and ``trace_stall_valid`` of a partition is high in
every cycle. ``trace_stall`` is valid with ``trace_stall_valid``. A record in
cycle C describes the scheduler's pick in cycle C-2 and its select in C-1, the
two cycles that lead to an issue in C.

==============  =====  ==============================================================
stall_reason_e  Value  Meaning
==============  =====  ==============================================================
NoWarp          0      no warp was running
Control         1      a control instruction of the warp was issued and not yet
                       completed by the SIMT unit, which includes a group switch
                       and a wait at a BAR
Buffer          2      the warp had no instruction left to pick: its instruction
                       buffer was empty, or both entries were already taken by the
                       pick and select stages
Scoreboard      3      the instruction had a hazard: RAW, WAW or WAR, a store behind
                       an older ALU, FMA, SFU or media instruction, a BAR behind older
                       instructions, an instruction behind a control instruction, or
                       no free pending-write entry
Credit          4      the shared port of the instruction had no free credit in the
                       partition (at half rate, for the SFU, also when the SFU credit
                       was not offered to the partition)
Collector       5      the instruction needed a collector and none was free after the
                       picks in flight
Cancel          6      a warp was picked in cycle C-2, and its select in cycle C-1 was
                       cancelled
Other           7      the warp was killed or stopped by a fault, its demotion was
                       chosen, it was launched, or its RFC slot was flushing
==============  =====  ==============================================================

A warp is running when it is bound to an active slot, has not ended and has not
been demoted. The reason is chosen as follows. If the pick of cycle C-2 chose a
warp, the reason is Cancel. Otherwise, if no warp was running in cycle C-2, it
is NoWarp. Otherwise each running warp is given the first reason of the order
Other, Control, Buffer, Scoreboard, Credit, Collector that applies to it, judged
on the instruction it would issue next. The record carries the reason that
comes last in that order among all running warps, which names the obstacle that
the most advanced warp met.

The pick of cycle C-2 judges a warp on registered state of cycle C-3 (scoreboard
ready, buffer valid bits, SIMT-unit wait, kill, stop, launch) and on the
credits, collectors and demotion choice of cycle C-2. That state is internal, so
a testbench can check exactly that one record is valid per cycle and when
Cancel applies. The other reasons classify the cycles for a performance
breakdown, and a reference model is not expected to predict them.

Traps and squashed instructions
-------------------------------

Once a fault of a warp is seen (a poisoned result, a faulting control
instruction, a fetch or decode fault reaching issue, the watchdog or a kill),
no further instruction of the warp issues. An instruction that issues in the
same cycle as the fault is seen has an issue record, retires squashed and has
no effect. A control instruction among them changes no thread state, convergence
barrier, mask, memory or fetch state.

A squashed instruction that has not been presented at an execution port by the
end of the cycle in which the fault is seen is withdrawn and never appears
there. An instruction is presented once its
dispatch valid is high at its port, and from then on it is sent, as the
handshake rules require, and its result must be returned. Write-back accepts
and drops that result, and the retire record is squashed. At half rate, when
the low half of an instruction has been presented, the high half follows and
both results must be returned.

A store issues only after every older ALU, FMA, SFU, media and control
instruction of its warp has completed, and it does not wait for older loads and
stores. A fault of one of those older instructions is seen before the store can
issue, so a store is squashed after it was presented in two cases only:

* An older load or store of the warp is answered with ``poison``. The store was
  presented after it, so the load-store unit discards it (see Load-store port),
  with both halves at half rate, and it has no effect.
* The watchdog traps the warp. A store presented before the watchdog record,
  and not after a poisoned access of its warp, is performed, at half rate with
  its high half, although its retire record is squashed. The trap record of
  the watchdog names the next instruction that the warp would have issued,
  which is younger than any presented store.

A kill comes only after a trap record, and every store that it finds in flight
is already squashed for one of these reasons. A testbench that checks memory
must therefore accept the writes of a store that was presented before its
warp's watchdog record and not after a poisoned access of its warp, and must
reject every other write of a squashed store. A faulting store writes no lane
at either rate. The warps of a CTA that wait at a barrier are released only
once a killed warp of the CTA has drained, so a store of the killed warp that
is still performed never lands after they leave the barrier.

A record is in the error queue, as ERRQ_STATUS and ``irq`` show it, from the
fourth cycle after the fault is seen. Except under the watchdog, the record
also waits until the faulting instruction is the oldest of its warp, and is
then in the queue from the third cycle after the retire record of the warp's
previous instruction. Each partition takes one record per cycle, the lowest
warp first, so a record is one cycle later for each record of a lower-numbered
warp of its partition that is taken before it. Except under the watchdog, the
record is in the queue no later than the cycle after the squashed retire
record of the faulting instruction. The fault is seen as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cause
     - Cycle in which the fault is seen
   * - illegal encoding, register range, PC window, misaligned PC, fetch error
     - the cycle of the instruction's issue record
   * - barrier partial mask
     - 4 cycles after the issue record of the BAR, at the earliest
   * - convergence deadlock
     - 7 cycles after the issue record of the instruction that made the
       switch, at the earliest
   * - barrier timeout
     - BAR_TIMEOUT + 10 cycles after the issue record of the first BAR at the
       barrier, at the earliest, for every warp that waits there
   * - poisoned result
     - 2 cycles after the poisoned result is transferred (at half rate, the
       later half), at the earliest
   * - watchdog
     - WATCHDOG + 2 cycles after the latest of the warp's last issue record,
       the last cycle in which it waited at a barrier, and the cycle after its
       launch was accepted

The control faults are seen later when the SIMT unit of the partition takes
control operations of other warps first, one per cycle, and a poisoned result
is seen later when it waits in write-back. The record of a failed launch is in
the queue from the third cycle after the launch is accepted.

Ordering where requests meet
----------------------------

==============================================  =================================================
Case                                            Outcome
==============================================  =================================================
two results of one warp in one cycle            both are written, in any order. They never name
                                                the same register (the scoreboard holds WAW)
a result and a read of the same register        the reader can issue from the third cycle after
                                                the result is accepted, and reads the register
                                                only after it is written, so it sees the result
a store and a later load of the same warp       the load can issue before the store's result.
                                                Both are presented in program order and
                                                performed in that order, so the load reads
                                                the store's words
a store and older instructions of its warp      the store issues after every older ALU, FMA,
                                                SFU, media and control instruction has
                                                completed, in any order with older loads and
                                                stores (the rule of Traps and squashed
                                                instructions)
a BAR and older instructions of its warp        the BAR issues after every older instruction
                                                has completed, so every warp that leaves the
                                                barrier sees the warp's stores
loads and stores of one warp                    presented in program order, at half rate with
                                                no load or store of the warp between the two
                                                halves of one, and performed in that order
an access after a poisoned access of its warp   not performed and answered with poison, in any
                                                cycle up to the warp's ``lsu_warp_done`` pulse
a watchdog trap after a poisoned access         a store of the warp presented after the
                                                poisoned access is discarded and writes
                                                nothing, although the record names the
                                                watchdog
a kill or trap during a group selection         a selection whose redirect would come after
                                                the cycle in which the fault is seen is
                                                dropped with no redirect and is not counted
                                                in SWITCHES or YIELDS, and the warp issues
                                                nothing more
a YIELD_QUANTUM write and a launch              a launch accepted after the cycle in which the
                                                write completes latches the new value, and
                                                one accepted in that cycle or before latches
                                                the old value
a killed warp and its CTA's barrier             the killed warp counts as ended once its exit
                                                record is loaded, after its drain
a kill of a warp that ended on its exit event   the warp is not counted again at its barrier,
                                                and its exit record reports the trap
``lsu_warp_done`` and an access of its warp     cannot meet, because every access of the warp
                                                is answered before the pulse and the next
                                                belongs to a later launch
several warps ready for one shared port         the oldest request wins, see the 8-cycle bound
launch into a slot with a pending exit record   a launch accepted before the cycle in which the
                                                record is accepted fails the free-slot check,
                                                and one accepted in that cycle or later finds
                                                the slot free
two trap records in one cycle                   partition 0, then partition 1, then a launch
                                                error
fault and younger fault seen in reverse order   the older fault is recorded, once
EXIT while an older instruction is in flight    the older instruction completes, and a trap of it
                                                is reported in its record and the exit record
barrier release and timeout in one cycle        the release wins
a result for a squashed instruction             accepted and dropped
==============================================  =================================================
