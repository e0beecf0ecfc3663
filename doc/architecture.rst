Architecture
============

Oruro-WS holds 48 resident warps of 32 threads in two partitions of 24 warps.
Each partition (``orw_partition``) has its own fetch, decode, scoreboard,
scheduler, SIMT unit, register-file half, register-file cache (RFC), operand
collectors and write-back. The partitions share the SFU, load-store (LSU) and
media ports through ``orw_port_arb``, the warp controller ``orw_warpctl`` with
its 16 CTA barriers, and the trap unit ``orw_trap`` with the APB register
block. The block has one clock and one active-low asynchronous reset, and every
control flop is reset.

The instruction set is defined in the Instruction set specification and the
ports and registers in the Interface specification. This manual describes how
the RTL implements them. The RFC rules are given in full in the Register-file
cache protocol and are only summarized here. Where the RTL departs from the
architecture of the Design review, the section of the unit ends with a list of
the differences.

::

                       AXI4 read (x2)            CTA dispatcher        APB4
                            |                          |                 |
   +------------------------v-----------------+  +-----v--------+  +-----v-------+
   | orw_partition (x2)                       |  | orw_warpctl  |  | orw_trap    |
   |  orw_fetch -> orw_decode (buffers)       |  +--------------+  +-------------+
   |  orw_scoreboard   orw_sched   orw_simt   |
   |  orw_collect <-> orw_rfc                 |    ALU, FMA
   |      |  \-> orw_rf <- orw_wb <-----------|<----------------- results
   +------|-----------------------------------+
          +---- ALU, FMA -----------------------------------------> execution units
          +---- SFU, LSU, media --> orw_port_arb -----------------> shared units

Parameters
----------

Every constant and every struct that crosses a unit boundary is in
``orw_pkg``. Constants that only one unit pair uses are in small packages next
to it (``orw_front_pkg``, ``orw_sched_pkg``, ``orw_collect_pkg``,
``orw_rfcwb_pkg``, ``orw_simt_pkg``). The variant is chosen by the
``HalfRate`` parameter of ``orw_top``.

.. list-table::
   :header-rows: 1

   * - Constant
     - Full rate
     - Half rate
   * - lanes per warp
     - 32
     - 32
   * - lanes per execution port
     - 32
     - 16
   * - port transfers per instruction
     - 1
     - 2
   * - SFU occupancy per transfer (cycles)
     - 4
     - 8
   * - LSU and media occupancy per transfer (cycles)
     - 1
     - 2
   * - warps per partition, active slots
     - 24, 8
     - 24, 8
   * - collectors per partition
     - 8
     - 8
   * - RFC entries per active slot
     - 6
     - 6
   * - pending-write entries per warp
     - 8
     - 8
   * - convergence barriers per warp
     - 16
     - 16

The SIMT unit (``orw_simt``: warps, lanes and convergence barriers), the
RFC (``orw_rfc``: lanes, slots and entries per slot) and write-back
(``orw_wb``: lanes, warps, slots and entries per slot) take their sizes as
module parameters whose defaults are the values above. The formal proofs build
the SIMT unit at 4 warps, 4 lanes and 3 convergence barriers, and the RFC with
write-back at 4 lanes, 4 warps, 2 slots and 2 entries per slot. The port
arbiter is proved at its full size.

Pipeline overview
-----------------

An instruction of one warp passes the units below in order. Cycle numbers are
counted from the issue cycle I, the cycle in which ``sched_issue_valid`` and
the issue trace record are high, and from the cycle R in which write-back
accepts the instruction's result.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Step
   * - I-2
     - ``orw_sched``
     - pick
   * - I-1
     - ``orw_sched``
     - select, pop of the instruction buffer, predicate read
   * - I
     - ``orw_sched``, ``orw_scoreboard``, ``orw_collect``, ``orw_rfc``
     - issue, scoreboard entry and collector allocated, RFC lookup and
       capture, bank arbitration
   * - I+1
     - ``orw_rf``
     - bank read from the registered bank address
   * - I+2
     - ``orw_collect``
     - bank lanes merged into the dispatch register
   * - I+3
     - port
     - dispatch valid
   * - R
     - ``orw_wb``
     - result accepted into the skid buffer, early wake-up
   * - R+1
     - ``orw_wb``
     - stage 1
   * - R+2
     - ``orw_wb``
     - stage 2, register, RFC or predicate write and scoreboard release
   * - R+3
     - ``orw_sched``
     - earliest issue of a dependent instruction

An instruction whose operands all hit the RFC, or which has no register
source, needs no bank read. Its dispatch register is loaded at the end of I+1
and its dispatch is valid at I+2. A warp can issue in consecutive cycles. The
rules that let a dependent issue before its producer's write are given under
Wake-up and operand timing.

Fetch
-----

``orw_fetch`` picks one warp per cycle, reads the L0 instruction cache and
hands up to two instructions of that warp to decode. The cache is 4 KB, two-way
set associative with 64-byte lines (32 sets). Tags, valid bits and one LRU bit
per set are flops, and the data is one 256x128 single-port macro behind the RAM
wrapper, addressed by way, set and 16-byte beat.

.. list-table::
   :header-rows: 1

   * - Stage
     - What happens
     - Registers at its end
   * - Select
     - Round robin among warps that are running, eligible
       (``sched_fetch_eligible``), not in the lookup or data stage, not waiting
       on a miss and with instruction-buffer credit. Warps that waited on a
       refilled line go first. Two instructions are fetched when the buffer is
       empty and the PC is 16-byte aligned, one otherwise.
     - ``lookup_*_l``
   * - Lookup
     - Code-window and alignment check, tag compare, macro read on a hit,
       miss-register allocation or merge on a miss.
     - ``data_*_d``, macro read data
   * - Data
     - Word selection, stop after BRA, BRX, BSYNC, BAR, EXIT, YIELD or a fault, PC
       advance, return of the credit of undelivered slots.
     - ``fetch_decode_packet``

Each warp holds its fetch PC, a run bit and a credit count of two, the depth of
its instruction buffer. A credit is taken at select and returned when decode
pops the entry or when the data stage delivers fewer instructions than were
reserved. After a redirecting opcode or a fault the run bit is cleared, and the
warp fetches again only when ``orw_simt`` sends the next PC. A launch loads
the start PC into the fetch PC and clears the run bit a cycle later, and the
SIMT unit then sends the start PC as a redirect.

A hit in a cycle in which a refill beat writes the macro is dropped and
fetched again, because the refill owns the macro. A fault (PC outside the code
window, misaligned PC, or a line that returned an error response) is delivered
as a single fault packet. When the second word of a pair lies at or above
CODE_LIMIT, only the first word is delivered, so the second is looked up alone
and faults there.

Misses
~~~~~~

``orw_fetch_miss`` has two miss registers, each with the line address, the
chosen way, a beat count, an error bit and a bitmap of waiting warps. A miss to
a line that a register is already fetching joins that register. A miss that
finds neither a matching nor a free register is refused, and its warp joins a
queue of refused misses in arrival order. While the queue holds a warp, a free
register is given only to the warp at its head, which fetches first while a
register is free. The other queued warps keep fetching, so a queued warp can
still hit or join a refill, and it leaves the queue at its first lookup that is
not refused or when it stops fetching. A refused miss is therefore given a
register after at most 23 other misses, those of the other warps of the
partition that were refused before it, and no miss that arrives later is given
a register first.

The victim is an invalid way first, then the LRU way, and a way that is being
refilled or still holds a line whose waiters have not looked it up is never
chosen.

The AR channel sends one 4-beat INCR burst of 16-byte beats per register with
the register number as ARID. Read data is accepted every cycle and registered
for one cycle before it is written into the macro. The line becomes valid after
its last beat, unless a beat had an error response or an invalidate arrived
during the refill. After the last beat the register holds its waiters, which
have fetch priority, until each of them has looked the line up once or has left
(redirect, flush or loss of eligibility). A waiter of a line with an error
takes a fetch-error fault on its next lookup. ICACHE_INV clears every valid bit
and marks refills in progress as stale, so their lines are not kept.

Differences from the reviewed architecture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* BAR stops fetch like BRA, BRX, BSYNC, EXIT and YIELD.
* Fetch eligibility comes from the scheduler (running, not killed, head not
  in a long wait). A barrier wait is not part of it, but such a warp is
  demoted at once and then loses eligibility.

Decode and instruction buffer
-----------------------------

``orw_decode`` decodes the fetch packet combinationally into ``inst_t`` and
writes it into the two-entry buffer of the warp in the same cycle
(``buffer_entry_q``, 24 warps by 2 entries). Entry 0 is the head. Each of the
two word decoders (``orw_decode_word``) checks the opcode, the reserved field,
every unused field and hint, the compare codes of FSETP and the predicate
destination, and compares every register index the format uses against the
warp's register count. An illegal word or an out-of-range register makes a
fault entry with its cause and PC, which takes the place of the instruction in
program order. A fetch fault replaces the first slot. BSSY and BSYNC carry
their convergence barrier number in ``inst.barrier``.

The head and the entry behind it (``decode_sched_next``), each with its valid
bit, go to the scheduler and the scoreboard. The scheduler pops at most one
entry per cycle, in its select stage, and only when the select is not
cancelled. ``decode_sb_next_pc`` is the PC of the oldest unissued instruction
(the head, else a packet arriving this cycle, else the fetch PC), used for
watchdog records. In the cycle of a launch flush the buffer and the arriving
packet still belong to the slot's previous warp, so the fetch PC, which then
holds the start PC, is given. A kill or a launch of the warp empties its buffer, and a pop
of a buffer that is being emptied is ignored.

Scoreboard
----------

``orw_scoreboard`` keeps, for each warp, eight pending entries in a circular
table with head and tail pointers. Every issued instruction takes the tail
entry, including control instructions, NOPs and fault entries. An entry holds
valid, woken, done, fault and cause bits, the destination (register or
predicate), its next-use hint, the port, load and store flags, the PC, the lane
mask and a squash bit. The entry number is the ``tag.entry`` of the dispatch,
so write-back reads the destination by tag without a search.

``orw_scoreboard`` holds the entry table, the head and tail pointers, the
sequence numbers and the stop and trap state of each warp. The hazard checks
and the ready, depend, long-wait and drained registers are placed in
``orw_scoreboard_ready``, and the retire and trap grants with the retire trace
and the trap record in ``orw_scoreboard_retire``.

.. list-table::
   :header-rows: 1

   * - Stage
     - What happens
     - Registers at its end
   * - Issue (I)
     - The issuing instruction is written into the tail entry.
     - entry table
   * - Hazard check
     - Every cycle, the head of each warp is checked against the eight entries
       and the issuing instruction, and the entry behind the head against the
       same set and the head, under every rule below.
     - ``sb_sched_ready``, ``sb_sched_depend``, ``sb_sched_wait_long``
   * - Retire
     - One warp per cycle, round robin, whose head entry is done retires it.
     - ``sb_trace_retire``
   * - Trap grant
     - The lowest warp whose head is a fault (or whose watchdog fired) is
       granted.
     - ``trap_stage_*_q``
   * - Trap record
     - The PC, cause and lane mask of the head entry are read.
     - ``sb_trap_event``

An entry that is valid and not done is pending. It is woken when write-back
sends a wake-up for its tag (``wb_sb_wake_*``) and done when write-back
releases it, when the SIMT unit completes it or when a collector drops it. A
stall report for its tag (``wb_sb_stall_*``) clears the woken bit again. The
hazard check of a cycle already counts the wake-ups, stall reports and releases
of that cycle, so that the ready registered at its end reflects them. The
instruction of the same warp in the issue stage counts as a valid, pending entry
that is not woken, in the tail entry, for every rule. An instruction is ready
(``orw_scoreboard_hazard``) when a free entry exists and none of the following
holds:

* a register source, the guard predicate or the SEL predicate is the
  destination of a pending entry that is not woken (RAW),
* it writes the destination of a pending entry (WAW),
* it is a store and a pending entry belongs to the ALU, FMA, SFU or media port,
* a pending entry is a control instruction, which the SIMT unit has not yet
  completed.

In addition a register destination must not be an unread source of an older
instruction. The sources come from every collector that has not yet read them
and from the issuing instruction. Every source of an instruction of the warp
issued in either of the two cycles before also counts as unread, whatever the
collectors report, because their report of an issued instruction is not seen
by the check until the third cycle after its issue. A BAR is ready only when the warp has no
valid entry at all. A fault entry needs only a free entry.

A store waits for the completion of those entries, not for their retire,
because the fault of such an entry is seen in the cycle in which it completes
and stops the warp before the store can be picked. Apart from the register
hazards, loads and stores do not wait for older loads and stores of their warp.
The load-store unit performs them in the order in which they are presented and
contains the fault of one of them (see Loads and stores).

The check of the entry behind the head assumes that the head issues first. The
head counts as one more valid, pending entry that is not woken, its sources
count as unread, and two free entries are needed. The entry behind the head is
not ready when the head is a control instruction or a fault entry, so no
instruction follows a control instruction of its warp until the SIMT unit
completes it. ``sb_sched_ready`` has
one bit for the head and one for the entry behind it. ``sb_sched_depend`` gives,
for each of the two, the woken entries that it reads, which the scheduler checks
again at select (see Wake-up and operand timing).

``sb_sched_wait_long`` marks a head that waits for the load-store unit. A load
or store counts as unanswered while it is pending and not woken. The head waits
long when an unanswered load or store blocks it under the rules above (a BAR
is blocked by every pending entry), or when no entry is free and the oldest
entry is an unanswered load or store. A store holds its entry until it is
answered, which takes as long as a load, and without the full-table case a warp
would keep its active slot for the whole memory latency. A fault entry at the
head never waits long, and a warp whose instruction buffer is empty is not in a
long wait.

The wait ends in the first cycle whose hazard check counts the entry as woken
or done, whichever comes first, so ``sb_sched_wait_long`` is low from R+1 when
the entry is woken at R. A stall report clears the woken bit, and the wait
rises again until the release. A half-rate access whose halves are accepted in
consecutive cycles sends no wake-up, and its wait ends when the entry is
released.

Entries complete through ``wb_sb_release_*`` (at half rate after both halves),
through ``simt_sb_complete_*`` for control instructions, and through the
collector drop of a squashed instruction, one per cycle. Fault entries are done
at issue.

A warp's fault is seen in the cycle in which a poisoned result of it is
released, one of its control instructions completes with a fault, one of its
fault entries issues, its watchdog pulses or its kill rises. In that cycle
``sb_sched_fault`` is high for the warp, and from the next cycle on
``sb_sched_stopped`` is high. The scheduler then issues nothing more of the
warp (see Scheduler). Every entry younger than the oldest fault is marked
squashed. When the fault entry reaches the head, a trap event is sent, the warp
is marked trapped, and from then on every entry retires as squashed. The
watchdog pulse from ``orw_trap`` traps the warp at once, squashes every entry
and names ``decode_sb_next_pc`` and the active mask in its record. Retire
records leave in program order per warp and carry the sequence number.

Scheduler
---------

``orw_sched`` keeps up to eight of the 24 warps active, each bound to one
active slot, and issues at most one instruction per cycle. It holds the
readiness registers, the shared-port credits and the select stage. The pick,
with the launch order and the greedy and starvation state, is made in
``orw_sched_pick``, the issue register and its copies are held in
``orw_sched_issue``, and promotion and demotion are done in ``orw_sched_slot``.

.. list-table::
   :header-rows: 1

   * - Stage
     - What happens
     - Registers at its end
   * - Pick (I-2)
     - One candidate is chosen. A starved candidate wins first, then the greedy
       warp, then the oldest by launch order.
     - ``pick_*_q``, credit taken
   * - Select (I-1)
     - The head of the picked warp is read, the lane mask (active mask and
       guard) and the SEL predicate lanes are formed, and the buffer is
       popped, unless the select is cancelled.
     - ``sched_issue``, ``sched_trace_issue``, ``sched_trace_stall``
   * - Issue (I)
     - The scoreboard, collectors, SIMT unit and RFC act on ``sched_issue``
       or their copy of it.
     -

The pick of a cycle uses registered state of the cycle before: the scoreboard
ready bits, the buffer valid bits, the SIMT-unit wait, kill and stop, and the
occupancy of the pick and select stages. From that occupancy the scheduler
counts the instructions of each warp that are taken: one for a select that
passed in the previous cycle (the instruction now issuing, already popped), and
one for a pick of the previous cycle that is not cancelled (the instruction now
in select). The instruction that the warp would issue next is its head when none
is taken, the entry behind the head when one is, and none when two are.

A warp is a candidate when that instruction exists and is ready in the
scoreboard, the warp is running, not stopped, not killed, not held by the SIMT
unit, not in the cycle after issuing a control instruction and not being
demoted, its RFC slot is not flushing, a collector is free after the picks in
flight when the instruction needs one, and the credit of its shared port is free
when it uses one. A warp can thus be picked in consecutive cycles, for its head
and then for the entry behind it.

The select is cancelled, and the warp does not issue in the next cycle, when:

* the warp's fault is seen in this cycle or was seen before (``sb_sched_fault``,
  ``sb_sched_stopped``), or the warp is killed,
* its buffer has no head, because a kill or launch emptied it,
* a woken entry that the instruction reads (its ``sb_sched_depend`` bits,
  registered at the pick) is neither done nor released in this cycle,
* the warp's demotion commits in this cycle or its RFC slot is flushing,
* the select of the same warp in the previous cycle was cancelled.

A cancelled select does not pop the buffer, returns the shared-port credit, and
releases the collector reserved at the pick. The pick of the same warp made in
the cycle of a cancelled select assumed that the cancelled instruction would
issue first, so it is cancelled too. It does not count as taken in the next
cycle, and its own select is cancelled by the last rule above. The warp's next
pick therefore starts again from its head. Once a warp's fault is seen, its pick
and select stages are cancelled in that cycle in this way, and nothing more of
the warp issues. An instruction that is in the issue stage in the cycle the
fault is seen has already issued. It is younger than the fault, so its entry is
squashed, and the SIMT unit does not apply it (see SIMT unit).

The select takes the entry number and sequence number at the warp's tail, plus
one when an instruction of the same warp issues in the same cycle. It reads
predicates P0 to P6 from the SIMT unit. Lanes that write-back writes into the
same predicate in this cycle (``wb_simt_pred_*``, stage 2) are taken from
write-back instead, so a predicate released in the select cycle is seen.

The greedy warp keeps priority while it stays a candidate or has an
instruction in the pick or select stage. A candidate that has waited 16 cycles
without being picked is starved and goes ahead of the greedy warp. Only the
cycles in which the warp is a candidate count. A cycle in which it lacks only a
free collector or the credit of its port neither counts nor ends the wait, and
the count starts again when the warp is picked or any other condition fails.
Starved candidates are taken in rotation over the warp numbers, so that a warp
that is always ready cannot hold a younger starved warp back.

Each partition holds one credit for the SFU and two for each of the LSU and
media ports. A credit is taken at pick and given back at the grant of the last
transfer, at the drop or withdrawal of a squashed instruction in a collector, or
when the select is cancelled. A grant and a drop in the same cycle return two
credits, so they reach the scheduler as separate signals. The collectors have
one dispatch register per port, so a partition still presents at most one
request per shared port to the arbiter, and the second LSU or media instruction
waits in its collector until the first is granted. At half rate the SFU credit
is shared by both partitions and offered to them alternately by the port
arbiter.

The issue register is held in several copies, so that each of its bits drives
only one group of readers. A copy holds only the fields that its readers decode
and takes the other fields from ``sched_issue``, so every copy equals
``sched_issue`` in every cycle.

.. list-table::
   :header-rows: 1

   * - Copy
     - Readers
     - Fields held
   * - ``sched_issue``
     - scheduler, scoreboard
     - every field
   * - ``sched_collect_issue``
     - collector units
     - warp, entry, fault, opcode, port
   * - ``sched_collect_lookup_issue``
     - RFC lookup of the issuing instruction in the collectors
     - slot, slot valid, source valids, sources
   * - ``sched_collect_read_issue``
     - bank request of the issuing instruction in the collectors
     - warp, lane mask, source valids, sources
   * - ``sched_simt_issue``
     - SIMT unit
     - warp, fault, opcode, port
   * - ``sched_rfc_issue``
     - RFC
     - warp, slot, slot valid, source valids, sources

The lookup and the bank request have a copy each. Synthesis repeats parts of the
tag compares in the bank arbiter and in the row selects of the bank-read flops,
which puts about 2,300 loads on every source bit of the lookup. While the row
adders of the request read the same bits, the compares were buffered at the end
of a chain of 14 inverters, and the path through the hit masks and the arbiter
missed 2.6 ns at half rate.

Every cycle in which nothing issues has a stall record (``trace_stall``), whose
reasons and selection rule are given in the Trace section of the Interface
specification. The reason is found at the pick and registered with the pick
and select stages, so it is aligned with the issue trace.

Promotion and demotion
~~~~~~~~~~~~~~~~~~~~~~

A slot is Free, Run or Flush. A warp is live from its launch until it is
killed or has ended, and a warp stopped by a fault stays live until its kill.
A kill also ends the warp's residency in the scheduler, so the warp is not
live again when the kill falls after its exit record, although the SIMT unit
gives a trapped warp its running group back. A
live warp that is not bound and not in a long wait is promoted into a free slot
whose RFC slot is clean, one per cycle, longest pending first. Promotion binds
the RFC slot (``sched_rfc_bind_*``). A killed warp is never promoted, so once
demoted it stays unbound while it drains.

A warp is in a long wait when its head waits for the load-store unit
(``sb_sched_wait_long``, see Scoreboard) or when it waits at a BAR in the SIMT
unit (``simt_sched_wait_long``). A wait for an SFU result, for any other
result, for a free entry behind any other instruction or for any other control
instruction in the SIMT unit, a group switch included, is not long and never
demotes the warp.
A long wait demotes the warp even when no other warp waits for a slot.

A demotion is chosen in one cycle and committed in the next, and any demotion
commits only in a cycle in which no instruction of the warp is in the select or
issue stage, or was issued in the cycle before. A warp whose demotion is chosen
is not picked, and the choice is held until it commits, so the warp chosen is
never passed over for having an instruction in the stages. Killed and ended warps and warps in a long wait are demoted
first. A warp has ended when its active mask is empty and the SIMT unit holds no operation
of it (``simt_sched_wait`` low). An EXIT that empties the group leaves the mask empty for the
cycles of the selection, while ``simt_sched_wait`` stays high, and the warp's RFC entries must
not be dropped then. When a promotable warp exists
and no slot is free or flushing, a quantum counter runs, and when it reaches
QUANTUM the warp that has been bound longest is demoted. Demotion stops issue
and fetch at once, starts the RFC flush (``sched_rfc_flush_*``) and puts the
slot in Flush. The slot returns to Free once the RFC reports it clean, no
earlier than three cycles after the demotion is committed, and the warp stays
bound (``sched_warp_active``) until then. A demoted warp goes to the back of
the pending order.

A promotable warp is bound within 16 promotions. Each promotion takes the
promotable warp that has been pending longest, a demoted or launched warp goes
behind every pending warp, and at most 15 other live warps of the partition
(24 less the 8 bound and the waiting one) can be pending ahead of it. While
every slot is busy, each promotion takes one quantum turn. The counter runs for
QUANTUM + 1 cycles, the demotion commits once the chosen warp has left the
select and issue stages, the slot flushes for at least three cycles and its
RFC entries are written back, and the promotion follows in the cycle after the
slot is Free and clean. A promotable warp therefore waits for a slot for at most
16 quantum turns, a little over 16 times QUANTUM cycles, and a WATCHDOG setting
must allow for that wait.

Differences from the reviewed architecture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The quantum demotes the warp bound longest, not the one that issued least
  recently.
* A 16-cycle issue-starvation rule overrides greedy-then-oldest.
* At half rate the scheduler still issues up to one instruction per cycle.
  Throughput is bounded by collector and port occupancy instead.

SIMT unit
---------

``orw_simt`` keeps the thread state of every warp of its partition and runs
its control instructions. Each warp has a running mask (the active mask sent to
the scheduler), a runnable mask, a waiting mask and an exited mask, and every
lane of a launched warp is in exactly one of the four. The unit also holds, for
each warp, the 16 convergence barrier masks, the lane pointer, the
backward-branch count, the quantum latched at launch, the predicate registers
P0 to P6 (``orw_simt_pred``) and one pending control operation. All of it is
in flops.

.. list-table::
   :header-rows: 1

   * - State
     - Per warp
     - Per partition (24 warps)
   * - thread PCs, one 32-bit PC per lane
     - 1,024 bits
     - 24,576 flops
   * - barrier of each waiting lane, 4 bits per lane
     - 128 bits
     - 3,072 flops
   * - convergence barriers B0 to B15
     - 512 bits
     - 12,288 flops
   * - running, runnable, waiting and exited masks
     - 128 bits
     - 3,072 flops
   * - lane pointer, backward-branch count, quantum
     - 21 bits
     - 504 flops

The thread PCs are kept per lane, an array of 24 PCs for each lane, because a
BRX writes up to 32 different PCs of one warp in one cycle and a selection
reads all 32 PCs of one warp. The PC of a running lane is not kept, because the
running group's PC is carried by its instructions and is written when the
group is parked. A waiting lane's PC holds the address after its BSYNC, at
which it resumes. A PC keeps all 32 bits, so a misaligned BRX target still
reaches fetch and traps with misaligned PC when its group is selected. The
barrier masks are flops because an EXIT checks all 16 barriers of its warp in
one step.

Operation pipeline
~~~~~~~~~~~~~~~~~~

Every control instruction, including NOP, BSSY and YIELD, runs through the
operation pipeline, and the warp issues nothing else until its operation
completes (``simt_sched_wait``). ``simt_sched_wait_long`` marks a warp that
waits at a BAR, which the scheduler treats as a long wait.

.. list-table::
   :header-rows: 1

   * - Stage
     - What happens
     - Registers at its end
   * - Capture (I)
     - The issued control instruction (or a launch) is stored as the warp's
       pending operation with its step, lane mask, barrier number and PC. Its
       branch target is added from the registered PC and immediate one cycle
       later, before the operation can reach the Read stage.
     - ``slot_q``
   * - Pick (I+1)
     - Round robin among warps whose operation is not waiting for BRX
       targets or a barrier, and whose warp is not in the operation or
       selection stages. No warp is picked in a cycle in which the Lead stage
       holds a selection, so an Output never falls in the cycle of a Commit.
     - warp number
   * - Read (I+2)
     - The warp's masks, barrier masks, waiting-lane barriers, pointer and
       counts are read into the Execute registers. PC + 8 is formed, the
       target is compared with the PC, and the count with the quantum.
     - ``x_*_q``
   * - Execute (I+3)
     - The step is applied. Parked lanes get their PCs, arriving lanes their
       barrier, barrier masks are set, released and cleared, and the outcome
       is decided (continue, switch, or a barrier partial mask trap). End and
       deadlock are decided at Commit.
     - thread state, barrier masks, thread PCs, the Output or Selection
       registers
   * - Output (I+4)
     - For an operation that does not switch, ``simt_sb_complete_*`` and the
       barrier events are valid, and ``simt_fetch_redirect_*`` for every step
       after which fetch stops. NOP and BSSY send no redirect, because fetch
       does not stop after them.
     -

The steps follow the Instruction set specification. BSSY writes the lane mask and the lanes waiting at the barrier into it. BSYNC forms the arriving lanes (lane mask and barrier), the
lanes waiting at that barrier (waiting lanes whose 4-bit barrier matches) and
the release condition, which is that the barrier less the exited lanes, the
lanes waiting at that barrier and the arriving lanes is empty. Lanes that wait
at another barrier do not count. A released BSYNC makes every lane of the group
and the waiting lanes of the barrier the running group at PC + 8 and clears the
barrier. A BSYNC that does not release parks the arriving lanes as waiting,
with PC + 8 and the barrier number, and switches when no lane passes. BRA parks
the not-taken lanes of a partial branch at PC + 8 and continues the taken lanes
at the target. EXIT moves its lanes to the exited mask and then checks every
barrier at once. A barrier is released when some lane waits at it and the
barrier less the exited and waiting-at-it lanes is empty, and its waiting lanes
become runnable with the PCs they hold. YIELD with an empty lane mask continues
at PC + 8 with a redirect, and any other YIELD parks the group at PC + 8 and
switches. A taken backward BRA or BRX increments the backward-branch count up
to the quantum, and when the count reaches the quantum and the runnable mask is
not empty after the step, the running group is parked at the target and the
warp switches.

BRX waits for its targets, which a collector reads like any operand and sends
whole through ``orw_simt_brx``. That unit registers the row and the lowest
lane of the lane mask, then selects the lowest lane's target in one stage and
compares the target of every lane of the lane mask with it in the next, and
hands the target, the mask of lanes that share it (a subset of the lane mask)
and the row to the slot. A resolved row is taken only when the warp's slot
holds a BRX of the same entry that waits for its targets, so a row that
arrives after a kill has completed the BRX writes nothing. The row is written
into the thread PCs of the lanes of the lane mask in that cycle, which is safe
because those lanes are running and their stored PCs are unused. In its
Execute stage a BRX with an empty lane mask continues at
PC + 8. Otherwise the lanes of the lane mask outside the shared mask become
runnable at the targets already written, the lanes of the group outside the
lane mask are parked at PC + 8, and the shared lanes continue at the target.

Group selection
~~~~~~~~~~~~~~~

An operation that switches passes from Execute into the selection stages
instead of Output. The selection reads the state that Execute has just written,
so no bypass is needed, and one selection of each partition is in each stage
at most.

.. list-table::
   :header-rows: 1

   * - Stage
     - What happens
     - Registers at its end
   * - Lead (I+4)
     - The candidates are formed from the runnable mask, less the group that
       has just parked itself when another lane is runnable. The leader is
       picked by rotation from the lane pointer (``orw_pick_rotate``). The
       32 thread PCs of the warp are read from the per-lane arrays.
     - leader (one-hot), PCs of the warp, runnable mask
   * - Select (I+5)
     - The leader's PC is selected from the 32 registered PCs, and the lane
       after the leader is encoded.
     - leader PC, PCs of the warp, runnable mask, next pointer
   * - Compare (I+6)
     - Every runnable lane's PC is compared with the leader's PC on all 32
       bits.
     - new running group
   * - Commit (I+7)
     - The group moves from runnable to running, the pointer moves past the
       leader and the count is cleared. The redirect, completion and switch
       events are valid. They are loaded at the end of Compare, as the
       outputs of Output are loaded at the end of Execute.
     -

No stage holds more than one of the wide steps: the 24:1 read of the PCs and
the 32-lane rotation pick share the Lead stage but lie on separate paths, the
Select stage is one 32:1 one-hot select, and the Compare stage is 32
comparators of 32 bits. When the candidates are empty, the selection still
passes through the stages with no group. At Commit the warp then ends if no
lane waits, which reports the exit to the warp controller as the last EXIT
did, or completes its operation with convergence deadlock if some lane waits.
Each selection stage carries the group that ran the switching instruction. A
Commit that deadlocks, or that belongs to a killed or stopped warp, makes
those lanes running again and removes them from the other three masks. The
trapped warp then keeps a running group, so the scheduler never takes it for
an ended warp and its RFC entries are written back, and the switching
instruction is left without effect, as a precise trap requires. A dropped
selection completes its operation at Commit, never earlier.
The switch event of a commit with a group is counted in SWITCHES, and one made
by YIELD or the quantum also in YIELDS.

BAR checks the lane mask against the live lanes, reports the arrival to the
warp controller and waits for release or timeout. Faults of control
instructions (barrier partial mask, barrier timeout and convergence deadlock)
complete the operation with their cause. A killed warp's pending operation is
completed without effect, even while it waits for targets or a barrier. An
operation of a warp that is stopped (``sb_sched_stopped``, taken as
``sb_simt_stopped``) is treated the same way at its pick, in its Execute stage
and in every selection stage. A selection of a killed or stopped warp sends no
redirect, exit or switch event, and at Commit it only gives the warp back its
switching group. The outputs of Commit are loaded at the end of Compare, and a
kill or stop first seen in the Commit cycle withdraws them in that cycle. The
completion stays, without a fault, so the operation still completes exactly
once. The outputs of the Output stage are not withdrawn, because Execute has
already written the state of that operation. The stop rises in the cycle after
the fault is seen, no later than the first pick of a control instruction issued
in that cycle. Such an instruction therefore changes no thread state, barrier,
mask, memory or fetch state. The stop alone marks the operations to squash,
because a squashed entry always belongs to a stopped warp. A squashed BRX
completes its entry here, not in the collector.

Results of a parked group that are still in flight write their registers and
predicates by the lane mask that they carry, and the scoreboard keeps its
pending entries per warp, so the next group of the warp waits for them as for
its own.

A launch sets the running mask to the launch mask at the start PC and the
exited mask to the other lanes, clears the runnable and waiting masks, the
barrier numbers of the waiting lanes, the barriers, the pointer and the count,
latches the quantum and sends the start PC as a redirect. The warp controller
samples YIELD_QUANTUM in the cycle in which it accepts the launch and sends it
with the launch to the SIMT unit (``launch_yield_quantum``, valid with
``launch_valid``), so the value does not depend on how long the launch waits
there.

Differences from the reviewed architecture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A waiting lane stores its resume address (BSYNC + 8) rather than the BSYNC's
  own PC, so a release by an EXIT needs no adder per lane.

Operand collectors
------------------

``orw_collect`` has eight collector units (``orw_collect_unit``). Each holds
one instruction, three 1024-bit operand rows, three bits per source that
follow its bank read (pending, issued to the address flops, returning from the
macros), the RFC hit mask and the bank and row of each source. An 8x8 age
matrix orders the units by allocation. Every issued instruction that is not a
fault entry and not a control instruction other than BRX takes the lowest free
unit.

``orw_collect`` holds the units, the squash and fault match of the held
instructions, the bank arbiter (``orw_collect_bank_arb``) and the dispatch
registers (``orw_collect_dispatch``). The allocation, the age matrix and the
RFC lookup and bank request of the issuing instruction are made in
``orw_collect_issue``. The BRX register, the drop of squashed instructions,
the credit return and the free count are kept in ``orw_collect_release``.

.. list-table::
   :header-rows: 1

   * - Stage
     - What happens
     - Registers at its end
   * - Issue (I)
     - The unit is taken. The three sources are looked up in the warp's RFC
       slot and hit lanes are captured. A source whose lane mask is not fully
       covered is pending, with its bank and row (base plus register). Each
       bank grants the oldest unit with a pending source in it, lowest source
       first, with the issuing instruction as the youngest. A source named
       twice is read once for both.
     - unit fields, operand rows, bank read row and enable
   * - Bank read (I+1)
     - Each bank reads the registered row, unless write-back writes that bank
       in this cycle. Such a read is void, and its source stays pending and
       requests again.
     - macro output
   * - Merge and dispatch (I+2)
     - The bank row is merged under the inverse of the RFC hit mask. Per port,
       the oldest ready unit, counting a unit whose last read returns in this
       cycle, is loaded into the port's dispatch register with the merged
       lanes, and the unit is freed.
     - dispatch register
   * - Port (I+3)
     - The dispatch register drives the ALU or FMA port or requests the
       shared port.
     -

A unit whose sources are all captured at I is ready at I+1, so its dispatch is
valid at I+2. The bank read row and enable are held in flops placed for their
fan-out, one copy per group of eight macros, because one gate of the arbiter
cannot drive the 32 macros of a bank within the clock. The arbitration moves
into the issue cycle to pay for that register, so the issuing instruction's
request comes from the RFC lookup of the same cycle and its grant only
requires that no older unit requests the same bank. The lookup and the request
start from two copies of the issue register, one for the lookup and one for the
request, which have no other reader. A void read is not counted
in BANK_READS.

Each of the five ports (ALU, FMA, SFU, LSU, media) has one dispatch register.
It loads when it is empty or its transfer happens in the same cycle. At half
rate a unit sends the low 16 lanes and then the high 16 lanes, and the second
half goes ahead of older units. A ready BRX is sent whole to the SIMT unit,
one per cycle, through a register.

A unit that holds a load or store is a candidate for the LSU dispatch register
only when no older unit holds a load or store of the same warp. Each unit keeps
a mask of the units that held a load or store of its warp when it was allocated
(``orw_collect_lsu_order``), taken from the registered warp and port of every
occupied unit, and a bit of the mask clears in the cycle after its unit is
freed. The late clear keeps the dispatch and drop paths off the mask registers,
at the cost of one idle cycle between two loads or stores of one warp when no
other unit is ready for the LSU dispatch register. The mask adds one AND to the
candidate and no compare. A unit is freed when its instruction is loaded into
the dispatch register, at half rate when its high half is, or when it is
dropped. Because the dispatch register holds one request at a time, the loads
and stores of a warp leave the partition in program order at both rates, even
when a younger one has its operands first, and at half rate no load or store
of the same warp comes between the two halves of an instruction. Other warps
are not held back. The 8-cycle bound of the Interface specification (Execution
ports) counts for such a load or store from the cycle after the older one's
transfer at the earliest. At full rate, when the older one is transferred in the
first cycle of its request, the late clear leaves the port idle for one cycle
before the younger request, and that cycle counts toward the bound.

The scoreboard sees every unread source through ``collect_sb_war_*``, from the
cycle after issue until its bank data has returned, so a granted read that
turns out void still counts as unread. The free count given to the
scheduler is registered and counts the allocations and releases of the current
cycle.

Squashed instructions
~~~~~~~~~~~~~~~~~~~~~

A unit whose instruction is squashed requests no bank and no port. Squashed
units are dropped one per cycle, lowest first. The drop completes the
scoreboard entry and returns the shared-port credit. A squashed BRX is dropped
without a completion, because the SIMT unit completes its entry (see SIMT
unit).

A squashed instruction that has not been presented at an execution port is
withdrawn. An instruction is presented from the cycle its valid is high at the
ALU or FMA port, or from the cycle the port arbiter shows its request on the
shared port (``arb_collect_hold``). A dispatch register whose instruction is
squashed before that is emptied, its shared-port request falls, and the
instruction is dropped like a squashed unit, which completes its entry and
returns its credit, at the earliest one cycle after the request fell. A
presented instruction is never withdrawn, since a valid stays high until its
transfer. It is sent, its result returns and write-back drops it. At half rate
the high half of an instruction whose low half was presented is sent as well,
and the credit returns with its grant. Such a unit is never dropped, so its
entry completes only when write-back has released both halves, and the warp is
not drained before that. Both rates follow the same rules.

Because the squash bits of the scoreboard rise two cycles after a fault is
seen, the collectors also take the faults of the current cycle from their
sources: the poisoned releases of write-back, the faulting completions of the
SIMT unit, the watchdog pulse and the kill of each warp. An instruction held
in a unit or a dispatch register is squashed in that cycle when it lies between
the fault's entry and the warp's tail entry (``sb_sched_entry``), or when its
warp has a watchdog pulse or a kill. A squashed instruction that was not
presented by the end of that cycle is therefore never presented. An instruction
issuing in that cycle is always younger than the fault. Its RFC lookup and bank
request still go out, because they start the path to the bank address flops,
and the unit is dropped once the read has returned. A unit keeps its squash in
its own flop from the next cycle on.

Register file
-------------

``orw_rf`` has four banks of 256 rows of 1024 bits per partition (128 KB).
Each bank is 32 macros of 256x32, one per lane, so that a write enables only
its lanes. Register r of a warp with base b is in partition row b + r, bank
(b + r) mod 4, bank row (b + r) div 4. A bank does one access per cycle. A
write wins over a read, and write-back tells the collectors which banks it
writes in the current cycle (``wb_collect_bank_busy``), so that a read of such
a bank is treated as void. Read data appears in the cycle after the read.

The address and enables of every macro come from flops, one copy per group of
eight macros of a bank, placed next to the group. The read row and enable are
loaded in ``orw_rf`` at the end of the cycle in which the collectors' arbiter
grants the read, the write row and write enable in ``orw_wb`` at the end of
write-back stage 1. The row at the macro is the
write row when the write enable is set and the read row otherwise. The lane
write enables and the write data reach each macro on nets of their own.

Register-file cache
-------------------

``orw_rfc`` is a flop array of 8 slots by 6 entries. An entry holds valid,
dirty bit, the register number and its row, a next-use distance, a 32-bit
lane-valid mask and 1024 data bits. A slot is bound to a warp by promotion, can
be flushing, and keeps two precomputed victim ways.

.. list-table::
   :header-rows: 1

   * - Port
     - Count
     - User
   * - operand read
     - 3
     - collector issue stage, one issued instruction per cycle
   * - eviction read
     - 4, one per bank
     - dirty victims and flushes
   * - write
     - 4, one per result bus
     - write-back stage 2

Next-use distances are kept per entry. Every issue of the slot's warp counts
them down (0 and 7 stay), a source read of the register sets the distance to
that source's hint, and a write sets it to the destination hint. The victim
order is computed in the background from the state after the current cycle. A
free entry ranks first, then an entry whose last use has passed, then the
largest distance. Each slot registers a first choice and a second choice that
leaves out the current victim, both one-hot over its entries. The victim is the
second choice in a cycle in which stage 2 installs into the slot, because that
install took the first choice in the cycle before, and the first choice
otherwise. Write-back registers the slots that stage 2 installs into as one bit
per slot at the end of stage 1, and that bit selects between the two choices.

The cache also gives write-back, for every entry, the register number and the
next-use distance that the entry will hold after the current cycle
(``rfc_wb_entry_next``), and for every slot the warp bound to it after the
current cycle (``rfc_wb_slot_warp_next``), which changes only when the
scheduler's registered binding (``sched_rfc_bind_*``) names the slot. The
register number, distance and warp registers load exactly these values. A flush
end clears only the valid and dirty bits of the slot's entries and, at the end of
a demotion flush, the slot's bound bit. A dropped entry therefore keeps its
register number and row, and its next-use distance is updated by the issues of
the slot's warp like that of any other entry, including an issue in the cycle
of the flush end. Neither value affects the cache or write-back while the entry
is invalid. Write-back prepares its register and distance compares from them a
cycle ahead (see Write-back).

The cache takes no register load from the decision of write-back stage 1. An
entry is locked in the cycle in which its install is in write-back stage 2, and
its dirty bit then reads as clear. Evictions are addressed by the entry that
write-back registered one-hot at the end of stage 1. The only stage-1 signals
read in the same cycle are the hit marks (``wb_rfc_hit_s1``), which the flush
end needs. They are formed from registers alone (the stage-1 heads and their
prepared compares, the squash bits, the entries and stage 2), not from the bank
grants or the allocation. A write port names its entry by a one-hot mask over
the slots and entries, and an allocation names it again in a one-hot install
mask. Stage 2 also registers the union of the written and installed entries of
all buses, so the locks, dirty bits and victims that stage 1 reads in the same
cycle are a few gates from the registers of write-back.

A slot flushes when its warp is demoted (which includes a kill) and when
RFC_EN falls. The entries of a warp whose lanes have all exited are written
back like those of any flushing slot. The end of the warp raises its kill
before the demotion commits, so the drop without write-back
(``sched_rfc_flush_drop``) is never taken. Each bank offers the lowest dirty,
unlocked entry of a flushing slot in it, one-hot over the entries. In a cycle in which write-back
grants the bank to the flush (see Write-back), write-back registers the offered
entry as the bank's eviction, and the entry's data is read in the next cycle, which is the cycle of
the bank write. From that cycle the entry reads as clean unless stage 2 wrote
it in the cycle of the grant, and its dirty bit is cleared at the end of the
bank write unless stage 2 writes it then. The eviction event counter counts the
registered evictions and lags the bank write by one cycle. The flush ends in a
cycle in which the slot has no dirty or locked entry,
no stage-1 hit and no stage-2 write, and the entries are then dropped. Only a
result of the slot's warp that is not squashed counts as a stage-1 hit. A
demotion flush also unbinds the slot. ``rfc_sched_slot_clean`` is low while the
slot flushes or holds a dirty or locked entry.

Write-back
----------

``orw_wb`` takes each result port through a two-entry skid buffer
(``orw_skid``), whose ready is a register. A buffer holds the control fields of
a result (tag, destination, hint, row, one-hot warp and write class) apart from
its lane mask, predicate lanes and data. It reads each four bits of them through
a copy of its read pointer of their own, and the SFU and media bus chooses them
by copies of the SFU valid, so the select of the 1,088 lane bits does not delay
stage 1. The SFU and media buffers share one bus with SFU first, so a partition
has four result buses: ALU, FMA, SFU and media, and LSU.

Stage 2 keeps one register set per bus, which holds the result's data, and the
bank write row and enable of each bank in four flop copies. The stage-2
registers of a bus load on every valid head and are read only while its stage-2
valid is set, so the late decision enables only the valid. A result's bank write
takes its lanes and data from the stage-2 registers of its bus, chosen by the
grant registered at the end of stage 1, so the wide data select lies in stage
2. A bank write that evicts an RFC entry takes its lane mask and data in stage 2
from the RFC eviction port, addressed by the entry that write-back registered at
the end of stage 1. Its row is the victim's or the flushed entry's, which is
known in stage 1 and registered with the other bank write fields. The locked
entry does not change until its install at the end of stage 2.

The RFC entry that a bus writes or installs is formed one-hot in stage 1, as
the slot bound to the result's warp by the hit way or by the victim of that
slot, and registered at the end of the stage as written and installed masks
with a stage-2 valid of their own. No encoded entry number exists in write-back.
The masks drive the RFC write port, and stage 1 takes its victim checks, the
refusal of installed entries and the forwarding of a stage-2 allocation from
the same masks. The eviction of each bank is registered one-hot as well.

The unions of all buses are formed in stage 1 from two terms. A hit always
leaves stage 1, so its entry enters the written union under the hit alone. An
allocation can wait for the bank of a dirty victim, so its go, the latest
signal of the stage, selects one bit per slot (the slot of the result's warp),
and these bits are reduced over the buses before they select the victim of
each slot. The installed union is this term, and the written union is the
union of both. The slots installed into are the same per-slot bits.

Prepared compares
~~~~~~~~~~~~~~~~~

The register and distance compares of stage 1 are made a cycle ahead, in the
skid stage, for every result that the skid buffers hold and for the result
being accepted, and registered beside it. Each record is refreshed in every
cycle, because the cache changes under a waiting result. A record holds, for
every entry of every slot, whether the entry's register after this cycle equals
the result's destination and whether the result's hint is no farther than the
entry's next-use distance after this cycle (an entry whose last use has passed
counts as farthest), and, for every bus, whether the destination held in stage
2 after this cycle equals the result's destination, and, for every slot,
whether the warp bound to the slot after this cycle is the result's warp. The
values after this cycle are the cache's ``rfc_wb_entry_next`` and
``rfc_wb_slot_warp_next`` and, for stage 2, the head's destination of each bus
that has a valid head, because the stage-2 destination loads on every valid
head. The slot's warp changes only at a binding, which the scheduler registers,
so the slot compare starts from registers as well. The accepted result takes its destination and hint
from the scoreboard lookup of its tag.

In stage 1 the head's record is read through the buffer's registered read
pointer, like its control fields. The compares then hold for the registers of
this cycle exactly. A register compare counts as a hit only for an entry that
is valid in this cycle (a flush end of the cycle before may have cleared it)
and is not installed by stage 2 in this cycle. An entry that stage 2 only
writes still hits, so the second half of a half-rate result hits the entry that
its first half writes. A stage-2 install is hit through the bus compare of the
installing bus alone, with that bus's stage-2 valid and installed mask. A
distance compare counts only for a valid entry, and a free victim always
passes. The victim is refused when stage 2 writes or installs it, from the
union masks. A compare therefore never names an entry by an older register
number, so no install, eviction or flush end between the skid stage and stage 1
needs another correction. The slot of the result's warp is the slot that is
bound in the cache in this cycle (set at its binding and cleared at the end of
a demotion flush) and whose prepared warp compare holds. The squash bits, the
warp's slot and activity, the victim and the dirty bits are read in stage 1 as
before. The
bus rotation, the allocation per slot, the bank requests and grants, the go and
the pops stay in stage 1, and the result path keeps its cycles.

The values after this cycle are the ones the cache's registers load, taken from
the same next-state logic, so a write and an issue of the slot's warp in one
cycle give the prepared distance the value that the entry then holds. The
prepared records are not reset, because every record is reloaded in every
cycle and read only with a valid head. The installed-slot bits and the union
masks are reset to none, and the one-hot victim choices to the first entry of
each slot.

The unit is built from four modules. ``orw_wb_queue`` holds the skid buffers
and forms the bus heads and the early wake-ups, ``orw_wb_decide`` makes the
stage-1 decision and the stall report, ``orw_wb_stage2`` holds the stage-2
registers and drives the writes and releases, and ``orw_wb_half`` keeps the
halves seen at half rate.

.. list-table::
   :header-rows: 1

   * - Stage
     - What happens
     - Registers at its end
   * - Skid (R)
     - The result is accepted, its destination, next-use hint and row are
       looked up in the scoreboard by tag (``wb_sb_lookup_*``), and a wake-up
       for its tag may go to the scoreboard (``wb_sb_wake_*``) under the rules
       below. The compares of every held result and of the accepted one are
       prepared.
     - skid buffer, with the looked-up fields and the prepared compares
   * - Stage 1 (R+1)
     - Drop of a squashed result, slot match of the result warp, RFC hit from
       the prepared compares with forwarding of a stage-2 allocation, victim
       check, eviction-port and bank claims, and the decision: predicate,
       release only, hit, allocation or bank write.
     - stage-2 registers, one-hot written and installed entries and their
       unions, installed slots, bank write grant, one-hot evicted entry, row
       and enable copies, stall report
   * - Stage 2 (R+2)
     - Bank write, RFC write or install, predicate write, and scoreboard
       release in the same cycle.
     -

The scoreboard has one lookup port per result port. An entry keeps its
destination from issue to release, so the fields looked up at acceptance still
hold when the result leaves the skid buffer. The squash bit can change in the
meantime (a trap), so stage 1 reads it from the scoreboard. A squashed result
leaves stage 1 in that cycle and its entry is released as usual, but it makes
no RFC hit, lock or allocation, asks for no bank and writes nothing in stage 2.

To keep the slot match off the start of the hit and victim checks, stage 1
takes the prepared compares of every entry of every slot and makes the
allocation checks per slot, and the slot of the result warp then selects among
them. The hits reported to the RFC are those of results that are not squashed,
each selected by the slot bound to its warp.

A result wakes its entry only when all of the following hold, so that the
woken result is the one that completes the entry and is the next that stage 1
takes on its bus:

* its skid buffer is empty, and on the SFU and media bus a media result also
  needs an empty SFU buffer and no SFU result accepted in the same cycle,
  because the SFU goes first,
* at half rate, the other half of the instruction has already left stage 1,
  which write-back keeps as a half-done bit per entry. The bit is written from
  the stage-2 registers of the first half, and in its stage-2 cycle it is
  taken from those registers.

The wake-up depends only on the result port's handshake and on registered
state of write-back, so no logic of stage 1 lies on the path into the
scoreboard. A result that does not wake is released in stage 2 as usual. A
stage-1 head that does not leave stage 1 in a cycle is reported in the next
cycle (``wb_sb_stall_*``), which covers every woken result that waits.

A register result that misses allocates only if the warp is bound and active
in its slot, the slot is not flushing, RFC_EN is set, the destination hint is
not 0 and the new value's next use is not farther than the victim's. The
victim must not be locked, hit or written in this cycle, and one allocation per
slot is made per cycle, chosen among the buses in rotation. A result of the
same warp on another bus that matches the victim refuses it even when that
result is squashed in this cycle, because the squash arrives too late for this
check. Another bus's result counts as one of the same warp when its prepared
compare with the slot of this result holds, which gives the same answer as a
compare of the two warps, because only the slot bound to this result's warp is
selected. Each bus requests
at most one bank, the bank of its victim for a dirty eviction and its own bank
otherwise. Each bank grants one request per cycle in bus rotation. A flush
eviction takes the bank only as rule W8 of the Register-file cache protocol
allows (results first, and a flush eviction that has waited four cycles goes
next). Write-back registers each take at the end of stage 1 as the eviction of
that bank, and the RFC learns of it from that register in the next cycle
(``wb_rfc_evict_s2``), as it does for a dirty victim. A result that neither
hits nor allocates writes its bank. A result whose request is not granted,
including an allocation whose dirty victim needs a busy bank, waits in stage 1,
and its bus waits in the skid buffer. Predicates are written only from the ALU
and FMA buses, through two channels into ``orw_simt_pred``. At half rate a half
is placed in its half of the row and the entry is released with the second
half, which also carries the poison of the first.

Wake-up and operand timing
--------------------------

A dependent instruction may be picked before its producer's result is written,
so the order of the write and the dependent's reads is set by the following
rules.

1. Write-back sends a wake-up in the cycle R in which it accepts a result into
   an empty skid buffer. The scoreboard's hazard check of cycle R counts the
   entry as woken, so a RAW dependent is ready at the end of R, picked at R+1,
   selected at R+2 and issued at R+3.
2. A result that waits neither in the skid buffer nor in stage 1 is written
   (RFC, bank or predicate) and released in stage 2, at R+2.
3. A dependent reads its predicates at its select (I-1), its RFC operands at
   its issue (I) and its bank operands at I+1 or later. Its select is
   cancelled unless every woken entry that it reads is done or is released in
   that select cycle. A predicate released in the select cycle is taken from
   write-back. A register released in the select cycle is in the RFC or bank
   before the issue cycle.
4. No operand is read before the write it depends on. By rule 3 a register
   read comes at least one cycle after the write, and a predicate read in the
   cycle of the write takes the written lanes. No forwarding path from
   write-back into the collectors is needed.
5. A result that waits in stage 1 is reported as stalled in the next cycle, and
   the scoreboard clears its woken bit, so its dependents are no longer picked
   until its release. A dependent that was picked in the meantime is cancelled
   at its select by rule 3.
6. WAW, the wait of a store for older ALU, FMA, SFU, media and control
   instructions, the wait of a BAR for older instructions and the retire of an
   entry all use done, never woken.
7. The long wait on a load or store (``sb_sched_wait_long``) uses woken, and it
   ends at the wake-up or the release, whichever comes first. A stall report
   makes the wait rise again until the release.

Cases that meet in one cycle are resolved as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - a result is written in the cycle its dependent would read it
     - cannot happen for registers, since the dependent's select in the write
       cycle passes and its first read is a cycle later. A predicate read in
       that cycle takes the forwarded lanes.
   * - the result waits in write-back after its wake-up
     - the dependent's select is cancelled until the release, and the stall
       report stops further picks.
   * - the producer or the dependent is squashed, or the warp traps, between
       wake-up and read
     - the dependent is younger than the producer, so it is squashed with it.
       A fault seen before its select cancels the select. A squashed result is
       dropped in stage 1 and still released, so no select waits on it.
   * - the warp is demoted, or its RFC slot flushes, between wake-up and read
     - a select is cancelled in the cycle the demotion commits and while the
       slot flushes, and a demotion commits only when no instruction of the
       warp is in select or issue, so the dependent either issued before or
       waits for promotion. A result for a flushing slot writes its bank, and a
       flushing entry stays valid and readable until the flush ends, so the
       read returns the written value from either.
   * - the two halves of a half-rate result return in either order, far apart
     - only the half that completes the entry wakes it, so a dependent is not
       picked while the other half is outstanding.
   * - both buffer entries of one warp are picked in consecutive cycles
     - the second is checked against the first as a pending entry that is not
       woken, and the first's sources count as unread. If the first's select is
       cancelled, so is the second's, and the next pick starts again from the
       head.

The scheduler checker asserts that no select passes with a woken entry of its
depend set that is neither done nor released (``select_after_write_a``). The
checks at issue and at the operand read are listed under Invariant checkers.

Port arbitration
----------------

``orw_port_arb`` serves the SFU, LSU and media ports from the collectors of
both partitions, two requesters per port. Each port is an
``orw_port_arb_port``. The arbiter is
combinational on the requesters' registered requests, so a request is
arbitrated in the cycle it becomes valid.

A requester's age is the cycle its request arrived, ties broken by the lower
index. A request that has waited four cycles is starved, and starved requests
are chosen before the others. A busy table of the port's occupancy minus one
cycles blocks grants after each transfer. A choice that finds the port not
ready is locked until the port accepts it, so the payload stays stable. A grant
is the cycle of the transfer. ``arb_event_wait`` counts cycles in which any
ready request was not granted.

``arb_collect_hold`` is high for the collector request that is on the port in
the current cycle, with or without a transfer. A collector can withdraw a
request whose instruction is squashed, but only at a clock edge after a cycle in
which its hold was low. Once held, the request stays valid and unchanged until
its grant. A request that is not granted either keeps its payload or falls, and
it stays low for at least one cycle before the next request, which the arbiter
takes as a new arrival with a cleared wait count. The credit of a withdrawn
instruction comes back through ``collect_arb_credit_return`` no earlier than
the edge at which its request falls.

A requester shows at most one request, and a shown request stays until its
grant or, for a squashed instruction, its withdrawal, so the arbiter passes the requests of one requester in the order in
which the requester makes them. The collectors of a partition are one LSU
requester, so the loads and stores of a warp reach the port in program order.

At half rate the arbiter keeps the SFU credit that both partitions share, so
at most one SFU instruction exists, from the pick that takes the credit until
the grant of its high half. The credit is then free in the next cycle. A credit
that comes back with a drop or a cancelled select is held until neither
partition presents an SFU request, so a half that is still on the port when its
instruction is dropped never waits beside the next SFU instruction. A free
credit is offered to one partition per cycle, the partitions taking turns.

Loads and stores
----------------

The load-store unit performs the loads and stores of a warp in the order in
which they are presented and performs none that is presented after a poisoned
one, until ``lsu_warp_done`` names the warp (Load-store port in the Interface
specification). The block presents them in program order, through the
collectors and the arbiter as described above. A store therefore waits only for
the older instructions whose faults the block sees itself, and the fault of an
older load or store reaches it through the load-store unit instead.

A poisoned load or store result is accepted by write-back like any other. It
writes nothing and releases its entry with the poison, and the warp's fault is
seen in the cycle of that release (see Scoreboard). Every younger access of the
warp that was presented before the end of that cycle is sent, and the
load-store unit answers it with poison and performs nothing. A younger load or
store that was not presented by then is withdrawn and dropped (see Squashed
instructions). A discarded result may return before the result of the faulting
access. Its poison then stops the warp early, and the scoreboard still names the
oldest fault in the record.

``orw_warpctl`` registers the acceptance of each exit record and raises
``lsu_warp_done_valid`` of the record's partition, with the warp number, in the
next cycle, together with the slot's ``warp_free`` bit. The exit record waits
for the drain, which needs every result of the warp, discarded ones included,
so nothing of the warp is left at the port. The load-store unit answers a
discarded access without waiting for the pulse, so the drain cannot wait for
the pulse. A new launch into the slot reaches the partitions in the cycle after
the pulse at the earliest, and its first access comes many cycles later.

Cases in which a fault meets loads and stores in flight are resolved as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A load L faults, and two younger stores S1 and S2 of its warp were
       presented before its poisoned result.
     - S1 and S2 were presented after L, so the load-store unit performs
       neither and answers both with poison, in any order with L. Memory is
       unchanged. The first poisoned release stops the warp, the record names
       L once L's result has been released and L has reached the head, and S1
       and S2 retire squashed.
   * - As before, but S2 waits in a collector or in the dispatch register and
       has not been shown when the fault is seen.
     - S2 is withdrawn at the end of the fault cycle, dropped and never
       presented. The drop completes its entry and returns its credit.
   * - A store S faults, and a younger load L of its warp is presented in the
       cycle in which the poisoned result of S is transferred.
     - L was presented after S, so it is discarded whatever the cycle. The
       fault is seen when the result of S is released, two or more cycles
       later. L is sent and its poisoned result is dropped. L writes no
       register, even if its result comes before that of S.
   * - A load follows a store to the same address in its warp.
     - The load issues without waiting for the store's result, is presented
       after the store and reads the stored words. At half rate both halves of
       the store are presented before the load's low half.
   * - A store waits behind an older ALU, FMA, SFU or media instruction, or a
       control instruction, that faults.
     - The store waits for that entry's completion, and the fault is seen in
       the cycle of the completion, so the store is never picked and nothing
       of it reaches the port.
   * - At half rate, store S faults in its high half after its low half was
       presented.
     - The load-store unit holds the low half and performs neither. Write-back
       releases the entry with the second half to arrive, which carries the
       poison of either, and the record names S.
   * - At half rate, the low half of store S has been presented when an older
       load L of its warp is answered with poison.
     - Both halves came after L, so both are discarded. The collector still
       sends the high half, because a half once presented is never withdrawn,
       and the entry completes when both results are released.
   * - The watchdog fires with stores of the warp presented, a store waiting in
       the LSU dispatch register and not shown, and at half rate a store whose
       low half was presented.
     - The pulse squashes every instruction of the warp. The presented
       stores, and the high half of the split store, are sent and performed,
       because no poisoned access precedes them. The store that was not shown
       is withdrawn. All retire squashed, and the record names the next
       instruction of the warp (``decode_sb_next_pc``). This is the only case
       in which a squashed store writes memory.
   * - As before, but an older load of the warp was presented with a
       misaligned address before the stores, and its poisoned result is still
       outstanding when the watchdog fires.
     - The stores were presented after the poisoned access, so the load-store
       unit discards them and memory is unchanged. The record still names the
       next instruction and the watchdog cause.
   * - The trap unit kills a warp with stores in flight.
     - The kill follows the trap record, which is sent when the faulting entry
       has reached the head. Older stores have completed by then, and younger
       ones were squashed when the fault was seen, each of them withdrawn,
       discarded after a poisoned access, or performed under the watchdog. The
       exit record, and with it ``lsu_warp_done``, waits for their results.
   * - A warp is killed after a watchdog trap with a store presented, while
       the other warps of its CTA wait at their barrier.
     - The killed warp counts as ended at the barrier only when its exit record
       is loaded, after the drain, so the barrier releases after its store is
       performed and the others see the stored words.
   * - A warp executes EXIT with older stores in flight.
     - The end of the warp squashes nothing. The stores are presented and
       performed, and the exit record waits for their results.
   * - A reset comes while the load-store unit discards the accesses of a warp.
     - No pulse is sent. The load-store unit ends its discards on reset.

Warp control
------------

``orw_warpctl`` keeps, for each of the 48 slots, resident, ended, arrived and
exit-sent bits, a four-cycle drain confirmation and the warp's launch data,
and for each of the 16 barriers its CTA, warp count, and counts of launched,
arrived and ended warps with a 24-bit timer.

.. list-table::
   :header-rows: 1

   * - Stage
     - What happens
     - Registers at its end
   * - Capture
     - The launch is accepted.
     - ``launch_c1_q``
   * - Check
     - The launch is checked and, if good, made resident and counted on its
       barrier.
     - ``warpctl_launch`` or ``warpctl_trap_error``

A barrier releases when at least one warp has arrived and arrivals plus ended
warps equal the CTA warp count. An ended warp that had arrived is moved from
the arrived to the ended count. The timer runs while any warp has arrived,
and the release wins over a timeout in the same cycle. With the first arrival
(``simt_warpctl_bar_arrive_valid``) in cycle a, the timeout
(``warpctl_simt_bar_timeout``) is raised in cycle a + BAR_TIMEOUT + 2, and the
release (``warpctl_simt_bar_release``) comes in the second cycle after the
arrival that completes the barrier. A barrier id is free once every warp of its
CTA has ended.

A warp ends on its exit event or when the trap unit kills it, and it is
counted at its barrier once, at its first end, which sets the slot's
end-counted bit. A warp that ends on its exit event is counted in the cycle of
the event. A killed warp is counted in the cycle in which its exit record is
loaded, because a store that it presented before a watchdog trap may still be
performed until the drain. Its barrier can then release in the cycle after
``exit_valid`` rises. A kill that comes after the warp has ended on its exit
event changes no barrier count. This happens when an EXIT issues
while an older load of its warp is pending, and the load's poisoned result is
seen in the cycle of the exit event or later, too late to squash the EXIT. The exit
event is the Commit of the selection that the EXIT started.
The trap record of the load is still sent, and the exit record reports the
trap with the kill's cause, as the Instruction set specification (Traps)
requires. The kill always comes before that exit record is loaded, because the
faulting entry leaves the scoreboard only after its trap record is sent.
``dv-top-exit_then_kill`` and ``dv-top-exit_then_kill-half`` run this case
against the reference model. The other warp of the CTA is held by three
dependent loads of a fixed latency, so that it reaches its BAR after the exit
record.

Drained means no valid scoreboard entry, no control operation in the SIMT
unit, not bound in the scheduler and no RFC slot bound to it or
dirty. The partition's report (``part_warpctl_drained``) is registered before
the exit selection and the barrier counts, because its path starts at the
write-back stage-2 registers and would not also pass the exit selection within
the cycle. Every cycle, the four-cycle confirmation shifts in the report ANDed
with the warp's registered ended bit, so the report is taken only from the
cycle after the end event. A warp is ready when it is resident, ended, not
exit-sent and all four samples are high. The report of the load cycle itself
is not used. The record of the lowest ready slot is loaded when the output
register is empty or accepted, and ``exit_valid`` rises in the next cycle. A
report that is low for one cycle restarts the count.

The exit timing follows from this rule.

.. list-table::
   :header-rows: 1

   * - Case
     - Samples taken
     - Record loaded
     - ``exit_valid``
   * - Kill in cycle e of a warp that is already drained
     - e + 1 to e + 4
     - e + 5
     - e + 6
   * - Report rising in cycle d, the warp ended in an earlier cycle
     - d to d + 3
     - d + 4
     - d + 5

The first row applies only to a kill of a warp that is not bound and has no
valid entry. In the cycle of an exit event the EXIT's own entry is still
valid and the warp is still bound, and it is unbound only when its demotion
has committed and the flush has ended, at least three cycles later. The record
after an exit event therefore follows the second row, with d no earlier than
e + 2, and never comes as early as e + 6. ``test-warpctl`` drives the report
directly and checks both rows to the cycle.

The confirmation runs only while the ended bit is set, which is set only for
a resident warp. After the load the exit-sent bit keeps the warp out of the
selection. When the record is accepted, the resident, ended, arrived,
exit-sent and end-counted bits and the confirmation are cleared, and the
slot's barrier membership is dropped, so a warp launched into the slot starts
with none of them. The slot is freed when the record is accepted, and
``lsu_warp_done_valid`` is raised for it in the next cycle (see Loads and
stores).

Traps and registers
-------------------

``orw_trap`` holds the APB registers, the 32-entry error queue, a kill bit and
cause per warp, a 24-bit watchdog counter per warp and 14 event counters. Up to
three records arrive per cycle, partition 0, partition 1 and a launch error in
that order, and take consecutive queue slots while space remains. The others
are counted as lost and set the overflow bit. A trap event sets the warp's kill
bit (``warp_kill``), which stops fetch, decode, issue and the SIMT unit of
that warp and demotes it, and which clears when the slot leaves residence. The
watchdog counts cycles without issue while the warp is resident, not waiting at
a barrier, not ended and not killed, and pulses ``trap_sb_watchdog`` once at the
limit. The pulse comes in cycle c + WATCHDOG + 2, where c is the last cycle in
which the warp issued or was not counted. YIELD_QUANTUM reaches the SIMT units
as ``ctrl.yield_quantum`` in the cycle after its write, and each warp latches
it at its launch.

Ordering rules
--------------

The ordering rules are kept by the RTL as follows.

1. Issue hazards. The scoreboard checks the head, and the entry behind it,
   against every pending entry, the instruction issuing in the same cycle and,
   for the entry behind the head, the head itself, for RAW and WAW on registers
   and predicates. A woken entry does not block RAW, and the select then checks
   that the write has happened (see Wake-up and operand timing). WAR is checked
   against every source not yet read by a collector and against the sources of
   the issuing instruction and of the head. A store waits for the completion
   of every older ALU, FMA, SFU, media and control instruction, and a BAR
   until the warp has no valid entry. Loads and stores do not wait for each
   other.
2. RFC and banks. The lookup and capture happen in one cycle, the issue cycle.
   A victim is locked in stage 1 and stays valid and visible to lookups, and in
   stage 2 its bank is written from the eviction register in the cycle its
   entry is overwritten. A flushed entry is copied with its dirty bit cleared
   and stays valid and clean until the flush ends. A bank read in a cycle in
   which that bank is written is void and repeated.
3. Slot binding. A slot is bound to its warp from promotion until its flush
   ends, and write-back finds a result's slot by matching the bound warp. The
   scheduler reuses the slot only after the flush has ended and the slot has
   returned to Free.
4. Result order. Results are taken in any order. Results that need the same
   bank in one cycle are serialized in stage 1, and the loser waits in its
   skid buffer.
5. Slot free. The exit record, and with it the free slot, waits for the drain
   described under Warp control.
6. Load-store order. The collectors load the LSU dispatch register with the
   loads and stores of a warp in program order, and the arbiter shows the
   requests of each requester in the order it makes them, so the load-store
   unit receives them in program order at both rates.

Budgets
-------

Capacities per partition, taken from the design.

.. list-table::
   :header-rows: 1

   * - Resource
     - Capacity
     - Source
   * - issue
     - 1 per cycle at both rates. One warp issues its two buffer entries in
       consecutive cycles, and then at most one instruction per three cycles
       while fetch refills its buffer, so a partition needs at least three
       warps with ready, independent instructions to issue every cycle
     - pick, select and issue stages of ``orw_sched``
   * - bank accesses
     - 4 per cycle, one read or one write per bank
     - ``orw_rf``, write wins
   * - collectors
     - 8, each held 1 cycle without bank reads and 2 cycles with them before
       its dispatch register loads, one more at half rate. A load or store is
       held further until every older load or store of its warp has left its
       unit
     - ``orw_collect_unit`` allocation to dispatch register
   * - RFC ports
     - 3 operand reads, 4 eviction reads, 4 writes per cycle
     - ``orw_rfc``
   * - result buses
     - 4 (ALU, FMA, SFU and media, LSU)
     - ``orw_wb`` stage 1 and 2

Latencies
---------

The figures below are counted from the register stages of the design. L is the
latency of the execution unit, counted from the dispatch transfer to the result
transfer. The figures hold for a result that enters an empty skid buffer and
leaves stage 1 at once, and for operands that find their banks free. Each cycle
an operand waits for a bank adds one. A result that waits in write-back is
released later and its dependent issues 3 cycles after the release.

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - pick to issue
     - 2
   * - issue of one warp to its next issue, from its two buffer entries
     - 1
   * - issue of one warp to its next issue, once its buffer is used up
     - 3 or more, set by fetch
   * - issue to dispatch valid, operands from the RFC or no register source
     - 2
   * - issue to dispatch valid, bank reads without conflict
     - 3
   * - result transfer to release (write-back stage 2)
     - 2
   * - result transfer to issue of a dependent instruction
     - 3
   * - result transfer to issue of a younger store, which waits for the
       completion of an older ALU, FMA, SFU or media instruction
     - 5
   * - result transfer to issue of a younger BAR, which waits for the
       producer's retire
     - 7 or more
   * - dependent issue after its producer's issue
     - 6 + L with bank reads, 5 + L from the RFC
   * - control instruction issue to fetch redirect
     - 4
   * - taken branch issue to issue of its target, L0 hit
     - 12

With L = 4 for the ALU and 6 for the FMA, a dependent ALU instruction issues 10
cycles after its producer (9 with RFC operands) and an FMA dependent 12 (11).

Performance measurement
-----------------------

The issue-rate and bank-read targets of the requirements are measured by
``dv-top-targets`` on the full-rate variant, with the harness latencies of the
requirements and random stalls on every handshake. The kernel mix fills the 48
slots with 16 CTAs, each a DCT, a CORDIC and an angle-decomposition warp in
three consecutive slots.

The kernels are the programs ``dct.s``, ``cordic.s`` and ``angle.s`` of
``dv/tests/cases``, assembled by ``dv/asm/orw_asm.py`` and launched by the
harness option ``--mix`` with seed 1. Each warp gets the register count that
its program declares (88, 12 and 18), and the warps of a partition take
consecutive register-file rows in slot order, so a CTA takes 118 rows and the
bank of a given register changes from one CTA to the next. The DCT is a
fixed-point 8x8 transform of one block per lane, rows and then columns. Its row
pass leaves its results in r16 to r79, so the column pass reads the transpose
by register number, and its constants are immediates of IMULI. The CORDIC
rotates by each lane's angle in 24 steps of a table load and a BSSY, a guarded
BRA and a BSYNC. The angle decomposition repeats a micro-rotation in each lane
until the residual angle is within that lane's precision.

The assembler computes the next-use hints. The hint of an operand is the
distance in instructions to the next read of its register along straight-line
code and unconditional BRA. It is 0 when the register is written first by an
unguarded instruction or the program ends, and 7 when the read is more than six
instructions away or lies beyond a guarded BRA, a BRX, BSYNC, EXIT or YIELD.
The bank-read figure holds for this code, this register allocation and these
hints. Other code for the same algorithms can give a different figure.

The requirement asks for a rate sustained with 48 warps running. A single
launch of the mix is not that. It starts with every warp waiting for its first
loads at once and ends with a drain in which fewer and fewer warps are left.
The harness's CTA dispatcher therefore keeps every slot busy. When the last
warp of a CTA exits, a new CTA of the same three kernels is launched into the
same slots, with new inputs drawn from the seed, until 64 CTAs have been
launched. The figures are taken over a steady-state window. It opens with the
launch that completes the second launch of every slot and closes with the
first exit record that leaves its slot empty for the rest of the run, which is
the first exit after the last CTA has been queued. The window must be at least
50,000 cycles long, and a shorter one fails the target.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Figure
     - Measured over the window
     - Target
   * - issue rate
     - issue records of both partitions per cycle, RFC on
     - at least 1.5
   * - bank reads per instruction
     - change of BANK_READS over the change of ISSUED_P0 and ISSUED_P1, read
       through APB at both ends of the window, in a run with RFC_EN set and
       one with it cleared, from the same seed
     - at least 40% fewer with the RFC on
   * - stall breakdown
     - stall records of each partition by reason, and scoreboard stalls by
       blocking entry
     - none

Every CTA's outputs are compared with the reference model's memory when its
last warp exits, and are then checked against SciPy and NumPy. The rate of one
launch of the 48 warps, counted to the last exit, is printed beside the window
figure for comparison.

A stall record with reason Scoreboard is counted by the class of the oldest
entry that blocks a warp of its partition. Every resident warp is judged on its
next instruction in program order, taken from the reference model, against its
issued instructions that have not retired, as they stood three cycles before
the record, when the pick was judged. The rules are those of the Scoreboard
section, with the release of an entry taken two cycles after its last result
and a source taken as read once its instruction is presented at its port.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Class
     - Oldest blocking entry
   * - ALU or FMA result, SFU or media result, load result
     - a pending producer of a source or destination of the next instruction
   * - store behind older result
     - a pending ALU, FMA, SFU or media entry, when the next instruction is a
       store
   * - BAR behind older
     - any entry that has not retired, when the next instruction is a BAR
   * - control in SIMT unit
     - a control instruction that has not retired. Such a warp reports Control,
       so this class is counted only when no other warp is blocked.
   * - eight entries pending
     - the oldest entry, when all eight are valid and none of the above applies
   * - store operand unread
     - a store whose sources have not been read, when the next instruction
       writes one of them
   * - no blocker seen
     - none of the above in any resident warp

The breakdown has no class for a load behind a store, because loads do not
wait for older stores (see Scoreboard).

Resident warps that are not bound to an active slot are judged too, because
neither the warp whose reason the record carries nor the active set is seen at
the ports (see Scoreboard stall breakdown approximated in the Known issues).

Invariant checkers
------------------

The invariants of each unit are concurrent assertions in checker modules that
are bound into the unit (``rtl/chk``). The top-level tests build every checker
listed in ``rtl/orw_chk.f``, and a unit testbench builds the checkers of the
units it contains, so a failing assertion fails the test. The five invariants
of the block are asserted as follows.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Invariant
     - Checker, bound in
     - Assertions
   * - Nothing issues over a pending hazard.
     - ``orw_scoreboard_chk``, ``orw_scoreboard``
     - ``issue_raw_a``, ``issue_waw_a``, ``issue_war_a``,
       ``issue_after_control_a``, ``issue_store_order_a``,
       ``issue_bar_alone_a``, ``issue_entry_free_a``
   * - An operand read returns the last program-order write, from the RFC or
       a bank.
     - ``orw_operand_chk``, ``orw_partition``
     - ``operand_capture_order_a``, ``operand_read_order_a``,
       ``operand_capture_value_a``, ``operand_read_value_a``,
       ``operand_capture_lanes_a``, ``operand_read_lanes_a``
   * - The mask released at a BSYNC equals the mask of its BSSY less the
       exited lanes, and every live lane of a released barrier runs again.
     - ``orw_simt_chk``, ``orw_simt``
     - ``barrier_release_lanes_a``
   * - No shared port is granted twice.
     - ``orw_port_arb_chk``, ``orw_top``
     - ``arb_grant_onehot_a``, ``arb_grant_valid_a``, ``arb_grant_once_a``,
       ``arb_request_after_grant_a``
   * - Every issued instruction completes exactly once, by its write-back,
       by the SIMT unit or by its drop when squashed.
     - ``orw_complete_chk``, ``orw_scoreboard``
     - ``entry_issue_free_a``, ``entry_complete_issued_a``,
       ``entry_complete_once_a``, ``entry_retire_done_a``,
       ``entry_launch_drained_a``, ``entry_lost_a``

The scoreboard, operand and completion checkers run in the top-level tests,
and the scoreboard and completion checkers also in ``test-sched``. The SIMT
checker runs in ``test-simt`` and the arbiter checker in ``test-port_arb``.

The hazard assertions look at the issue cycle. The issuing instruction is
compared with every entry of its warp that is valid and not done, under the
rules of the Scoreboard section, and its register destination with every source
that a collector has not yet read (``collect_sb_war_*``). A fault entry is not
checked. A store must find no pending entry of the ALU, FMA, SFU or media port
in its warp, and a BAR no valid entry at all.

The program order of loads and stores is asserted twice. The collector checker
fails when the LSU dispatch register loads a unit while an older unit holds a
load or store of the same warp (``lsu_dispatch_order_a``). ``orw_lsu_order_chk``,
bound in ``orw_top``, lists the loads and stores of each warp from their issue
records and fails when a grant of the LSU port is not the oldest of its warp
still listed, low half before high half
(``arb_lsu_order_a``), or when it comes between the warp's ``lsu_warp_done``
pulse and its next launch (``arb_lsu_after_done_a``). An access leaves the list
at its grant (its high half at half rate), at the retire record of its
instruction when it was never granted, which covers a withdrawn access and a
fault entry, or at the warp's pulse, which clears the list. The next launch is
the cycle in which ``warpctl_launch_valid`` names the slot. The same checker
asserts that the pulse comes exactly in the cycle after each accepted exit
record, with the record's warp (``lsu_done_after_exit_a``).

``orw_warpctl_chk``, bound in ``orw_warpctl``, runs in the top-level tests and
in ``test-warpctl``. It follows each warp from its launch broadcast to the
acceptance of its exit record, and the arrivals and ends of each CTA at its
barrier, from the unit's port events. A release or a freed barrier must be
backed by as many distinct warps as the CTA has (``warpctl_release_counted_a``,
``warpctl_end_counted_once_a``), and an exit record is loaded only for a warp
that has ended and whose drain report was high in the four cycles after its end
(``warpctl_exit_drained_a``). The arrived and ended counts of a busy barrier
never add up to more than its warp count (``warpctl_bar_count_a``).
``orw_partition_chk``, bound in ``orw_partition``, counts the issue records not
yet retired and the dispatches not yet answered of each warp, and asserts that
both are zero while the partition reports the warp drained (``drained_retired_a``,
``drained_answered_a``). It also asserts in range the warp numbers of the
scoreboard lookups that write-back makes for accepted results.

The operand checker keeps lane 0 of the last write of every register of every
warp, and all 32 lanes of registers r1, r3, r4 and r80 of every warp. The
shadow is written in write-back stage 2 under the lane mask of the write, and
is cleared at a launch. An RFC capture is compared in the issue cycle on its
hit lanes, and a bank read in the cycle after its macro read on the lanes the
RFC did not supply. Lanes not written since the launch are not compared. The
two order assertions check that no capture or bank read happens while an older
write of the same register is pending.

The SIMT checker compares each released barrier with the Execute registers.
After a releasing BSYNC every live lane of the barrier mask must be in the new
running group, and after an EXIT every live lane of a released barrier must be
runnable. The same checker asserts that the four thread-state masks of a
launched warp are disjoint and cover its lanes, that a launched warp that has
not ended has a running group outside a switch (killed, stopped and trapped
warps included), and that each selection stage holds one warp at most. It also
checks the launch state, the restore of the switching group at a dropped or
deadlocking Commit, and that a kill or stop seen in the Commit cycle leaves
only the completion, without a fault.

The SIMT checker checks at every release that the released lanes are the live
lanes of the barrier as the unit holds it. The SIMT properties compare the
released lanes with a record of each BSSY's lane mask and waiting lanes kept
from the ports, less the lanes that exited since.

The arbiter checker allows one grant per shared port and cycle, only to a
request that the port shows, and checks that a collector does not request the
tag it was just granted in the next cycle. It also keeps a granted bit per
partition, warp, scoreboard entry and half, set by a grant and cleared by the
issue record of the entry (``trace_issue``), and a grant onto a set bit fails,
so no instruction is sent twice however long after its first grant. The
checker is bound in ``orw_top`` for that record. At half rate the two halves of
an instruction carry different tags (``tag.half``) and are granted separately.

The completion checker follows every scoreboard entry from issue to retire
(192 per partition). An entry completes when write-back releases it
(``wb_sb_release_*``), when the SIMT unit completes it
or when a collector drops it, and a fault entry completes at its issue. The
retire record frees the entry at the head of its warp. A completion of an
entry that is not in use, a second completion, a retire before completion, an
issue onto an entry in use and a launch of a warp that still has an entry in
use all fail. An entry other than a BAR must retire within 16,384 cycles of its
issue (``entry_lost_a``). A BAR is left out of that bound because it waits for
its barrier for up to BAR_TIMEOUT cycles, and nothing of its warp issues or
waits behind it. At the end of the simulation the checker reports every entry
that has not retired as an error.
