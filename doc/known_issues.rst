Known issues
============

Each failing test, missed target, unbuilt feature and known weakness of the design or its checks is
listed here with its reason. A failing test is named by its make target in double back quotes
(for example ``test-name``), and ``make test`` reports it without failing the run. A mutant
named the same way by its id (for example ``m10``) is waived by ``make mutants``, which allows
two such rows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``dv-top-targets``
     - The issue-rate target is missed. The 48-warp DCT and CORDIC mix sustains 1.18
       warp-instructions per cycle over the whole run against the required 1.5, after back-to-back
       issue, early wake-up, the shorter operand path and a second LSU and media credit per
       partition (1.07 before them). ``dv-top-mix`` prints the rate per 2,000-cycle window, which
       stays between 1.5 and 1.7 in the compute phase and falls to 0.8 to 0.9 in the second half,
       where the active warps wait on load results and on the order of stores and loads. Its stall
       breakdown gives each partition an issue in 59% of the cycles, and a scoreboard wait in 37%,
       an empty buffer in 1.7%, a shared-port credit in 0.9% and no active warp in 0.2% to 0.9%.
       With the RFC disabled the rate is 1.14. The bank-read target of the same test is met (55%
       fewer reads with the RFC on).
   * - Next-use distance approximated
     - The RFC counts an entry's next use from its write-back, not from its producer's issue, and
       some misses bypass to the bank when the RFC could have taken them. Performance only.
   * - Younger control instructions after a fault
     - Nothing of a warp issues after the cycle in which its fault is seen (``test-sched``), but
       an instruction that issues in that same cycle is only squashed in the scoreboard. When it
       is a control instruction, the stack unit still applies it (stack change, redirect, exit,
       a push that spills), because the stack unit does not yet check the squash. A BRX whose
       second push traps with spill limit has applied its first push.
   * - Squash window at the shared ports
     - A squashed instruction that has not been presented at its port is withdrawn, but the
       collectors learn of a squash one to two cycles after the fault of the warp is seen, and an
       instruction the arbiter presents in that window is sent and its result dropped. The
       Interface specification does not state this window, and the harness expects no
       presentation after the fault is seen, so the tests below fail on it.
   * - ``dv-top-squash_port``
     - An LD and a SIN younger than the fault are presented 1 and 2 cycles after the fault of
       their warp is seen (see Squash window at the shared ports).
   * - ``dv-top-poison_halves-half``
     - A COS and a SIN younger than the fault are presented 2 cycles after the fault of their
       warp is seen (see Squash window at the shared ports).
   * - ``dv-top-sfu_drop-half``
     - The test requires at least one squashed SFU instruction that reached its collector to be
       withdrawn at half rate, and in its run none is, so the case it was written for is not
       reached. The SFU spacing and the 8-cycle bound held.
   * - ``dv-top-first-pick-half``
     - At half rate a ready warp that waits for the shared SFU credit counts toward the 16-cycle
       starvation bound, so the first pick after reset, and after a reset in mid-traffic, goes to
       warp 24 instead of the oldest by launch order (warp 29). The Scheduler section says a
       candidate needs the credit of its port, so the RTL and the manual disagree, and which one
       changes has not been settled.
   * - Spill and fill throughput
     - One spill or fill runs at a time per partition, the stack pipeline stalls 4 cycles per spill
       and 3 per fill, a fill waits for all of its warp's block stores, and a warp has at most 3
       block stores in flight.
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
   * - Out-of-range indexes in synthesis
     - Arrays of 24 or 48 warps are indexed by 5-bit or 6-bit numbers. Elaboration warns that an
       index could pass the end. Valid warp numbers never do, and the checkers assert it where the
       index comes from a port.
   * - Reference decode in the fetch testbench
     - The decode reference in ``test-fetch`` was written by the decoder's author, so it is not
       independent. The top-level tests use the independent reference model.
   * - Hazard checks of the top-level harness
     - The ports do not show when write-back releases a result. The Architecture manual
       (Wake-up and operand timing) releases a result two cycles after it is accepted only when
       it waits neither in its skid buffer nor in write-back stage 1, and neither wait is
       visible at the ports. The harness takes a poisoned result as seen two cycles after it is
       accepted only when no other result of its write-back bus was accepted in the 8 cycles
       before, and otherwise takes the retire record of the fault, which is later. A longer
       wait of an earlier result for its bank would make the first bound too early. WAR is
       checked through operand values at the dispatch, so a younger write of the same value is
       not seen. BRX operands are not seen at the ports, and the targets are checked through
       the pc and lane mask of the next issue record after each BRX. The five invariants are
       checked at the ports only, and the concurrent assertions in the bound checkers of the
       units have not been written.
   * - RFC proof bounded at reduced sizes
     - The RFC and write-back are proved together for the first 8 cycles after reset
       (``formal-orw_rfc-bmc``), at 4 lanes, 4 warps, 2 slots of 2 entries, 4 pending writes per
       warp, 4 registers and 2 data bits in each lane. The units move data without looking at
       it, so 2 bits tell the last write from any older one. Within those 8 cycles the cover task
       reaches a read of every lane from the cache, the replacement of a dirty entry, an eviction
       of the followed register and a flush that drops its entries. A flush copy in the cycle of
       a stage-2 write into the same entry (F2) takes 9 cycles and is not reached, and the
       half-rate variant is not proved. At 4 slots of 6 entries with 32-bit lanes a run had not
       finished step 8 after 6 minutes. Assumptions stand for the scheduler and
       the scoreboard: a slot is bound when free and clean, to a warp that holds no other slot, a
       warp has at most one pending write of a register and reads none while it is pending, and
       the slot of an exited warp is not read.
   * - Stack proof bounded
     - The stack proof checks every property for the first 20 cycles after reset
       (``formal-orw_simt-prove``, 158 seconds), at 4 warps, 4 lanes and a stack depth of 3.
       Its cover task (``formal-orw_simt-cover``) drives one warp through four SSY and then SYNC
       against a port that answers at once, and reaches a spill request at step 21, a fill
       request and a pop after a spill at step 38 and a pop after a fill at step 49. These covers
       lie beyond the 20 proved cycles, so the stack properties are not proved across a spill or
       a fill, and the rule that a bounded proof reaches each of its covers is not met.
       ``test-simt`` and ``formal-sim-simt-0`` check the properties there in simulation.
       k-induction fails on ``simt_no_lost_entry_a`` from unreachable states, and the invariants
       of the spill unit that it needs have not been written.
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
   * - ``m10``
     - Waived mutant. It resets the scheduler's greedy warp number to all ones instead of zero.
       The number is read only while the greedy flag is set, the flag resets low, and the number
       is written in the cycle that sets the flag, so the reset value is never used. This is
       reasoned from the RTL. eqy on ``orw_sched`` proves about six partitions a minute and was
       stopped after 7 minutes, undecided.
   * - ``m12``
     - Waived mutant. It resets the slot age matrix to all ones. An entry is read only for two
       slots that both run a warp, and binding a warp to a slot writes that slot's row to zero
       and its column to one, so every entry that is read was written after reset. This is
       reasoned from the RTL, and no proof was run.
   * - Mutant ``m11`` survives
     - It resets the scheduler's quantum count to all ones. The count is read only while a
       promotable warp finds every slot busy, which cannot hold in the first cycle after reset
       because no warp is resident, and in that cycle the count is cleared, so the reset value is
       never used and no test can kill the row. This is reasoned from the RTL. eqy on
       ``orw_sched`` did not decide it within 7 minutes. Waiving it would make three waived rows
       against the limit of two, so ``make mutants`` fails on it.
   * - Reset-value mutants left out of CI
     - CI runs ``make mutants MUTANT_SKIP="m10 m11 m12"``, every row but the three reset-value rows
       of the scheduler (``m10`` and ``m12`` waived, ``m11`` surviving). The full ``make mutants``
       fails on ``m11`` until one of the three is proved equivalent.
   * - Timing at the slow corner
     - ``make synth`` of the full-rate design at 2.6 ns gives a worst slack of -264 ps and a total of
       -22.4 ns, by ideal clocks and fan-out wire loads before any repair. The failing paths end on
       the address pins of the 32 macros of a register-file bank, driven by one gate from the
       collectors' bank arbiter with no buffering (about 1.15 ns of logic and 1.66 ns on the
       unbuffered net). The layout flow's repair was not run on the full design. An earlier run,
       before the barrier counters, write-back, RFC, fetch, decode, stack, scoreboard and
       error-queue paths were restructured, missed by 10.6 ns. Since then the bank address and
       enables come from four flop copies per bank, and the collectors arbitrate the banks in the
       issue cycle. ``make synth`` of the full design has not been repeated after that change (the
       run was stopped for lack of memory on the shared machine). ``orw_collect`` synthesized alone
       at 2.6 ns meets timing with 204 ps to spare, but there the RFC lookup of the issue cycle is
       stood in for by the 520 ps input and output budgets, so the loop from ``sched_issue``
       through the RFC tags to the address flops is not timed as one path. ``orw_wb`` alone
       meets it with 80 ps to spare, its worst path being the stage-1 decision that loads the
       bank write data from the RFC slot state (given the same 520 ps input budget).
   * - Operand value check on lane 0
     - The partition checker compares lane 0 of every RFC capture and bank read with a shadow of
       the last write of that register. The other lanes are checked only through the results that
       the top-level harness compares with the reference model.
   * - Layout of part of the design only
     - The design is laid out unit by unit at 2.6 ns with ``make pnr-UNIT``, and the README gives
       the figures of every unit that routes every net with no DRC violation and no negative setup
       or hold slack at either corner. ``orw_rfc`` was laid out with 4 of its 32 lanes and
       ``orw_simt`` at 8 warps of 32 stack entries, not at full size. ``orw_collect`` (297,452 cells
       after synthesis, with no size parameter) was run once at full size (``pnr-orw_collect``), and
       the run was stopped after global routing. After the clock tree 42,513 endpoints missed hold,
       the worst of them the operand data flops of the collector units, which load from the
       register-file and RFC ports. Hold repair stopped at the flow's limit of 74,676 buffers and
       left a worst hold slack of about -400 ps at WC. Timing its inputs from the clock at one of
       its registers, as for ``orw_rf`` and ``orw_wb``, has not been tried, and its half-rate
       variant has not been laid out. ``orw_partition`` and ``orw_top`` have no size parameter and
       have not been laid out, so the paths between units, among them the register-file bank paths
       of the timing item above, have not been through layout.
   * - Gate-level runs not done
     - The synthesized netlist of the top has not been run in the simulator, and no netlist has
       been started from unknown values. The routed netlist of every unit laid out was proved
       equal to its RTL of the same size and variant from reset (``pnr-eqcheck-UNIT``), with the
       macros compared at their pins, except ``orw_wb``. Its proofs at full and half rate were
       stopped with no answer after about 1,600 s and 540 s of search, so those netlists are
       unproved.
