Design review
=============

The architecture was reviewed from the requirements and the architecture manual
alone, before any RTL was written, by working concrete cases through it. Each
fault that a case showed is a row of the table below. A second reading of the
manual added the cases marked R. Later changes were reviewed in the same way
from the changed manuals, and their cases are marked as follows.

* P, the change of the issue pipeline (back-to-back issue, early wake-up, the
  shorter operand path and the stall trace)
* T, the timing change of write-back stage 1, the issue register and the stack
  unit's arbiters
* S, the store path, in which stores no longer wait for older loads and stores
  and the load-store unit keeps the accesses of a warp in order
* E, the change that registers the drain report before the exit logic
* L, the change that counts a full entry table or a BAR behind an unanswered
  load or store as a long wait
* W, the prepared compares of write-back stage 1, the one-hot RFC entries and
  the union masks of stage 2
* C, per-thread program counters with convergence barriers in place of the
  reconvergence stack. C1 to C6 were found in the plan of the change, C7 to C21
  in the changed Instruction set specification, Interface specification and
  SIMT section of the Architecture manual, before their RTL was written.

Rows 3, 4, P4, S1 and S3 and the parts of other rows that concern spills, fills
and the stack are findings on the reconvergence stack of release 1.0. The stack
left the design with the change marked C, and the stack tests named in those rows
left with it, so these rows now record release 1.0 only.

The store path and the prepared compares were reviewed before their RTL was
written. Rows W2 to W7 are the cases that the review was asked to work through,
which held, and each names the check that now covers it. The RTL of the timing
change already carried each fix when it was reviewed. Case T7 had failed in the
random programs at the top level before that review, and its fix was in the
reviewed manual. The table gives each failing case, its severity, the fix that
the design carries and the test or run that covers it. Make targets are given
in double back quotes.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Two results of one active warp reach write-back in one cycle, both miss
       the RFC and pick the same victim, so one value is lost. Same loss when
       one result hits an entry that another picks as its victim.
     - high
     - A slot takes at most one allocation per cycle, and an entry hit in that
       cycle is never the victim. Other misses of the warp write their banks.
     - ``test-rfc`` (directed case), ``model`` and ``model-cex``, ``formal`` (RFC with write-back, bounded)
   * - 2
     - A flush writes r5 back and clears dirty in the cycle that a younger
       result hits r5, so the new value is lost when the slot is freed.
     - high
     - A hit during a flush sets dirty and wins over the clear. No allocation
       into a flushing slot. The flush ends only when nothing is dirty and no
       replacement into the slot is in progress.
     - ``test-rfc`` (directed case at delays 0 to 4), ``model`` and ``model-cex``, ``formal``
       (RFC with write-back, bounded, its cover reaches the case)
   * - 3
     - A pop starts a fill, and a push of the same warp lands before the fill
       returns, so the filled block ends above newer entries.
     - high
     - Every control instruction of a warp waits while its fill is
       outstanding.
     - ``test-simt`` (deep nesting with random load-store latency), ``formal`` (stack, by
       k-induction)
   * - 4
     - All lanes of a RECONV entry exit early, and the pop leaves the warp
       running with an empty mask.
     - medium
     - An entry left empty is discarded and the pop repeated. An empty stack
       means the warp has ended.
     - ``test-simt``, ``dv-top-diverge_nested``
   * - 5
     - Three warps miss on three lines of one set, and a refill is replaced
       before its waiter looks it up, so the waiter can starve.
     - medium
     - A refilled line is locked until every waiter has looked it up once, and
       the waiters have fetch priority.
     - ``test-fetch`` (three lines in one set, longest wait bounded)
   * - 6
     - Eight active warps loop without a long wait, so pending warps are never
       promoted and the watchdog traps them.
     - high
     - After the quantum the scheduler demotes an active warp in favour of a
       ready pending warp. The watchdog ignores barrier waits and draining.
     - ``test-sched`` (8 looping warps and 16 chain warps)
   * - 7
     - A poisoned load returns after a younger EXIT, BAR or store has taken
       effect, so the trap is not precise.
     - high
     - Retire records leave in program order with younger ones squashed.
       A store waits for older ALU, FMA, SFU, media and control instructions,
       the load-store unit performs no access of the warp presented after a
       poisoned one, and BAR waits for every older instruction. EXIT does not
       wait, and a trap during the drain is reported in the exit record.
     - ``test-sched`` (poison case), ``dv-top-trap_poison``, ``dv-top-exit_loads``,
       ``dv-top-trap_seen_ctrl``, ``dv-top-trap_young_switch``, ``dv-top-squash_port``
   * - 8
     - A launch with base 992 and count 64 maps onto another warp's rows, and a
       launch into a busy slot overwrites a running warp.
     - medium
     - Warp control checks every launch field. A bad launch changes nothing
       and queues a launch-error record.
     - ``dv-top-launch_error``
   * - 9
     - A fuzzed word is decoded behind a head that waits 200 cycles, and traps
       long after 64 cycles.
     - high
     - Only active warps whose head is not in a long wait are fetched.
     - ``dv-top-containment``
   * - 10
     - Write-back in one cycle needs about 5.5 ns, and the result ready is a
       combinational path.
     - high
     - Skid buffers on the result buses, two write-back stages with a
       per-bank eviction register and a locked entry.
     - ``synth``, ``test-rfc``
   * - 11
     - Victim and flush reads of whole entries were missing from the RFC port
       budget.
     - medium
     - Four eviction read ports, one per bank.
     - ``test-rfc`` (four victims in one cycle), ``synth`` area report
   * - R1
     - A result hits entry E in write-back stage 1 while a younger miss of the
       same warp picks E as its victim in the next cycle, so the new value is
       written into E and then overwritten by the victim's replacement.
     - high
     - Stage 1 is checked against stage 2. An entry awaiting an in-place write
       is never a victim, and a flush stays open until pending writes finish.
     - ``test-rfc`` (directed case at offsets 0 to 2), ``model-cex``
   * - R2
     - A warp traps with a miss outstanding, and its refilled line stays
       locked because the warp never looks it up. Two such warps pin both ways
       of a set.
     - high
     - A warp leaves every waiter list when it is killed, ends or is no longer
       eligible to fetch.
     - ``test-fetch`` (trapped and demoted waiters)
   * - R3
     - Seven looping warps keep the issue slot, and the quantum demotes the
       starved healthy warp instead of a looping one.
     - high
     - An active warp ready for a fixed bound takes priority over greedy then
       oldest, and the quantum demotes the warp that has been active longest.
     - ``test-sched`` (endless loops)
   * - R4
     - A load overtakes an older store of the same warp to the same address.
     - high
     - The loads and stores of a warp are presented in program order, and the
       load-store unit performs them in that order.
     - ``test-sched``, ``dv-top-exit_loads`` (a store then a load of the same address)
   * - R5
     - A younger FMA is poisoned before an older load, and the record names
       the FMA.
     - high
     - The oldest fault of a warp wins and its record is queued once every
       older instruction has completed.
     - ``test-sched`` (poisoned load then poisoned FMA)
   * - R6
     - At half rate the SFU is busy for 8 cycles per grant, so a request can
       wait for the current occupancy and the other partition's, 12 cycles or
       more.
     - medium
     - At half rate the partitions share one SFU issue credit, offered
       alternately, so only one ungranted SFU request exists.
     - ``test-port_arb`` (half rate, with drops before and on the port), ``arb_sfu_single_a``
       in the arbiter checker, ``formal`` (arbiter, by induction), ``dv-top-sfu_drop-half``
   * - P1
     - A select is cancelled because its woken producer waits in stage 1, and
       the pick of the same cycle takes the entry behind the head. Every later
       select of the warp is then cancelled as chained, and the head is never
       picked again.
     - high
     - The pick made in the cycle of a cancelled select is cancelled too and
       is not counted as taken, so the next pick starts from the head.
     - ``test-sched`` (random wake-ups with stage-1 waits), ``dv-top-issue-cases``
       (``cancel_livelock``, the exact sequence at three spacings)
   * - P2
     - The head check leaves out the instruction in the issue stage for the
       store and BAR wait, the load after a store and the free entry, so a BAR
       passes an unfinished store and an issue lands on a pending entry.
     - high
     - The issuing instruction counts as a valid, pending entry that is not
       woken for every rule, and the entry behind the head needs two free
       entries.
     - ``test-sched`` (hazard and order checks at every issue), scoreboard
       checker (no issue onto a valid entry), ``dv-top-issue-cases`` (``entry_wrap``),
       ``dv-top-barrier`` and ``dv-top-exit_loads``
   * - P3
     - An instruction behind SSY or NOP is picked before the registered
       stack-unit wait rises, and a second control operation overwrites the
       first.
     - high
     - A pending control entry, including the issuing one, blocks every
       instruction of its warp until the stack unit completes it.
     - ``test-sched`` (control instructions in random and fault programs),
       ``dv-top-issue-cases`` (``bssy_bra``)
   * - P4
     - At half rate an instruction is squashed between its presented low half
       and its high half, the collector drops it, and the low-half result
       later lands in a relaunched warp's entry.
     - high
     - A unit whose low half was presented is never dropped, and its entry
       completes only when write-back has released both halves.
     - ``test-collect`` at half rate (squashes between the halves, counted, and
       no drop of a presented instruction), ``dv-top-trap_poison-half`` and
       ``dv-top-poison_halves-half``
   * - P5
     - A wake-up comes from a result that does not complete its entry (the
       first half-rate half, a spill store, a media result behind an SFU
       result), so dependents are picked and cancelled for many cycles and the
       warp is never demoted.
     - medium
     - Only the result that completes the entry and is next in stage 1 wakes,
       never ``tag.simt`` traffic, and every woken result that waits is
       reported as stalled.
     - write-back checker in ``test-rfc`` (a woken result is released two
       cycles later or reported as stalled, and ``tag.simt`` never wakes)
   * - P6
     - A quantum demotion, an RFC disable or a long-wait demotion commits
       while an instruction of the warp is in select, which then issues into a
       flushing slot.
     - medium
     - Every demotion commits only with no instruction of the warp in select
       or issue, and a select is cancelled when its warp's demotion commits or
       its slot flushes.
     - scheduler checker (no select of a flushing or demoted warp), ``test-sched``
       (endless loops with the quantum)
   * - P7
     - The manual gives flush evictions priority over results in one place and
       the reverse in another, and either rule alone breaks a bound.
     - medium
     - Results first, except that a flush eviction that has waited four
       cycles for its bank takes it in the next cycle. The rule is stated once,
       as W8 of the Register-file cache protocol.
     - write-back checker (results first, four-cycle bound) in ``test-rfc``
   * - P8
     - A control instruction that issues in the cycle its warp's fault is seen
       still acts in the stack unit and may spill, and a squashed BRX is
       completed by both its collector and the stack unit.
     - medium
     - The stack unit treats an operation of a squashed entry or stopped warp
       like a killed warp's operation, and only it completes a squashed BRX.
     - ``test-simt`` (each control instruction issued in the cycle its warp's
       fault is seen, and random stops), stack checker (no effect of a stopped
       or killed warp's operation), ``test-sched`` (pick and select),
       ``dv-top-trap_seen_aim`` and ``dv-top-trap_seen_aim-half`` (SSY, BRA,
       BRX, EXIT and spilling pushes squashed in their fault cycle), and
       ``test-collect`` (a squashed BRX dropped without a completion)
   * - P9
     - The issue and dependent budgets do not hold for a warp whose two buffer
       entries are used up, or for a dependent store or BAR.
     - medium
     - The Budgets and Latencies tables state both limits.
     - ``test-sched`` (wake-up latency of a dependent, 3 cycles)
   * - P10
     - The stall-reason rule cannot be checked from the Interface specification
       alone (running warp, cycles and judged state undefined).
     - low
     - Running is defined, every reason names its cycle, and the reasons other
       than Cancel and NoWarp are stated to be a performance classification.
     - ``test-sched`` and scheduler checker (one record per cycle)
   * - T1
     - A result squashed while it waits in write-back stage 1 sets an RFC lock or claims a
       bank, and no stage 2 clears the lock, so the slot's flush never ends.
     - medium
     - A dropped result is released but hits, locks, allocates and writes nothing.
     - ``test-rfc`` (``wb_drop_release_a``, ``wb_lock_claimed_a``)
   * - T2
     - With per-slot hit compares, a result of another warp on the same register keeps a
       flushing slot's "stage-1 hit" term high, and the flush of a killed warp never ends.
     - medium
     - Only an unsquashed result of the slot's own warp counts as a stage-1 hit.
     - ``test-rfc`` (``wb_hit_claimed_a``)
   * - T3
     - After a kill squashes every entry of a warp, a spill acknowledgement or fill (entry 0 of
       the stack tag) is dropped, so the spill or fill never completes and entry 0 is released
       twice.
     - medium
     - Stack results are never dropped or released, and their looked-up fields are unused.
     - ``test-rfc`` (``wb_fill_goes_a``)
   * - T4
     - A spill store waits in the request register for the LSU. The fill of the same block is
       picked a cycle ahead from a state that does not yet count the store, and starts before
       the store is answered. A repeated pick of a single requester starts a second spill or
       fill.
     - high
     - A store counts as outstanding from the request-register load until its response, a start
       needs a live request of the picked warp, and each request clears when its operation
       starts.
     - ``test-simt`` (ordering cases, ``fill_after_stores_a``, ``fill_start_live_a``)
   * - T5
     - A warp is killed while it waits for a spill or fill, and the pick registered before the
       kill starts the operation anyway, untracked, so its response reaches the next warp
       launched into the slot.
     - medium
     - A start needs a live request, a kill clears requests not yet started, and a started fill
       is tracked past the kill until its block is written.
     - ``test-simt`` (kill cases, ``spill_start_live_a``, ``fill_single_a``)
   * - T6
     - The branch target is written one cycle after capture, after the Pick stage has copied the
       operation, so Execute redirects to the previous operation's target.
     - high
     - The Pick stage registers only the warp, and the Read stage takes the operation from its
       slot after the late write.
     - ``dv-top-issue-cases`` (``bssy_bra``), ``dv-top-brx_targets``
   * - T7
     - An EXIT leaves the active mask empty while the stack pops further or waits for a fill,
       and the warp is taken as ended, so its RFC entries are dropped.
     - high
     - A warp has ended only when its mask is empty and the stack unit holds no operation,
       spill or fill of it, and a launch clears the ended state.
     - ``dv-top-exit_discard``, ``dv-top-rand``
   * - S1
     - The load-store unit returns a spill's result but keeps its write buffered, and a later
       fill of the same block is performed first, since spills and fills could be reordered
       freely. The fill loads stale entries and the warp reconverges with a wrong PC and mask.
     - high
     - A spill's result is returned only once the spill is performed, and a fill presented
       after that result reads it. Only spills and fills outstanding together may be
       reordered, and the stack unit never has a spill and a fill of one warp outstanding.
     - ``test-simt`` (``fill_after_stores_a``), ``dv-top-spill_store_order`` and its half-rate
       run, whose LSU model performs a spill only when its result is offered
   * - S2
     - The watchdog traps a warp whose misaligned load was presented before a good store. The
       Instruction set specification had the squashed store write memory, while the
       load-store port rule discards it.
     - medium
     - Both specifications say that a store presented before the watchdog record, and not
       after a poisoned access of its warp, is performed. The case is a row of both ordering
       tables.
     - ``dv-top-trap_watchdog_store``, ``dv-top-trap_watchdog_poison`` (the case with an
       older poisoned access) and their half-rate runs
   * - S3
     - A poisoned spill is charged to whichever control instruction next reaches Execute, so
       the record and the stores performed before it depend on the latency of the spill.
       Nothing said when a spill is poisoned, and a misaligned stack_base was accepted.
     - medium
     - A launch whose stack_base is not a multiple of 32 fails. Spills and fills are poisoned
       only for an error of the memory system. The record of a poisoned spill is free in the
       Instruction set specification, and the case is listed in the Known issues (Poisoned
       spill store).
     - ``test-warpctl`` (misaligned stack_base). A poisoned spill is not tested.
   * - S4
     - At half rate a spill of the warp is granted between the two halves of a store, which
       the manuals said could not happen. The end of a discard was given as the drain in one
       place and as the pulse in another, and two statements of the store wait left out
       control instructions.
     - low
     - The order rules name loads and stores (``tag.simt`` = 0) only, a discard ends with
       ``lsu_warp_done``, and every statement of the store wait lists the same classes.
     - ``arb_lsu_order_a`` in ``orw_lsu_order_chk``, ``dv-top-switch_store_order-half``
   * - S5
     - A watchdog-killed warp counts as ended at its barrier while its presented store is in
       flight, so a warp released from the barrier writes the same word and is overwritten
       later.
     - low
     - A killed warp counts at its barrier only when its exit record is loaded, after its
       drain. A warp that ends on EXIT still counts at once.
     - ``test-warpctl`` (a kill whose drain is delayed), ``dv-top-trap_kill_stores`` and its
       half-rate run
   * - S6
     - A load-store unit whose buffer frees only when results return holds the low halves of
       two stores, lowers ready and never takes their high halves.
     - low
     - The unit must accept the high half of a store whose low half it holds, and its ready
       must not wait for the performance of such a store.
     - none in the block, which relies on it. The LSU model of the harness holds a low store
       half without lowering ready.
   * - S7
     - The order checker keeps a withdrawn load as the oldest of its warp, and its window
       after the pulse had no defined end.
     - low
     - An access leaves the checker's list at its grant or at the retire record of an
       instruction never granted, the pulse clears the warp's list, and the next launch is the
       cycle of ``warpctl_launch_valid``.
     - ``arb_lsu_order_a``, ``arb_lsu_after_done_a`` in ``orw_lsu_order_chk``, run in every
       top-level test
   * - S8
     - A store held behind an older load of its warp, whose bank reads turn out void, waits
       longer than the 8-cycle shared-port bound.
     - low
     - A load or store is ready for the port only once no older one of its warp waits to be
       dispatched, and the collector budget counts the wait.
     - ``test-collect`` (an older load held by three reads of one bank, at both rates)
   * - S9
     - Whether an address is a backing store depended on time, and two warps launched with
       overlapping backing stores passed the checks and their spills raced.
     - low
     - A backing store is one from the acceptance of its launch until the warp's
       ``lsu_warp_done`` pulse. The CTA dispatcher must not launch overlapping backing stores,
       and the block does not check it.
     - none, a rule for the CTA dispatcher
   * - E1
     - Warp W0 of a two-warp CTA runs a misaligned LD and then EXIT. The EXIT issues with the
       LD pending, its exit event comes first and counts W0 as ended, and the poisoned result,
       seen too late to squash the EXIT, leads to a trap record and a kill. The manual counted
       a killed warp again when its record was loaded, so the barrier would be freed while W1
       still runs and W1's BAR would never release.
     - high
     - A warp is counted at its barrier once, at its first end. A kill after the exit event
       changes no count, and the exit record still reports the trap. The RTL already counted
       once, because the end event needs a warp that has not ended and the end-counted bit
       blocks a second count at the load, and it was not changed.
     - ``warpctl_end_counted_once_a`` (a barrier is freed only once the checker has counted
       an end for every warp of the CTA, each warp once), ``warpctl_release_counted_a``,
       ``warpctl_bar_count_a`` and ``warpctl_kill_after_exit_c`` in ``orw_warpctl_chk``,
       ``test-warpctl`` (exit then kill), ``dv-top-exit_then_kill`` and
       ``dv-top-exit_then_kill-half``
   * - E2
     - The figures e + 6 and d + 5 held only under one reading of the registered report. The
       manual did not say whether the report of the load cycle is used, whether the ended bit
       of the current or the previous cycle gates a sample, or when ``exit_valid`` rises.
     - medium
     - The manual gives the rule (samples from the cycle after the end event, the load
       cycle's report unused, ``exit_valid`` in the cycle after the load) and derives both
       figures from it in a table.
     - ``test-warpctl`` (exit event, kill, drain gap and three warps drained together, each
       to the cycle)
   * - E3
     - After an exit event e + 6 cannot be reached, because in cycle e the EXIT's entry is
       still valid and the warp is still bound until its demotion commits and its flush ends.
     - low
     - e + 6 is given for a kill of a drained warp only. The record after an exit event
       follows the drain rule, with the report rising no earlier than e + 2. The drain is
       defined by valid scoreboard entries, as the RTL reads it, not by pending ones.
     - ``test-warpctl``, which drives the report directly. No top-level test measures the
       exit latency.
   * - E4
     - The manual did not say when the drain confirmation runs or what a new launch into the
       slot finds.
     - low
     - The confirmation samples only while the ended bit is set, which only a resident warp
       can set, and the exit-sent bit keeps the warp out of the selection after the load. The
       acceptance of the record clears the ended, arrived, exit-sent and end-counted bits, the
       confirmation and the barrier membership, so the launch finds them clear.
     - ``test-warpctl`` (a slot relaunched after an exit and a kill, whose next record comes
       exactly at e + 6, and the relaunch case)
   * - L1
     - A store S is the oldest entry of a full table, or older than a BAR at the head. S
       enters an empty LSU skid buffer at R and is woken. The Scoreboard section ended the
       long wait on the woken bit at R, while the Wake-up and operand timing rules said that
       the long wait uses done, which ends it at R+2 and never lets a stall report raise it
       again.
     - medium
     - The manual states the rule the RTL has in both places. The long wait ends when the
       entry is woken or done, whichever comes first, so ``sb_sched_wait_long`` is low from
       R+1, and a stall report raises it again until the release. The RTL was not changed.
       A wait that falls for one cycle between the wake-up and the stall report is listed
       in the Known issues (Long wait after a stall report).
     - ``long_wait_store_woken_c`` (the wait falls in the cycle after the wake-up) and
       ``long_wait_store_stall_c`` (a stall report raises it again) in ``orw_scoreboard_chk``,
       the first reached in ``dv-top-mix`` and the second only in ``test-sched``.
       ``dv-top-targets`` measures the rate with this rule, and ``dv-top-mix`` and
       ``dv-top-rand`` check the results. No test checks the cycle in which the wait ends.
   * - L2
     - At half rate both halves of S are answered in consecutive cycles. The low half is
       accepted at R and the high half at R+1 while the low half is still in stage 1, so no
       wake-up is sent and S is released at R+3 with its woken bit clear. Read literally,
       "not woken" stays true until S retires, so a bound warp could be demoted after its
       wait ended.
     - low
     - The manual defines an unanswered load or store as pending and not woken. The RTL
       already drops an entry from the wait once it is done, so the wait ends at the release
       at R+3, before the retire.
     - ``long_wait_store_release_c`` in ``orw_scoreboard_chk`` (the wait ends at the release of
       a store that was not woken), reached in ``dv-top-mix-half``. It does not tell this case
       apart from a release without a wake-up at full rate, which ``dv-top-mix`` also reaches.
       ``dv-top-rand-half`` and ``dv-top-mix-half`` run the case and check the results. No test
       checks the cycle in which the wait ends.
   * - L3
     - With 8 or fewer live warps in a partition, a BAR or a full table behind an unanswered
       access demotes a warp although no warp waits for its slot, and the demotion flushes up
       to 6 dirty RFC entries for no gain.
     - low
     - None in the RTL, because the scoreboard reports one long-wait bit for all three cases
       and a fix needs a second bit to the scheduler. The manual says that a long wait
       demotes a warp even when no other warp waits, and the case is listed in the Known
       issues (Long wait with no contention).
     - ``long_wait_alone_c`` (a long-wait demotion with 8 or fewer live warps) and
       ``long_wait_alone_bar_c`` (the same with a BAR at the head) in ``orw_sched_chk``, reached
       in ``test-sched``, ``dv-top-barrier`` and ``dv-top-mix``. The scheduler does not see the
       entry table, so a full table is not told apart from a head that waits for a load.
       ``dv-top-targets`` measures the bank reads of the full mix only, where every slot is
       contended
   * - L4
     - A warp with an empty instruction buffer and a full table whose oldest entry is a store
       has no head, so it is not in a long wait. When not bound it is promoted, and it is
       demoted again as soon as its next instruction reaches the head. The quantum can also
       demote it while it waits.
     - low
     - None in the RTL. The manual says that a warp with an empty buffer is not in a long
       wait, and the case is listed in the Known issues (Long wait with an empty instruction
       buffer).
     - ``long_wait_empty_buffer_c`` in ``orw_scoreboard_chk``, reached in ``dv-top-mix`` and
       ``dv-top-containment``
   * - L5
     - The manual did not define a live warp. If a killed warp were live, a pending killed
       warp could be promoted and demoted again and again and never be unbound for the four
       consecutive cycles its drain needs.
     - low
     - The manual defines a live warp as the RTL has it, launched and neither killed nor
       ended. A warp stopped by a fault stays live until its kill, and a killed warp is never
       promoted.
     - ``test-sched`` (a kill after each trap event) and ``dv-top-containment`` (kills of fuzzed
       warps, other warps bit-exact)
   * - L6
     - The stall class "load behind store" of Performance measurement contradicted the
       Scoreboard rule that loads do not wait for stores.
     - low
     - The class table now lists the classes the harness counts, with a store behind an
       older result and a BAR behind older entries as separate classes, and says that no
       class exists for a load behind a store.
     - ``dv-top-targets``, which prints the breakdown by these classes
   * - W1
     - At half rate the second half of a result finds the entry that its first half writes in
       stage 2. If the prepared compares were masked with the written entries of stage 2, the
       second half would miss, write its bank or install a second entry of the register, and
       the cached lanes of the first entry would be stale.
     - high
     - A register compare is masked only with this cycle's valid bits and installed entries.
       The written entries refuse a victim only. The manual also states that forwarding is
       taken per bus, that a free victim always passes and which new registers are reset.
     - ``rfc_prepared_match_a`` in ``formal-orw_rfc-halfbmc`` and every simulation,
       ``test-rfc`` (``prep_install_before`` at half rate, two halves on one bus)
   * - W2
     - A result whose prepared hit names an entry that was installed, evicted or dropped by a
       flush end in the cycle before its stage 1.
     - none
     - None needed. The compare is made against the register that the entry holds after the
       install, an eviction leaves the register alone, and the valid bit of this cycle drops
       a flushed entry.
     - ``rfc_prepared_match_a`` and ``rfc_prepared_installed_c``, ``test-rfc``
       (``prep_install_before``, ``prep_evict_before``, ``prep_flush_end_before``). At full
       rate the install case needs two pending writes of one register, which the scoreboard
       never allows, and the unit test drives it outside that rule.
   * - W3
     - The entry behind the head becomes the head in the cycle a stage-2 install changes an
       entry of its warp's slot.
     - none
     - None needed. Every held result's record is refreshed in every cycle.
     - ``rfc_prepared_behind_c``, ``test-rfc`` (``prep_head_install``)
   * - W4
     - Two buses of one warp have results in stage 1 in consecutive cycles (allocation then
       hit, allocation then allocation, hit then allocation).
     - none
     - None needed. The later result sees the earlier one's stage-2 install through the
       installed mask and the bus compare, and its victim is the second choice.
     - ``rfc_prepared_install_match_a``, ``rfc_prepared_consecutive_c``, ``test-rfc``
       (``prep_alloc_then_hit``, ``prep_alloc_then_alloc``, ``prep_hit_then_alloc``)
   * - W5
     - A flush take meets an allocation with a dirty victim on its bank.
     - none
     - None needed. The bank claims are made in stage 1 as before.
     - ``rfc_prepared_flush_victim_c``, ``test-rfc`` (``prep_flush_victim_bank``)
   * - W6
     - A squash arrives between the skid stage and stage 1.
     - none
     - None needed. The squash bits are read in stage 1, and no record depends on them.
     - ``rfc_prepared_squash_c``, ``test-rfc`` (``prep_squash_late``)
   * - W7
     - The result's warp is demoted, or its slot is bound to another warp, between the skid
       stage and stage 1.
     - none
     - None needed. A record covers every slot, and the slot binding and the warp's slot and
       activity are read in stage 1.
     - ``rfc_prepared_demoted_c``, ``test-rfc`` (``prep_demote_rebind``)
   * - W8
     - The Register-file cache section named only the prepared entry values, so a cache built
       from it would lack the slot's warp after the cycle that write-back compares with the
       result's warp, and "bound" could be read from the scheduler's active bits, which stay
       high longer.
     - low
     - The section gives ``rfc_wb_slot_warp_next``, which changes only at a registered
       binding, and stage 1 takes the cache's own bound bit.
     - ``rfc_prepared_warp_match_a`` in ``formal-orw_rfc-bmc``, ``formal-orw_rfc-halfbmc``
       and every simulation, ``test-rfc`` (``prep_demote_rebind``)
   * - C1
     - Lanes 1 to 31 spin on a flag that a parked lane 0 will store. A selection that always
       takes the lowest runnable lane above the last group picks the spinners again, so lane 0
       never runs, and an if/else inside the loop resets the branch count at every selection.
     - high
     - A rotating lane pointer per warp. The leader is the first runnable lane at or after it, a
       group that has just parked itself is left out while another lane is runnable, and the
       pointer moves past the leader.
     - ``dv-top-spin_lock``, ``dv-top-spin_lock_ifelse`` and their quantum variants at both
       rates, ``test-simt`` (quantum and rotation cases), ``simt_select_bound_a`` in
       ``formal-orw_simt-prove`` and every simulation of the unit
   * - C2
     - ``@P1 BRA loop`` false in every lane parks all 32 lanes and leaves an empty running group
       that runs the loop body with mask 0.
     - high
     - All taken goes to T, none taken to PC + 8 with nothing parked, and a BRX with an empty
       lane mask goes to PC + 8.
     - ``dv-top-branch_uniform`` at both rates, ``running_outside_switch_a`` in every simulation of the
       unit, ``simt_running_a`` in ``formal-orw_simt-prove`` and every simulation of the unit
   * - C3
     - A BRX sends lane 0 to 0x1000 and lane 5 to 0x1004. A PC kept as a word address parks lane
       5 at 0x1000, which then runs instead of trapping.
     - medium
     - Thread PCs keep all 32 bits and BRX targets compare on 32 bits.
     - ``dv-top-brx_misaligned`` at both rates
   * - C4
     - Lanes wait at B0, B1 and B2 and the last lanes EXIT. With the barrier masks in a RAM the
       EXIT must read 16 rows in turn or miss the one release.
     - medium
     - The 16 masks of each warp are flops and an EXIT checks all of them in one step.
     - ``dv-top-exit_release`` at both rates, ``test-simt``, ``simt_release_mask_a`` in
       ``formal-orw_simt-prove`` and every simulation of the unit
   * - C5
     - YIELD at the first word of a 16-byte pair leaves the second word in the buffer, where it
       issues under the next group's mask.
     - medium
     - Fetch stops after BRA, BRX, BSYNC, BAR, EXIT and YIELD and discards the second word.
     - ``dv-top-yield_pair`` and ``dv-top-bsync_pair`` at both rates
   * - C6
     - A write of YIELD_QUANTUM while warps run moves their switch points, which the reference
       model cannot follow.
     - low
     - Each warp latches the quantum at its launch.
     - ``dv-top-quantum_write``
   * - C7
     - A BSYNC deadlock, or a stop that drops a selection after a YIELD has parked the group,
       leaves the running mask empty with no operation pending. The scheduler takes the warp for
       ended and flushes its RFC slot without write-back, and the trap loses dirty values.
     - medium
     - A Commit that deadlocks or belongs to a killed or stopped warp makes the lanes of the
       switching group running again, so the trapped warp keeps a group and the switching
       instruction has no effect.
     - ``dv-top-deadlock``, ``dv-top-trap_select`` and ``dv-top-kill_select`` at both rates,
       ``test-simt``, ``simt_commit_a`` in ``formal-orw_simt-prove`` and every simulation of the
       unit
   * - C8
     - An operation that switches is picked in cycle p and its Commit falls in p+6, when the
       Output of a non-switching operation picked in p+3 also drives the redirect and completion
       ports, and one is lost.
     - medium
     - No pick in a cycle in which the Lead stage holds a selection, and a dropped selection
       completes only at Commit.
     - ``test-simt`` (back-to-back operations of several warps), ``output_apart_from_commit_a``, ``switch_completes_at_commit_a``
   * - C9
     - A launch waits in the SIMT pick behind other operations while YIELD_QUANTUM is written, so
       the quantum it latches depends on the wait.
     - medium
     - The warp controller samples the register when it accepts the launch and sends it with the
       launch. The Interface specification gives the cycle rule.
     - ``dv-top-quantum_write``
   * - C10
     - A legal program merges lanes outside B0 into the group that releases B0, so the running
       group after the release is not the BSSY mask less the exited lanes, and the checker of the
       stack invariant no longer exists.
     - medium
     - The invariant is stated on the released lanes (waiting and arriving), which are the live
       lanes of the barrier, and the passing lanes join them. A property records each BSSY mask
       and checks every release.
     - ``barrier_release_lanes_a`` in every simulation of the unit, ``simt_release_mask_a`` in
       ``formal-orw_simt-prove`` and every simulation of the unit, ``test-simt``
   * - C11
     - A launch into the slot of a warp that trapped with runnable lanes leaves them runnable
       beside the new exited mask, and the new warp's first YIELD selects a stale PC.
     - medium
     - A launch also clears the runnable and waiting masks and the waiting lanes' barriers.
     - ``test-simt`` (launch after a trapped warp), ``launch_state_a``, ``states_exclusive_a``,
       ``simt_launch_a``, ``simt_state_onehot_a``
   * - C12
     - Requirement 2 lists stack underflow and mismatched reconvergence, which no longer exist. A
       BSYNC on a barrier that no BSSY set, or two BSYNCs of one barrier at different addresses,
       now run on.
     - low
     - None. The codes stay reserved as the plan of the change gives. The Instruction set
       specification states the outcome of both cases, and a deadlock traps.
     - ``test-simt`` (BSYNC on an unset barrier), ``simt_step_a``
   * - C13
     - An older load's poison seen in the cycle before the exit event had been the boundary for
       squashing an EXIT. The exit event is now the Commit of the EXIT's selection.
     - low
     - The Warp control section gives the new boundary, the cycle of the exit event.
     - ``dv-top-exit_then_kill``, ``dv-top-exit_then_kill-half``
   * - C14
     - The dispatch tag was still 11 bits wide in the Interface specification after the stack bit
       left ``tag_t``.
     - low
     - 10 bits.
     - every top-level test (the testbench packs the tag from the specification)
   * - C15
     - Stale rules of the stack in other sections (a fill as a long wait, tag.simt in write-back,
       the stack units as LSU requesters, ordering rule 5, spill rows of Loads and stores, the
       drained condition, stall class Stack).
     - low
     - Removed or rewritten for the SIMT unit.
     - ``make lint``, ``make elab`` (no spill ports remain), every top-level test
   * - C16
     - A partial backward BRA reaches the quantum. Leaving out the whole group before the branch
       or only the taken lanes picks different leaders.
     - low
     - The group that parks itself is the running group after the branch, so the lanes parked at
       PC + 8 are candidates.
     - ``test-simt`` (quantum on a partial branch), ``simt_select_group_a``
   * - C17
     - The release condition of BSYNC in the Architecture manual subtracted every waiting lane,
       so lanes waiting at another barrier could release this one.
     - medium
     - Only the lanes waiting at the same barrier count.
     - ``test-simt`` (lanes of B0 waiting at B1), ``bsync_release_condition_a``,
       ``simt_release_mask_a``
   * - C18
     - A lane outside the BRX lane mask whose register equals T joined the shared mask, so an
       exited or guard-false lane could run.
     - medium
     - The shared mask is a subset of the lane mask.
     - ``dv-top-brx_unique`` at both rates, ``test-simt``, ``simt_step_a``
   * - C19
     - A redirect to PC + 8 after BSSY or NOP, whose next word is already in the buffer, would
       issue it twice.
     - medium
     - NOP and BSSY send no redirect, because fetch does not stop after them.
     - every kernel at both rates
   * - C20
     - A BRX target row that arrives after a kill completed the BRX would write thread PCs of a
       later launch in that slot.
     - medium
     - A row is taken only while the slot holds a BRX of that entry waiting for targets.
     - ``test-simt`` (kill while a BRX waits), ``simt_select_pc_a``
   * - C21
     - A guarded YIELD with an empty lane mask, and the watchdog record while a control
       instruction is pending, each had two readings.
     - low
     - YIELD with an empty lane mask continues at PC + 8. The watchdog record names the address
       after the pending control instruction.
     - ``test-simt``, ``dv-top-trap_watchdog_poison``, ``simt_outcome_a``
   * - C22
     - BSSY B0 while lanes still wait at B0 left them out of the new mask, so a later release
       freed lanes that the barrier no longer held, and the released mask was not the BSSY mask
       less the exited lanes.
     - low
     - BSSY writes the lane mask and the lanes waiting at the barrier.
     - ``barrier_release_lanes_a``, ``simt_release_mask_a``, ``test-simt``
