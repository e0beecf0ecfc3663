Register-file cache protocol
============================

The register-file cache (RFC) is a write-back cache over the register banks.
Each active warp slot owns six entries of one register each. An entry holds a
tag (the register number), a 32-bit lane-valid mask, a dirty bit, a lock bit,
the next-use position and the data of its valid lanes. Results reach the RFC
through the two write-back stages of ``orw_wb``. Operand collectors read it at
allocation and read the banks for the lanes it does not hold. The rules below
fix how these users share an entry, so that an operand read returns the last
program-order write of its register and every result is written exactly once.
They are checked by the two Murphi models described at the end of this section.

Entry and slot state
--------------------

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - valid
     - the entry holds register ``tag`` of the warp bound to the slot
   * - lane-valid
     - lanes of the entry that hold data, the other lanes are in the bank
   * - dirty
     - at least one valid lane is newer than the bank row
   * - lock
     - the entry is being replaced, from the end of write-back stage 1 to the
       end of stage 2 of the same result. The RTL holds it as the stage-2
       install itself.
   * - next use
     - replacement order only, never needed for correctness

.. list-table::
   :header-rows: 1

   * - slot state
     - meaning
   * - free
     - not bound to a warp, no valid or locked entry
   * - bound
     - bound to an active warp from its promotion
   * - flushing
     - still bound, dirty entries are being written back

Write-back
----------

The destination of a result is read from its scoreboard entry by tag when
write-back accepts the result. Stage 1 matches the destination against the
slot, chooses a victim on a miss and arbitrates the banks for the next cycle. Stage 2 writes the RFC or the bank with the result's
lane mask and releases the scoreboard entry in the cycle of that write. A
half-rate result passes write-back as two halves, and its entry is released
with the second one.

.. list-table::
   :header-rows: 1

   * - rule
     - statement
   * - W1
     - A result whose scoreboard entry is squashed is dropped in stage 1 and
       its lanes count as done there. The squash bit is read in that stage-1
       cycle, and a dropped result hits, locks and writes nothing.
   * - W2
     - Stage 1 matches a result against the tags that will hold after the
       current stage-2 write. An entry that stage 2 installs in this cycle
       matches its new register. A locked entry does not match its old
       register.
   * - W3
     - A hit is written in place in stage 2. Its lanes are set in the
       lane-valid mask and the dirty bit is set.
   * - W4
     - A miss allocates only if the warp is active, the slot is bound and not
       flushing, the RFC is enabled and the destination hint is not 0.
       Otherwise the result writes its bank.
   * - W5
     - A slot takes at most one allocation per cycle. Further misses of the
       warp in that cycle write their banks.
   * - W6
     - The victim is never an entry that a stage-1 result hits in this cycle,
       nor an entry that stage 2 writes in this cycle (in place or by an
       install), nor a locked entry.
   * - W7
     - A dirty victim is selected in stage 1 for the eviction port of the
       bank of its own register, and the entry is locked with its dirty bit
       cleared. In stage 2 the bank is written with the locked entry's data,
       read through the registered select, and the entry is overwritten with
       the new register, lane-valid set to the result's mask and dirty set. A
       clean or empty victim needs no bank write but is locked in the same
       way. The RTL registers the entry index in write-back rather than a copy
       of the data, which is equivalent because a locked entry does not change
       before its install.
   * - W8
     - In stage 1 each bank grants one write for the next cycle, to a result
       that writes the bank, to the eviction of a dirty victim or to a flush
       eviction. Results and victim evictions go first. A flush eviction takes
       the bank when no result in stage 1 has its register in that bank, or
       when it has waited four cycles for the bank, and the others then wait
       one cycle. A result that is not granted waits in stage 1 and its bus
       waits in the skid buffer.
   * - W9
     - A scoreboard entry is released exactly once, in the stage-2 cycle (or
       stage-1 drop) that completes its last lanes.

Rules W2 and W6 are the stage-1 against stage-2 interlock. Stage 1 and stage 2
work on different results in the same cycle, so a decision taken in stage 1
from the entry flops alone can be stale by the time stage 2 writes. W6 keeps an
entry that a result has matched from being evicted before that result is
written, and W2 forwards the stage-2 tag so that a later result neither hits a
departing register nor allocates a second copy of an arriving one. Note that a
result for a register whose entry is being replaced is a miss by W2. It
allocates elsewhere or writes the bank one cycle after the eviction write, so
the bank sees the two writes in program order. No stall is needed for either
case, and W2 costs one tag multiplexer per entry on the stage-2 install path.

Collectors
----------

A collector looks up its sources in the slot in its allocation cycle and
captures the hit lanes. A locked entry still hits for a collector, because its
old contents are exactly what the eviction register writes to the bank. The
remaining lanes are read from the bank in a later cycle and merged under the
captured lane mask. A bank read in a cycle in which that bank is written is
void and repeated, so it sees every eviction that left the RFC before it. Issue never
allocates a collector for a register with a pending write, and a register that
a collector has still to read is not the destination of a younger issue, so
the bank row a collector reads is stable except for evictions of lanes it has
already captured.

Flush
-----

A slot flushes when its warp is demoted, when its warp traps and when the RFC
is disabled through its control register. The slot stays bound to its warp
while it flushes.

.. list-table::
   :header-rows: 1

   * - rule
     - statement
   * - F1
     - Each cycle, each bank offers one dirty, unlocked entry of a flushing
       slot in that bank. When W8 grants the bank to the flush, the entry is
       taken into the bank's eviction register and its dirty bit is cleared.
       The bank is written in the following cycle. The RTL registers the entry
       index, reads the entry as clean from the next cycle and clears the bit
       at the end of the bank write.
   * - F2
     - A stage-2 write to an entry in the cycle the flush copies it sets the
       dirty bit, which wins over the flush's clear. The entry is flushed again.
   * - F3
     - No allocation is made into a flushing slot. A result of the warp that
       hits still updates the entry. A miss writes the bank.
   * - F4
     - The flush ends in a cycle in which no entry is dirty, no entry is
       locked, stage 2 writes no entry of the slot and no stage-1 result of
       the slot's warp that is not dropped (W1) hits the slot. The entries
       are dropped at the end of that cycle. Eviction writes loaded in the
       cycle before land in the same cycle.
   * - F5
     - The warp does not issue while its slot flushes, so no new collector or
       pending write appears. Only results already issued can hit the slot,
       so the flush ends within a bounded number of cycles.
   * - F6
     - When the flush of a demoted or trapped warp ends, the slot is free and
       the warp cannot be promoted before that. When a disable flush ends, the
       slot stays bound to its active warp with no entries. Nothing allocates
       while the RFC is disabled.
   * - F7
     - A result of a warp whose slot is free writes the bank. This covers
       loads that return to a demoted warp after its flush.
   * - F8
     - Enabling the RFC during a disable flush does not stop the flush.
       Allocation resumes when it ends.
   * - F9
     - The flush of a warp that has exited in every lane writes nothing back.
       Its entries are offered to no bank, and F4 applies without its dirty
       clause, so the entries are dropped once no entry is locked and no
       stage-1 hit or stage-2 write is left for the slot.

F4 keeps the flush open across the one-cycle gap between a stage-1 hit and its
stage-2 write. Without it the flush can end after the hit and before the
write, and the write goes into a dropped entry. F5 was added because a warp
whose RFC is being disabled stays active, and a loop that rewrites a cached
register would set the dirty bit again every few cycles, so the flush might
never end. The scheduler must therefore see the flushing state of each slot in
its ready condition.

Traps
-----

A trap flushes the slot like a demotion. Results older than the trap are
written normally and may hit the flushing slot. Younger results are squashed
and dropped in stage 1 (W1). After the trap the register values of the warp
are not checked, because the warp never runs again, but every result must
still be written or dropped exactly once and the flush must end.

Models
------

Two Murphi models check these rules. ``model/rfc_pipe.m`` is cycle accurate.
One rule is a clock edge, which runs stage 1, stage 2, the flush engine, the
eviction registers and the flush end from the registered state, and the other
rules are inputs between edges (issue, a result or a half entering stage 1,
collector allocation and bank read, demotion, promotion, trap, RFC disable and
enable, warp end and relaunch). The victim of every miss is a free input of
the clock rule, so the check covers every replacement order. ``model/rfc_msg.m``
treats the same rules as messages between write-back, the RFC slot, the banks
and the collectors with no timing, and raises an error for any message that
the receiving state does not expect.

Data is abstracted to one bit per lane copy, set when the copy holds the last
program-order write of its register. Issue clears the bit in every existing
copy of the destination lanes and the result sets it where it is written. The
properties checked are listed below.

.. list-table::
   :header-rows: 1

   * - property
     - model
   * - an operand read returns the last program-order write in every needed
       lane, whether it comes from the RFC or the bank
     - both
   * - no lost write: for every register and lane with no pending write the
       RFC copy, or the bank (or eviction register) when there is none, holds
       the last write, and a clean copy agrees with the bank
     - both
   * - no duplicate copy: no register is held by two unlocked entries
     - both
   * - exactly once: no lane is written twice and no released entry is
       written
     - both
   * - a flush ends within 12 cycles
     - rfc_pipe
   * - deadlock freedom: from every reachable state a state with no pending
       result, no flush and an idle collector is reachable, and some rule is
       always enabled
     - both

Each model has a switch for each rule that a review or a model run added, a
Murphi constant near the top of the model that is true in the protocol as
specified. The switches exist only in the models, never in the RTL.
``make model-cex`` copies a model into ``build/model/cex`` with one switch set
to false and requires the checker to report an error.

.. list-table::
   :header-rows: 1

   * - switch
     - rule
   * - ``FIX_ONE_ALLOC``
     - W5
   * - ``FIX_HIT_VICTIM``
     - W6, entry hit by stage 1
   * - ``FIX_STAGE_VICTIM``
     - W6, entry written in place by stage 2 (``FIX_CLAIM_VICTIM`` in the
       message model, where a hit holds a claim until its write arrives)
   * - ``FIX_LOCK_VICTIM``
     - W6, locked entry or stage-2 install
   * - ``FIX_STAGE_MATCH``
     - W2
   * - ``FIX_FLUSH_DIRTY``
     - F2
   * - ``FIX_FLUSH_ALLOC``
     - F3 (cycle model only)
   * - ``FIX_FLUSH_LOCK``
     - F4, no locked entry
   * - ``FIX_STAGE_FLUSH``
     - F4, no stage-1 hit and no stage-2 write into the slot
   * - ``FIX_FLUSH_ISSUE``
     - F5 (cycle model only)

``HALF_RESULTS`` is not a fix. Setting it to false removes half-rate results
from the cycle model.

Two switches give no counterexample in the cycle model. With F4 in force,
an allocation into a flushing slot (F3) is flushed like any other dirty entry,
so F3 is kept only because filling a slot that is being emptied delays the
flush. The lock clause of F4 coincides in the cycle model with its stage-2
clause, because an entry is locked exactly in the cycle before stage 2
installs it. The message model, which has no such timing, needs both.

Sizes and omissions
-------------------

The models run at one warp, one RFC entry, two registers in two banks and two
result buses with one pending write each, and one collector. The cycle model
has two lanes and half-rate results. The message model has one lane and
treats every result as whole. With one entry every miss in a full slot picks
the same victim, which is the smallest size at which the collisions above
occur. The cycle model did not finish at two entries and three registers (see
Models cut down in the Known issues), so the following are left out.

* More than one entry per slot. A second copy of a register can appear only
  through the bank path, and replacement order among entries is not exercised.
* More than one warp or slot. A slot rebound to a different warp is not
  modelled, and relaunch of the same warp after a trap stands in for it.
* Next-use hints beyond the choice between allocating or not, because the
  victim is a free input.
* Starvation. Deadlock freedom is checked as reachability of the drained
  state, and bank arbitration is fixed priority, so a collector that always
  loses its bank is not reported.
* The four-cycle bound of W8. A flush eviction takes a bank only when no
  result or victim needs it.
* The message model delivers stage-2 writes in the order of their stage-1
  decisions and bank writes in the order they were queued, as the pipeline
  does. Other reorderings are not explored.

Results
-------

Both models pass under ``make model``, which stops each model after 300
seconds. The figures below are from that target on two threads of a shared
machine.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - time
   * - rfc_msg
     - 17,516
     - 1 s
   * - rfc_pipe
     - 793,704
     - see Model run time in the Known issues

Counterexamples
---------------

Each row was found by ``make model-cex`` with the named switch off, and is the
shortest trace the checker reports. Registers are named as in the models (r0
in bank 0, r1 in bank 1, one entry E). The directed cases of ``test-rfc`` that
the Design review lists under cases 1, 2 and R1 drive orders of the same kind
as the rows below, at both rates. Whether a run produces the exact trace of a
row is not checked.

* ``FIX_ONE_ALLOC`` and ``FIX_HIT_VICTIM``, case 1 (two misses of one warp in
  one cycle, then a hit beside a miss)
* ``FIX_FLUSH_DIRTY`` and ``FIX_STAGE_FLUSH``, case 2 (a demotion at delays 0
  to 4 while a hit or an allocation of the warp is in flight)
* ``FIX_STAGE_VICTIM``, case R1 (a miss at offsets 0 to 2 behind an in-place
  write)

The other rows have no directed case.

.. list-table::
   :header-rows: 1

   * - switch
     - failing case
     - rule
   * - ``FIX_ONE_ALLOC``
     - Results for r0 (ALU bus) and r1 (FMA bus) miss in the same cycle and
       both choose E. Both install in stage 2, so r0 is lost after its
       scoreboard entry is released.
     - W5
   * - ``FIX_HIT_VICTIM``
     - The second half of r0 hits E in stage 1 in the cycle r1 misses and
       chooses E. The install of r1 overwrites the in-place write of r0.
     - W6
   * - ``FIX_STAGE_VICTIM``
     - E holds dirty r1. A new r1 hits E in stage 1. In the next cycle stage 2
       writes it into E while r0 misses in stage 1 and chooses E, and the
       eviction register captures the old r1. The bank then receives the old
       r1 and E is overwritten with r0.
     - W6
   * - ``FIX_LOCK_VICTIM``
     - r0 allocates E. In the next cycle stage 2 installs r0 while r1 misses
       and chooses E again. The lock clears the dirty bit of the new r0, and
       r1 replaces it with no eviction.
     - W6
   * - ``FIX_STAGE_MATCH``
     - E holds lane 0 of r0 from the first half of a half-rate result. r1
       misses and evicts E. The second half of r0 reaches stage 1 in the cycle
       r1 is installed, matches the old tag of the locked entry and is written
       in place into E, which now holds r1.
     - W2
   * - ``FIX_FLUSH_DIRTY``
     - The warp is demoted between the two halves of r1. The flush copies E in
       the cycle stage 2 writes the second half into it, and its clear wins. E
       holds the new lane as clean, the bank receives only the old row, and
       the flush ends and drops the new lane.
     - F2
   * - ``FIX_STAGE_FLUSH``
     - The warp is demoted between the two halves of r1. The second half hits
       E in stage 1 while the flush copies E. In the next cycle no entry is
       dirty or locked, so the flush ends and drops E in the cycle stage 2
       writes the second half into it.
     - F4
   * - ``FIX_FLUSH_LOCK``
     - In the message model, an allocation decided while the warp was active
       is still outstanding when the warp is demoted. The flush finds no dirty
       entry and ends, and the install arrives at a dropped entry.
     - F4
   * - ``FIX_FLUSH_ISSUE``
     - The RFC is disabled while the warp keeps issuing writes to a register
       held in E. Each write hits E and sets the dirty bit again, and the
       flush passes its bound of 12 cycles.
     - F5
