Known issues
============

Each failing test, missed target, unbuilt feature and known weakness of the design or its checks is
listed here with its reason. A failing test is named by its make target in double back quotes
(for example ``test-name``), and ``make test`` reports it without failing the run.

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
       the same test is met (56% fewer reads with the RFC on). The latencies below and the demotion
       of warps on every long wait limit the rate.
   * - Pipeline latency above the plan
     - Issue to dispatch takes 3 cycles when every operand comes from the RFC and 5 with a bank
       read, and a result reaches a dependent issue after 6 cycles, where the plan counts 3 and 3.
       A warp issues at most once every 3 cycles. The figures are counted from the RTL stages and
       work against the issue-rate target.
   * - Demotion on every SFU wait
     - The scheduler demotes a warp whose head waits on an SFU result as well as on a load, which
       flushes its RFC slot each time and costs bank reads.
   * - Demotion on a stack wait
     - The scheduler cannot tell a fill or barrier wait from a short control wait, so it demotes a
       warp after 8 cycles of stack-unit wait.
   * - Next-use distance approximated
     - The RFC counts an entry's next use from its write-back, not from its producer's issue, and
       some misses bypass to the bank when the RFC could have taken them. Performance only.
   * - Exited warps' RFC entries written back
     - An exited warp's RFC entries are written back by the demotion flush instead of being
       dropped, which costs bank writes. Performance only.
   * - Flush writes take the banks first
     - Write-back gives RFC flush writes priority over results at each bank, where the RFC
       protocol puts them last. No data is lost but results wait while a slot flushes.
   * - Same register in two sources
     - An instruction naming one register in two sources reads the bank row twice.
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
   * - Mutant ``m07`` survives
     - Forcing the reservation-table update enable high changes nothing, because the register
       keeps its value when the enable is low. Proved equivalent for the two-requester ports;
       the four-requester LSU proof timed out at 120 seconds.
   * - Mutants ``m10``, ``m11`` and ``m12`` survive
     - They flip the reset values of the scheduler's greedy warp, quantum count and slot age
       order. ``test-sched`` checks hazards, order and bounds but not which warp is picked first
       after reset, so these survive. They need a directed test of the first picks after reset,
       or a proof of equivalence, which have not been written.
   * - Mutant ``m14`` cannot be applied
     - Its line in the scoreboard was rewritten by the timing changes, so the row no longer
       applies and has not been replaced by a new draw.
   * - Mutants not run
     - ``m23``, ``m24``, ``m25``, ``m26``, ``m27`` and ``m28`` (trap and warp-control rows, which
       name the whole suite) have not been run. Of the 30 rows, 19 were killed, 4 survived (m07,
       m10, m11, m12) and m14 no longer applies.
   * - Coverage and mutants outside CI
     - ``make coverage`` takes about 25 minutes on eight cores because it rebuilds every testbench
       with coverage, and each mutant rebuilds its unit test, so CI runs lint, elab, test and
       formal only. Coverage was last measured at 99.6% of lines and 99.0% of branches with all
       42 cover points hit. Of the 30 mutants, the rows of the warp-control and trap units name
       the whole test suite and have not been run.
   * - Timing at the slow corner
     - ``make synth`` of the full-rate design at 2.6 ns gives a worst slack of -264 ps and a total of
       -22.4 ns, by ideal clocks and fan-out wire loads before any repair. The failing paths end on
       the address pins of the 32 macros of a register-file bank, driven by one gate from the
       collectors' bank arbiter with no buffering (about 1.15 ns of logic and 1.66 ns on the
       unbuffered net). The layout flow's repair was not run on the full design, and the address
       is not yet registered. An earlier run, before the barrier counters, write-back, RFC, fetch,
       decode, stack, scoreboard and error-queue paths were restructured, missed by 10.6 ns.
   * - Layout of part of the design only
     - The design is laid out unit by unit at 2.6 ns with ``make pnr-UNIT``. ``orw_trap``,
       ``orw_warpctl``, ``orw_decode``, ``orw_fetch``, ``orw_simt`` and ``orw_port_arb`` route every
       net with no DRC violation and no negative setup or hold slack at either corner, and the
       README gives their figures. ``orw_simt`` was laid out at 8 warps of 32 stack entries, not
       at 24 warps, and only the full-rate variant of ``orw_trap`` and ``orw_port_arb`` was laid
       out. ``orw_collect``, ``orw_rf``, ``orw_rfc``, ``orw_wb``, ``orw_sched``,
       ``orw_scoreboard``, ``orw_partition`` and ``orw_top`` have not been laid out, so the
       register-file bank paths of the timing item above have not been through layout.
   * - Gate-level runs not done
     - The synthesized netlist of the top has not been run in the simulator, and no netlist has
       been started from unknown values. The routed netlists of ``orw_trap``, ``orw_warpctl``,
       ``orw_decode``, ``orw_simt`` and ``orw_port_arb`` were proved equal to their RTL from reset
       (``pnr-eqcheck-UNIT``). The proof of ``orw_fetch`` ended with no answer after 2,819 s of
       search, because its synthesis stages, which pair the registers, could not be read with
       the I-cache macro undefined in them, so that netlist is unproved.
