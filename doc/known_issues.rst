Known issues
============

Each failing test, missed target, unbuilt feature and known weakness of the design or its checks is
listed here with its reason. A failing test is named by its make target in double back quotes
(for example ``test-name``), and ``make test`` reports it without failing the run. A mutant
named the same way by its id in the mutant table is waived by ``make mutants``, which allows
two such rows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Scoreboard stall breakdown approximated
     - The breakdown of ``dv-top-targets`` judges every resident warp of a partition, because the
       stall record does not name the warp whose reason it carries and the active set is not
       seen at the ports. A warp that is not bound to an active slot can therefore name a
       record. Releases, operand reads and the completion of control instructions are taken from
       the ports and the retire records, which can place them a cycle or more late. A slot field
       in ``trace_stall`` would make the count exact.
   * - Scoreboard ready cycles not compared
     - ``test-sched`` compares the head's ready bit in every cycle with its own record of the
       pending writes, which follows the two-cycle WAR window of the Architecture manual. Cycles
       whose outcome the manual does not fix are not compared: the cycle in which a retire frees
       an entry for the free-entry and BAR rules, and the cycle of a completion by the SIMT unit
       or a drop by a collector. With seeds 1 and 2, 0.70% and 0.68% of the head checks fall in
       these cycles. The entry behind the head (``sb_sched_next_ready``) has no per-cycle check.
       Seed 3 is not in the run, because its random stream never brings a fault while a control
       instruction is in the select stage, which the test requires of every seed.
   * - Next-use distance approximated
     - The RFC counts an entry's next use from its write-back, not from its producer's issue, and
       some misses bypass to the bank when the RFC could have taken them. Performance only.
   * - Long wait with no contention
     - A BAR or a full entry table behind an unanswered load or store demotes the warp even when
       every warp of the partition is bound (8 or fewer live warps), so no warp gains the slot
       and the demotion flushes up to 6 dirty RFC entries to the banks. The scoreboard reports
       one long-wait bit for all cases, and the scheduler cannot tell these two from a head
       blocked by a load. Performance only.
   * - Long wait with an empty instruction buffer
     - A warp whose buffer is empty has no head, so a full entry table with an unanswered store
       oldest is not reported as a long wait. Such a warp can be promoted and then demoted as soon
       as its next instruction reaches the head, or be demoted by the quantum in between.
       Performance only.
   * - Long wait after a stall report
     - The long wait ends with the wake-up, and a stall report in the next cycle raises it again
       until the release. For the one cycle between them the warp is promotable, so a demoted
       warp can be promoted and demoted again, with an RFC flush. Performance only.
   * - Killed warp's burst
     - A kill does not cancel an instruction-fetch burst already requested; the line is filled.
   * - Models cut down
     - The Murphi pipeline model runs at one RFC entry, one warp and one collector, because two
       entries and three registers did not finish in ten minutes. It leaves out next-use order
       beyond allocate-or-not, and checks deadlock only as reachability of a drained state.
   * - Model run time
     - Under load ``make model`` takes close to its 300-second limit per model and can fail as a
       time-out on a busy machine.
   * - Reset not timed
     - ``rst_n`` is a false path in the constraints, so its recovery and removal are not timed in
       this block. The integrator times the reset release.
   * - Warp numbers not asserted in range
     - Every warp number that one unit of a partition passes to another, and every one that warp
       control sends to the partitions and the load-store unit, is asserted below the number of
       warps (24 in a partition, 48 in the block, or the Warps parameter of the stack unit) in each
       cycle in which its valid is high. The assertion is placed in the checker of the sending unit,
       or of the receiving unit where the sender has no checker of its own, and the scoreboard
       lookups of write-back are asserted in ``orw_partition_chk`` with the valid of the result
       that makes them. The results at the execution ports come from outside the block and are
       asserted only through these lookups. The dispatches of the port arbiter to the shared ports
       are not asserted, but the requests that they carry are. The error record of a failed launch
       carries the warp number of the launch as given, which can be 48 or more, and the trace
       records are not asserted. A read by a number past the last warp gives zero in the units, so
       simulation shows no unknown value for it.
   * - Reference decode in the fetch testbench
     - The decode reference in ``test-fetch`` follows the same reading of the Instruction set
       specification as the decoder, so it is not independent. The top-level tests use the independent reference model.
   * - Hazard checks of the top-level harness
     - The ports do not show when write-back releases a result, and a poisoned result is seen as
       a fault in the cycle of its release. The Architecture manual (Wake-up and operand timing)
       releases a result two cycles after it is accepted, later only when it waits in its skid
       buffer or in write-back stage 1, and neither wait is visible at the ports. The harness
       therefore bounds the fault cycle from below by two cycles after the last result of the
       faulting instruction, and from above by the cycle before its retire record, which is
       registered. The bounds meet when the retire record comes three cycles after the result.
       Otherwise the harness takes the lower bound as the fault cycle when no other result of
       the same write-back bus was accepted in the 8 cycles before. This is an inference: a
       poisoned result writes nothing, so it cannot wait in stage 1 for a bank, but an earlier
       result that waited longer than 7 cycles for its bank would hold it in the skid buffer and
       make the fault later than taken. Where neither applies, the checks that nothing of the
       warp issues or is presented after its fault use the upper bound, once the retire record
       has come. In the top-level tests of ``make test`` the retire record came four cycles after the
       result, so the bounds never met. The aimed tests (``dv-top-trap_seen_aim``, ``dv-top-sfu_corner``)
       assume that a program launched alone, or beside the same partner, into empty L0 caches
       and with fixed fetch and load latencies issues in the same cycles each time. A launch
       that does not misses its aim, and each test fails when an aimed case is never reached. A
       squashed redirect is seen only as a fetch of a line that nothing else fetches, and a
       squashed switch only as a fetch from the PC of another group, so ``dv-top-trap_seen_aim``
       keeps an older load outstanding to delay the kill of the warp. WAR is
       checked through operand values at the dispatch, so a younger write of the same value is
       not seen. BRX operands are not seen at the ports, and the targets are checked through
       the pc and lane mask of the next issue record after each BRX. A store and a BAR are checked
       to issue no earlier than the fifth cycle after the last result of each older instruction that
       they wait for, the earliest completion that the Architecture manual allows, and their wait for
       older control instructions is not seen at the ports. The discarded result of a younger load
       or store bounds the fault cycle from below in the same way as the poisoned result of the
       faulting one, whichever completes its entry first. The five invariants are
       also asserted inside the units, by the checkers listed under Invariant checkers in the
       Architecture manual.
   * - Load-store model of the harness
     - The harness performs each load and store at the first offer of its result, after the older
       accesses of its warp. That is the latest point that the Interface specification allows, and
       earlier points are not exercised. Poison
       aims of a test (``.poison``) reach program loads and stores. A test can also hold a poisoned result until
       the next access of its warp is presented (``meet=1`` of a ``.poison`` line), hold the
       load-store port not ready for a number of cycles from a chosen access of a warp
       (``lsu_hold``), and reset the block while a discard is open (``--reset-in-discard``).
       Each is used by its own directed tests only.
   * - Port model counterexamples as tests
     - Every counterexample of ``make model-cex`` but one has a top-level test that produces its
       order of events, listed below. Each of these tests runs at both rates, except
       ``dv-top-barrier``, which runs at full rate only. ``FIX_STORE_WAIT`` has
       none, because its fault is a poisoned ALU result, and the reference model gives no fault to
       an ALU, FMA, SFU or media instruction, so the harness never poisons their results. The
       wait of a store for those instructions is checked in every test from the result cycles
       instead (see Hazard checks of the top-level harness). Each switch of the load-store unit
       was turned off in a copy of the harness's load-store model, and the test reported the
       error given in the table. The switches of the block need a fault in the RTL to be shown,
       and none was made, so for them the table names the check that applies.

       .. list-table::
          :header-rows: 1

          * - Switch
            - Test
            - Report with the rule broken
          * - ``FIX_PORT_ORDER``
            - ``dv-top-store_load_order``
            - the load's result differs from the model in every lane
          * - ``FIX_HALF_TOGETHER``
            - ``dv-top-poison_store_halves-half``
            - the good half of the faulting store writes its words
          * - ``FIX_STORE_ACK``
            - ``dv-top-trap_watchdog_store``, ``dv-top-trap_kill_stores``
            - the words of the presented stores differ from the model, with the stores answered and
              never performed
          * - ``FIX_DISCARD``
            - ``dv-top-trap_load_stores``, ``dv-top-trap_watchdog_poison``
            - the words of the discarded stores differ from the model
          * - ``FIX_DISCARD_ORDER``
            - ``dv-top-store_poison_meet``, ``dv-top-lsu_discard``
            - a store presented no later than the poisoned result writes its words. At half rate
              its high half comes after the result and is still discarded, so the store writes
              nothing and only the full-rate run reports it
          * - ``FIX_DISCARD_NO_WAIT``
            - ``dv-top-lsu_discard``
            - no progress, and no warp exits
          * - ``FIX_DISCARD_WARP``
            - ``dv-top-store_poison_meet``
            - a warp traps at a store that has no bad lane
          * - ``FIX_RESET_DISCARD``
            - ``dv-top-reset_discard``
            - the first store of the next launch is discarded and the trap names it
          * - ``FIX_RESET_ANSWERS``
            - ``dv-top-reset_discard``
            - results of accesses presented before the reset are never accepted
          * - ``FIX_RESET_ACCESSES``
            - ``dv-top-reset_discard``
            - an access is presented with the tag of one that the unit still holds
          * - ``FIX_PRESENT_ORDER``, ``FIX_HALF_ADJACENT``
            - ``dv-top-store_load_order``
            - the order check of the port, in every test
          * - ``FIX_SEND_HIGH``
            - ``dv-top-watchdog_port_hold-half``
            - a retire with only the low half sent, or no progress
          * - ``FIX_WITHDRAW``
            - ``dv-top-watchdog_port_hold``
            - a load or store presented after the watchdog pulse of its warp. With the exception
              for a high half removed in a copy of the harness, the half-rate run reports the high
              half of the held store 205 cycles after the pulse, so the check sees the cycles of
              that case
          * - ``FIX_BAR_WAIT``
            - ``dv-top-trap_kill_stores``, ``dv-top-barrier``
            - the issue of the BAR before the results of the older stores, or a load after the
              barrier that differs from the model
          * - ``FIX_DONE_AFTER_DRAIN``
            - ``dv-top-lsu_discard``
            - a pulse with accesses of the warp unanswered
          * - ``FIX_DONE_BEFORE_LAUNCH``
            - ``dv-top-poison_halves-half``
            - no pulse in the cycle after the exit record

       ``dv-top-reset_discard`` places its reset in the first cycle in which a warp's poisoned
       answer has been returned and a discarded access of the warp is still held
       (``--reset-in-discard``). The launch after it is accepted in the first cycle that the
       interface allows, but the block can present an access only after fetch, decode and issue,
       so no access comes in the first cycle after the reset. ``dv-top-store_poison_meet`` holds
       each poisoned result until the next access of its warp is presented (``meet=1`` of a
       ``.poison`` line) and fails unless every one of them is returned in that cycle. A load
       escaping its discard there would not be seen, because a load has no effect and its result
       is dropped, so the case bites through the warps whose next access is a store. The check of
       presentations after the watchdog pulse takes the cycle of the issue record as the issue
       cycle, skips a warp whose last issue was a BAR or an EXIT, and runs only in tests that
       expect watchdog traps.
   * - RFC proof bounded at reduced sizes
     - The RFC and write-back are proved together for the first 9 cycles after reset at full rate
       (``formal-orw_rfc-bmc``, 185 seconds of processor time on the RTL before the prepared
       compares, 618 seconds on the current RTL on a machine busy with synthesis and layout) and
       the first 8 at half rate (``formal-orw_rfc-halfbmc``, 217 seconds before), at 4 lanes, 4 warps, 2 slots of 2 entries, 4
       pending writes per warp, 4 registers and 2 data bits in each lane. The units move each lane
       whole without looking at it, so 2 bits tell the last write from any older one, and the data
       properties compare only those bits. Within the bound the cover tasks
       (``formal-orw_rfc-cover``, ``formal-orw_rfc-halfcover``) reach a read of every lane from the
       cache, the replacement of a dirty entry, an eviction of the followed register, a flush that
       drops its entries and an eviction copy in the cycle of a stage-2 write into the same entry.
       At full rate that copy is reached at step 7 as the replacement of a dirty entry, not as the
       flush copy of F2. The flush takes a bank that a stage-1 result claims only after waiting
       FlushWaitBound (4) cycles, and the hit of F2 claims the bank, so at full rate F2 cannot
       occur within the bound (see RFC narrow proof not in CI). A copy of the RFC whose
       flush clear wins over the stage-2 write fails ``rfc_write_lands_a`` at step 7 of the
       half-rate proof, and at full rate only at step 9, one step beyond the bound. With the
       full-rate bound raised to 10 cycles the bmc task passed in 19 minutes of processor time,
       which is too long for CI. At 4 slots of 6 entries with 32-bit lanes a run had not finished
       step 8 after 6 minutes. Assumptions stand for the scheduler and the scoreboard: a slot is
       bound when free and clean, to a warp that holds no other slot, a warp has at most one
       pending write of a register and reads none while it is pending, each half of a result is
       produced once, and the slot of an exited warp is not read.
   * - RFC narrow proof not in CI
     - Two checks of ``make formal-slow`` reach F2 at full rate in a narrower environment, at the
       sizes above. Only warp 0 is bound, to slot 0. Results arrive at the ALU and FMA ports only,
       the other warps write only the followed register, so that their results claim its bank while
       the flush waits, operands are read through the first source only, and there are no issues,
       squashes, SIMT fills or poison. ``formal-orw_rfc-narrowcover`` reaches every cover of the
       RFC and write-back, F2 at step 11, and passed in 634 seconds of processor time, 20 minutes
       of wall-clock time with its traces, on the current RTL. ``formal-orw_rfc-narrowbmc`` checks
       every property in cycles 10 to 13 after reset, one cycle past F2 (the first 9 cycles are
       those of ``formal-orw_rfc-bmc``). Run on a copy of the RFC whose flush clear wins over a
       stage-2 hit, it fails ``rfc_write_lands_a`` of slot 0, way 0 at step 12 after 7 minutes. On
       the current RTL it passed in 421 seconds of processor time. Together the two would add about
       18 minutes of processor time to ``make formal``, which runs its checks one at a time, so F2 at
       full rate is checked only by ``make formal-slow``.
   * - SIMT proof environment
     - The SIMT unit is proved at 4 warps, 4 lanes and 3 barriers, so the selection bound is
       proved within 4 switches and the bound of 32 switches at full size is checked only in
       simulation, where the property module is bound into every test that contains the unit.
       The proof's environment launches a warp only into a drained slot, holds a kill until the
       warp has drained, answers a BAR only after its arrival and sends a BRX row only after its
       BRX. PCs are 4-bit word addresses, BRX targets lie below 64 bytes and predicate writes are
       tied off. The cover task runs one warp.
   * - Arbiter proof environment
     - The arbiter is proved by k-induction. Its proof models the collectors' side of the request
       contract: a request the port has shown stays with its payload until its grant, any other
       waiting request keeps its payload or falls, and at half rate an SFU instruction takes the
       shared credit on its partition's turn, presents its low and then its high half, or
       withdraws the low half before it is shown and returns the credit after its request fell.
       A select is never cancelled and a credit is never returned early. The invariants of this
       model are asserted in the proof only, not in simulation.
   * - Properties in simulation follow a few registers
     - The data properties of the cache and write-back follow registers r1, r3 and r80 of warp 0
       of each partition in the top-level tests, and r0, r1, r6 and r11 of warp 0 in
       ``formal-sim-rfc-0`` and ``formal-sim-rfc-1``. The stack properties follow warp 0.
   * - Checker assertions shown to fail
     - The assertions below are written against state that their checker keeps from the events
       at the ports of its unit, or of the units next to it that the bind reaches, following the
       Architecture manual and the Interface specification. The checker of warp control follows
       each warp from its launch broadcast to the acceptance of its exit record, the arrivals and
       ends of each CTA at its barrier, and the drained cycles after each end. A release or a freed
       barrier must be backed by as many distinct warps as the CTA has
       (``warpctl_release_counted_a``, ``warpctl_end_counted_once_a``), and an exit record must
       follow four drained cycles after the end (``warpctl_exit_drained_a``). The partition
       checker counts the issue records not yet retired and the dispatches not yet answered of each
       warp, and both must be zero while the partition reports the warp drained. The release
       checker of the collectors follows each drop to its report to the scoreboard, and the retire
       checker of the scoreboard requires one trap event for every warp marked trapped, within 27
       cycles, and none for another warp. The SIMT checker requires every waiting lane to be in the
       mask of the barrier it waits at, the target row of a waiting BRX to be taken, a barrier
       release or time-out only for a warp that waits at a BAR or is halted, a launch only into an
       idle warp, and a halted selection to drop its redirect, switch event and exit.
       ``warpctl_exit_load_warp_a`` was removed with the second encoding of the exit pick,
       ``request_warp_range_a`` and ``response_warp_range_a`` with the spill unit and the fill
       response of the SIMT stack, and ``collect_drop_output_a`` and ``trap_onehot_a`` were replaced
       by ``collect_drop_report_a`` and ``trap_event_owed_a``. ``warpctl_bar_count_a`` and
       ``trap_once_a`` still read the registers of their unit.

       Each assertion of the table was shown to fail on a planted fault. The repository was copied
       below the build folder, the one line given was changed in the copy, and the test named failed
       on the assertion. Where the unit that sends a value is not in the unit test, the fault is in
       the testbench that stands for it. The range faults replace a warp number by all ones. One
       fault in the dispatch registers fails all three dispatch assertions, which a run of the same
       test that did not stop at the first failure showed. Such runs also showed that the second
       fault of ``commit_halted_dropped_a`` fails ``switch_event_redirect_a`` in the same cycle,
       ahead of it, and that the fault of ``selection_halted_dropped_a`` fails
       ``commit_halted_dropped_a`` in the same cycle, because a kill or a stop stays high until the
       warp is launched again. The fault in the first row counts a killed warp again at its exit
       record after its exit event, the order of case E1 of the Design review.

       .. list-table::
          :header-rows: 1

          * - Assertion
            - File
            - Old text
            - New text
            - Test
          * - ``warpctl_end_counted_once_a``
            - rtl/orw_warpctl.sv
            - ``assign bar_end_event = (end_event & ~trap_warpctl_kill) | (exit_load_warp & ~end_counted_q);``
            - ``assign bar_end_event = (end_event & ~trap_warpctl_kill) | (exit_load_warp & trap_warpctl_kill);``
            - ``test-warpctl``
          * - ``warpctl_release_counted_a``
            - rtl/orw_warpctl.sv
            - ``bar_end_add_q[b] <= CountWidth'($countones(bar_end_event & member_q[b]));``
            - ``bar_end_add_q[b] <= CountWidth'($countones(end_event & member_q[b]));``
            - ``test-warpctl``
          * - ``warpctl_exit_drained_a``
            - rtl/orw_warpctl.sv
            - ``part_warpctl_drained[w] && ended_q[w]};``
            - ``part_warpctl_drained[w]};``
            - ``test-warpctl``
          * - ``warpctl_launch_warp_range_a``
            - rtl/orw_warpctl.sv
            - ``warpctl_launch <= launch_c1_q;``
            - ``warpctl_launch <= '1;``
            - ``test-warpctl``
          * - ``warpctl_exit_warp_range_a``
            - rtl/orw_warpctl.sv
            - ``exit_pick = exit_pick | (exit_pick_onehot[w] ? GlobalWarpWidth'(w) : '0);``
            - ``exit_pick = exit_pick | (exit_pick_onehot[w] ? GlobalWarpWidth'(w) : '1);``
            - ``test-warpctl``
          * - ``warpctl_done_warp_range_a``
            - rtl/orw_warpctl.sv
            - ``GlobalWarpWidth'(WarpsPerPartition) : '0));``
            - ``'0 : '0));``
            - ``test-warpctl``
          * - ``collect_drop_report_a``
            - rtl/orw_collect_release.sv
            - ``drop_valid_q <= drop_any & (drop_port != PortCtrl);``
            - ``drop_valid_q <= drop_any & (drop_port == PortCtrl);``
            - ``test-collect``
          * - ``collect_drop_single_a``
            - rtl/orw_collect_release.sv
            - ``if (unit_droppable[collector] && !(|destination_drop)) begin``
            - ``if (unit_droppable[collector]) begin``
            - ``test-collect``
          * - ``collect_drop_warp_range_a``
            - rtl/orw_collect_release.sv
            - ``drop_warp_q <= drop_warp;``
            - ``drop_warp_q <= '1;``
            - ``test-collect``
          * - ``collect_brx_warp_range_a``
            - rtl/orw_collect_release.sv
            - ``brx_warp_q <= brx_info.warp;``
            - ``brx_warp_q <= '1;``
            - ``test-collect``
          * - ``collect_alu_warp_range_a``, ``collect_fma_warp_range_a``, ``collect_request_warp_range_a``
            - rtl/orw_collect_dispatch.sv
            - ``payload.tag.warp = selected_info.warp;``
            - ``payload.tag.warp = '1;``
            - ``test-collect``
          * - ``collect_war_warp_range_a``
            - rtl/orw_collect.sv
            - ``collect_sb_war_warp[collector] = unit_info[collector].warp;``
            - ``collect_sb_war_warp[collector] = '1;``
            - ``test-collect``
          * - ``trap_event_warp_range_a``
            - rtl/orw_scoreboard_retire.sv
            - ``sb_trap_event.warp <= trap_stage_warp_q;``
            - ``sb_trap_event.warp <= '1;``
            - ``test-sched``
          * - ``trap_event_trapped_a``
            - rtl/orw_scoreboard_retire.sv
            - ``sb_trap_event.warp <= trap_stage_warp_q;``
            - ``sb_trap_event.warp <= trap_stage_warp_q + 1'b1;``
            - ``test-sched``
          * - ``trap_event_owed_a``
            - rtl/orw_scoreboard_retire.sv
            - ``sb_trap_event_valid <= trap_stage_valid_q;``
            - ``sb_trap_event_valid <= 1'b0;``
            - ``test-sched``
          * - ``trap_event_owed_a``
            - rtl/orw_scoreboard_retire.sv
            - ``trap_grant[trap_pick] = trap_any;``
            - ``trap_grant = trap_request;``
            - ``test-sched``, ``dv-top-trap_pair``, ``dv-top-trap_pair-half``
          * - ``release_warp_range_a``
            - dv/unit/sched/orw_sched_tb.sv
            - ``wb_sb_release_tag[b] <= wb_sb_lookup_tag[b];``
            - ``wb_sb_release_tag[b] <= '1;``
            - ``test-sched``
          * - ``wake_warp_range_a``
            - dv/unit/sched/orw_sched_tb.sv
            - ``wb_sb_wake_tag[b] <= tag;``
            - ``wb_sb_wake_tag[b] <= '1;``
            - ``test-sched``
          * - ``stall_warp_range_a``
            - dv/unit/sched/orw_sched_tb.sv
            - ``wb_sb_stall_tag[b] <= wb_sb_lookup_tag[b];``
            - ``wb_sb_stall_tag[b] <= '1;``
            - ``test-sched``
          * - ``pop_warp_range_a``
            - rtl/orw_sched.sv
            - ``assign sched_decode_pop_warp = pick_warp_q;``
            - ``assign sched_decode_pop_warp = '1;``
            - ``test-sched``
          * - ``bind_warp_range_a``
            - rtl/orw_sched_slot.sv
            - ``sched_rfc_bind_warp <= promote_warp;``
            - ``sched_rfc_bind_warp <= '1;``
            - ``test-sched``
          * - ``slot_warp_range_a``
            - rtl/orw_sched_slot.sv
            - ``assign sched_slot_warp = slot_warp_q;``
            - ``assign sched_slot_warp = '1;``
            - ``test-sched``
          * - ``pred_warp_range_a``
            - rtl/orw_wb_stage2.sv
            - ``wb_simt_pred_warp[port] = tag_s2_q[port].warp;``
            - ``wb_simt_pred_warp[port] = '1;``
            - ``dv-top-diverge_nested``
          * - ``credit_warp_range_a``
            - rtl/orw_decode.sv
            - ``decode_fetch_credit_warp <= sched_decode_pop_warp;``
            - ``decode_fetch_credit_warp <= '1;``
            - ``test-fetch``
          * - ``fetch_warp_range_a``
            - rtl/orw_fetch.sv
            - ``fetch_decode_packet.warp <= data_warp_d;``
            - ``fetch_decode_packet.warp <= '1;``
            - ``test-fetch``
          * - ``redirect_warp_range_a``
            - rtl/orw_simt.sv
            - ``simt_fetch_redirect_warp <= x_warp_q;``
            - ``simt_fetch_redirect_warp <= '1;``
            - ``test-simt``
          * - ``complete_warp_range_a``
            - rtl/orw_simt.sv
            - ``simt_sb_complete_warp  <= x_warp_q;``
            - ``simt_sb_complete_warp  <= '1;``
            - ``test-simt``
          * - ``arrive_warp_range_a``
            - rtl/orw_simt.sv
            - ``simt_warpctl_bar_arrive_warp <= x_warp_q;``
            - ``simt_warpctl_bar_arrive_warp <= '1;``
            - ``test-simt``
          * - ``exit_warp_range_a``
            - rtl/orw_simt.sv
            - ``simt_warpctl_exit_warp <= select_warp;``
            - ``simt_warpctl_exit_warp <= '1;``
            - ``test-simt``
          * - ``brx_row_warp_range_a``
            - rtl/orw_simt_brx.sv
            - ``assign brx_resolve_warp   = select_warp_q;``
            - ``assign brx_resolve_warp   = '1;``
            - ``test-simt``
          * - ``waiting_in_barrier_a``
            - rtl/orw_simt_exec.sv
            - ``x_barrier_d[b] = lanes | waiting_at[b];``
            - ``x_barrier_d[b] = lanes;``
            - ``test-simt``
          * - ``brx_row_taken_a``
            - rtl/orw_simt_slot.sv
            - ``!(x_valid_q && x_warp_q == warp_id_t'(w));``
            - ``!x_valid_q;``
            - ``test-simt``
          * - ``launch_idle_a``
            - rtl/orw_simt.sv
            - ``launch_here = launch_valid && int'(launch.warp) >= GlobalBase &&``
            - ``launch_here = launch_valid &&``
            - ``test-simt``
          * - ``commit_halted_dropped_a``
            - rtl/orw_simt.sv
            - ``simt_fetch_redirect_valid = redirect_valid_q && !commit_halted;``
            - ``simt_fetch_redirect_valid = redirect_valid_q;``
            - ``test-simt``
          * - ``commit_halted_dropped_a``
            - rtl/orw_simt.sv
            - ``simt_event_switch         = switch_valid_q && !commit_halted;``
            - ``simt_event_switch         = switch_valid_q;``
            - ``test-simt``
          * - ``selection_halted_dropped_a``
            - rtl/orw_simt.sv
            - ``assign warp_halted = warp_kill | sb_simt_stopped;``
            - ``assign warp_halted = warp_kill;``
            - ``test-simt``
          * - ``bar_release_waiting_a``
            - dv/unit/simt/tb_simt.sv
            - ``warpctl_simt_bar_release[w] = 1'b1;``
            - ``warpctl_simt_bar_release = '1;``
            - ``test-simt``
          * - ``bar_timeout_waiting_a``
            - dv/unit/simt/tb_simt.sv
            - ``warpctl_simt_bar_timeout[w] = 1'b1;``
            - ``warpctl_simt_bar_timeout = '1;``
            - ``test-simt``
          * - ``lookup_warp_range_a``
            - rtl/orw_wb_queue.sv
            - ``assign wb_sb_lookup_tag[queue] = queue_in[queue].tag;``
            - ``assign wb_sb_lookup_tag[queue] = '1;``
            - ``dv-top-barrier``
          * - ``rfc_slot_warp_range_a``
            - rtl/orw_rfc.sv
            - ``rfc_wb_slot_warp[slot] = slot_warp_q[slot];``
            - ``rfc_wb_slot_warp[slot] = '1;``
            - ``dv-top-barrier``
          * - ``drained_retired_a``, ``drained_answered_a``
            - rtl/orw_partition.sv
            - ``assign part_warpctl_drained = sb_part_drained & simt_part_idle & ~sched_warp_active & ~rfc_warp_held;``
            - ``assign part_warpctl_drained = simt_part_idle & ~sched_warp_active & ~rfc_warp_held;``
            - ``dv-top-exit_loads``
          * - ``packet_window_a``
            - rtl/orw_fetch.sv
            - ``assign lookup_deliver_count_l = lookup_pair_outside_l ? FetchCountWidth'(1) : lookup_count_l;``
            - ``assign lookup_deliver_count_l = lookup_count_l;``
            - ``test-fetch``
          * - ``trap_pop_setup_a``
            - rtl/orw_trap.sv
            - ``queue_pop_request_q <= apb_psel && !(apb_penable && apb_pready) && apb_pwrite &&``
            - ``queue_pop_request_q <= apb_psel && apb_penable && apb_pwrite &&``
            - ``test-trap``

       The fault of the drain report that leaves out the scoreboard fails both drain assertions,
       because the warp of that test also has loads unanswered. A second fault of
       ``drained_answered_a`` left the idle report of the SIMT unit out of the drain report and
       failed through the spill requests of the SIMT stack. The SIMT unit now sends no requests,
       and the same copy passes ``dv-top-exit_loads``, ``dv-top-exit_release``, ``dv-top-barrier``,
       ``dv-top-exit_then_kill``, ``dv-top-kill_select``, ``dv-top-trap_barrier``,
       ``dv-top-deadlock`` and ``dv-top-mix``, so its row was removed.

       Two warps of one partition request a trap in one cycle in ``test-sched``, whose testbench
       releases the poisoned first instructions of two warps together on two result buses and
       pulses the watchdogs of two warps together, and in ``dv-top-trap_pair`` and
       ``dv-top-trap_pair-half``, where the harness returns the poisoned load of one warp so that
       its fault is seen in the cycle of the watchdog pulse of another (a ``.watchdog_meet`` line).
       The unit test reads the two requests from the retire checker, which covers them as
       ``trap_request_pair_c``. The harness takes the fault cycle from a quiet write-back bus and
       the pulse cycle from the last issue (see Hazard checks of the top-level harness), and fails
       when the two differ or when an older instruction of the faulting warp retired less than two
       cycles before. The copy that grants every warp requesting a trap in one cycle, the fault
       that ``trap_onehot_a`` was written for, fails ``test-sched``, ``dv-top-trap_pair`` and
       ``dv-top-trap_pair-half`` on ``trap_event_owed_a`` (the second row of that assertion above).
       With the assertions off, ``test-sched`` finds the trap event of the higher warp missing and
       ``dv-top-trap_pair`` the record of the poisoned load, and both runs hang.
       ``dv-top-trap_pair_cross`` and ``dv-top-trap_pair_cross-half``, whose two requests of one
       cycle lie in different partitions, pass on that copy. The Interface specification leaves the
       order of the records of two warps of one partition free, so the top-level tests check only
       that both arrive, and ``test-sched`` checks the lower warp first, because the trap grant of
       the Architecture manual takes the lowest requester.
   * - ``m46``
     - The mutant drops a selection at the Compare stage only when an earlier stage had already
       dropped it and the warp is halted, instead of when either holds. A kill or a stop stays
       high until the warp is launched again, so a selection first halted at Compare is still
       halted at Commit, whose gate drops it there with the same restore, and ``test-simt`` sees
       no difference. Its miter (``m46.sby``, at 3 warps, 2 lanes and 2 barriers) passed within
       the 15-minute limit of a row in the two-core CI run of the current tree, but took 24.5
       minutes (436 seconds of processor time) when run alone on a loaded machine, so
       ``make mutants`` may end the proof undecided and the row stays waived. The miter assumes that a kill or stop stays high while the warp's selection moves
       on, which ``halted_through_selection_a`` checks in every simulation of the unit.
   * - Two planted faults that no test catches
     - A copy whose Compare stage of the SIMT unit drops a selection only when an earlier stage
       dropped it (``compare_drop  = compare_dropped_q;``) passes ``test-simt`` and
       ``test-simt-seeds``, because a kill or stop stays high until the warp is launched again,
       so the gate of Commit drops the selection with the same restore, as in ``m46``.
       ``selection_halted_dropped_a`` therefore has no fault of its own in the table of Checker
       assertions shown to fail. A copy whose drain report of the partition leaves out the SIMT
       unit's idle term passes eight top-level tests (``dv-top-exit_loads``,
       ``dv-top-exit_release``, ``dv-top-barrier``, ``dv-top-exit_then_kill``,
       ``dv-top-kill_select``, ``dv-top-trap_barrier``, ``dv-top-deadlock`` and ``dv-top-mix``).
       The SIMT unit no longer sends dispatches, and the scoreboard's drained term may already
       hold the warp while a control operation is open, but no proof of that was run.
   * - RFC event counts not checked by the unit test
     - ``test-rfc`` totals the allocation and eviction event counts of the RFC for its summary
       line but does not compare them with the writes it sees. The allocation count is taken from
       the install masks of the write port, which also drive the installs themselves.
   * - RFC unit test outside the scoreboard's rules
     - At full rate, ``prep_install_before`` and ``prep_alloc_then_hit`` of ``test-rfc`` drive two
       pending writes of one register, which the scoreboard never allows, because no legal stimulus
       reaches their timing at that rate. Their half-rate forms use the two halves of one write.
       The testbench's demotion clears the warp's active bit and its slot at once, where the
       scheduler keeps the warp bound until its flush ends, so no case drives a result of a still
       active warp into a flushing slot.
   * - Timing of the joined netlists only
     - ``make synth-0`` and ``make synth-1`` meet 2.6 ns at the slow corner on the current RTL,
       with +35.9 ps and +11.5 ps of worst slack on their joined netlists and 76 ps of setup
       uncertainty (see Timing in the README). These netlists are timed by ideal clocks and
       fan-out wire loads before any repair, with 50 ps of that uncertainty standing for the skew
       of a clock tree, and the full design has not been through layout (see Layout of part of the
       design only).

       Each partition is synthesized alone with the unit constraints, which give every input 20%
       of the period. Timed so, the partitions miss by up to 201.7 ps (partition 0 of
       ``synth-0``) on paths from the control and kill inputs into the fetch miss queue and the
       instruction buffer, which the joined netlist times from the registers of the top and
       meets. Only the joined figures count for ``make synth``.
   * - Issue register fan-out in the RFC and the scoreboard
     - The issue register is split into copies for the collectors, the SIMT unit and the RFC,
       and the collectors' RFC lookup has a copy of its own, because a source bit shared by the
       lookup and the bank request had about 2,540 loads behind 14 inverters and failed
       ``synth-1`` by 78.4 ps once the SIMT unit grew. With the lookup copy each source bit of it
       still has 2,258 to 2,380 loads, behind a tree 5 to 6 deep. The RFC and the scoreboard
       decode some of the issue register's bits into every entry they hold. In the
       partition 0 netlist of ``synth-0``, counted at the ends of its buffer trees, about 2,490 loads lie on
       each source-register bit of the copy that the collectors pass to the RFC lookup, about 200
       on its slot bits and up to 146 on the source bits of the RFC's own copy. On
       ``sched_issue``, which the scoreboard reads, a destination-register bit has up to 789
       loads, the fault bit 379, each PC bit 243 and each lane-mask bit 225. Synthesis buffers
       these nets. These counts are from partition 0 of ``synth-0`` on the RTL just after the
       issue register was split, where every endpoint of the scheduler, the collectors, the
       register file and the scoreboard had at least 222.6 ps of slack.
   * - Operand value check on four registers
     - The operand checker compares every lane of each RFC capture and bank read of registers r1,
       r3, r4 and r80 of every warp with a shadow of the last write, and lane 0 only for the other
       registers. Lanes 1 to 31 of the other registers are checked only through the results that
       the top-level harness compares with the reference model.
   * - Layout of part of the design only
     - The design is laid out unit by unit at 2.6 ns with ``make pnr-UNIT``, and the README gives
       the figures of every unit that routes every net with no DRC violation and no negative setup
       or hold slack at either corner. ``orw_rfc`` was laid out with 4 of its 32 lanes and
       ``orw_simt`` at 8 of its 24 warps, not at full size. The inputs of ``orw_rf``,
       ``orw_collect`` and ``orw_wb`` and the outputs of ``orw_collect`` are timed from the clock
       at one of their own registers (see Layout in the README). The dispatch outputs of
       ``orw_collect`` leave the block, whose constraints time them from the ideal clock, and that
       has not been checked in layout. ``orw_partition`` and ``orw_top`` have no size parameter
       and have not been laid out, so the paths between units, among them the register-file bank
       paths of the timing item above, have not been through layout. The joined netlists of
       ``make synth`` keep 50 ps of setup uncertainty for the skew of a tree, where the tree of
       ``orw_collect`` at full rate has 64.2 ps of skew at WC and that of ``orw_rf`` clocks its
       bank macros up to 432.5 ps before its flops.
   * - Gate-level runs limited
     - Two tests run on a netlist, ``gl-reset-x`` from unknown values and
       ``gl-top-trap_illegal``. On the current RTL both pass on the joined netlists of
       ``make synth-0`` and ``make synth-1``. The cells switch with no delay, because the timing
       of the cell models is turned off, and the harness runs two-state, so unknown values are
       followed only through reset and idle cycles. The harness build on a joined netlist needs
       about 17 GB. The routed netlist of every unit laid out was proved equal to its RTL of the
       same size and variant from reset (``pnr-equiv-UNIT``), with the macros compared at their
       pins. Where the RTL reads past the end of an array, the proof has to find the value that
       synthesis chose there. The current RTL has no such read (``make elab`` fails on one), but
       the proof of the half-rate synthesized netlist of an earlier version of ``orw_wb`` with
       eight, most of them warp state read by a warp number past its 24 entries, gave no answer
       after 20 minutes.
