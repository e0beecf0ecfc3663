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
     - The issue-rate target is missed. The 48-warp DCT and CORDIC mix sustains 1.07
       warp-instructions per cycle over the whole run against the required 1.5. ``dv-top-mix``
       prints the rate per 2,000-cycle window, which stays between 1.29 and 1.45 in the compute
       phases and falls to about 0.8 while warps wait on loads. The bank-read target of
       the same test is met (56% fewer reads with the RFC on). The latencies below limit the rate.
   * - Pipeline latency above the plan
     - Issue to dispatch takes 3 cycles when every operand comes from the RFC and 5 with a bank
       read, and a result reaches a dependent issue after 6 cycles, where the plan counts 3 and 3.
       A warp issues at most once every 3 cycles. The figures are counted from the RTL stages and
       work against the issue-rate target.
   * - Next-use distance approximated
     - The RFC counts an entry's next use from its write-back, not from its producer's issue, and
       some misses bypass to the bank when the RFC could have taken them. Performance only.
   * - Exited warps' RFC entries written back
     - An exited warp's RFC entries are written back by the demotion flush instead of being
       dropped, which costs bank writes. Performance only.
   * - Younger control instructions after a fault
     - One or two instructions can issue after a fault is seen. They are squashed in the
       scoreboard, but a control instruction among them still acts in the stack unit (stack
       change, redirect, exit), and a push may spill a block to the warp's own backing store.
       A BRX whose second push traps with spill limit has applied its first push.
   * - Squashed instruction already dispatched
     - An instruction that is already in a dispatch register or a shared-port request when it is
       squashed is still sent, and write-back drops its result. A store squashed by the watchdog
       after that point still reaches memory. At half rate the high half of an instruction whose
       low half was sent is still sent.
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
     - The harness compares issue-trace cycles with result-handshake cycles, so an issue early by
       less than the trace delay is missed. WAR is checked only through operand values, BRX
       operands are not seen at the ports, and a BAR retire is not checked against the other
       warps' arrivals.
   * - ``formal-orw_simt-cover``
     - The bounded stack proof reaches its first spill request at step 21 and no pop after a spill
       or a fill within 24 steps, so "no push lost during a spill or fill" and "a fill lands below
       the on-chip entries" are not established by the proof. ``test-simt`` covers them in
       simulation.
   * - Proofs are bounded
     - The arbiter and stack proofs run to depth 20 and the RFC proof to depth 8. k-induction of
       the arbiter failed from unreachable states, and the other engine timed out at 15 minutes.
       The RFC proof checks lane 0 data only and assumes that write-back keeps its side of the
       protocol; the pair was not proved together.
   * - RFC sizes are not parameters
     - ``orw_rfc`` has no slot, way or lane parameters, so its proof runs at the full 8 slots of
       6 entries with the data cut to lane 0.
   * - Half-rate SFU bound assumes the shared credit
     - The arbiter proof of the half-rate SFU assumes that only one partition holds an SFU request,
       which the shared credit in the schedulers provides. Two simultaneous SFU requests wait up to
       8 busy cycles plus the occupancy.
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
     - It resets the scheduler's quantum count to all ones, and ``test-sched`` passes on it. No
       test of the first demotion after reset kills it and no proof has been run, so
       ``make mutants`` fails on it.
   * - Mutant ``m17`` survives
     - It makes the scoreboard's load-after-store order condition true for any load or any store
       entry (``|`` for ``&``), which only adds stalls. ``test-sched`` checks hazards and order,
       not the stalls, and passes on it.
   * - Mutant ``m25`` survives
     - It delays the watchdog's firing by one cycle (``>`` for ``>=``). No test checks the cycle
       at which the watchdog fires.
   * - Mutant ``m28`` survives
     - It sets a warp's barrier-arrival flag when the warp leaves at exit, where the RTL clears it.
       The warp-control tests pass on it.
   * - Mutant ``m33`` survives
     - It delays a barrier timeout by one cycle (``>`` for ``>=``). No test checks the cycle at
       which a barrier times out.
   * - Timing at the slow corner
     - ``make synth`` of the full-rate design at 2.6 ns gives a worst slack of -264 ps and a total of
       -22.4 ns, by ideal clocks and fan-out wire loads before any repair. The failing paths end on
       the address pins of the 32 macros of a register-file bank, driven by one gate from the
       collectors' bank arbiter with no buffering (about 1.15 ns of logic and 1.66 ns on the
       unbuffered net). The layout flow's repair was not run on the full design, and the address
       is not yet registered. An earlier run, before the barrier counters, write-back, RFC, fetch,
       decode, stack, scoreboard and error-queue paths were restructured, missed by 10.6 ns.
   * - Layout not run on the full design
     - The router has placed and routed an earlier version of the trap unit alone from the project's configuration
       (no DRC violation, positive setup and hold slack). The full design (1.9 million cells) and
       the equivalence check of routed netlists have not been run, and the gate-level run from
       unknown values has not been done.
