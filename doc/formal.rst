Formal proofs
=============

The scheduler (``bnc_scheduler`` with ``bnc_frame_table``, ``bnc_dispatch``, ``bnc_edf_select``, ``bnc_job_table``, ``bnc_job_account``, ``bnc_pass_control``, ``bnc_cw_table``, ``bnc_pass_select`` and ``bnc_drr``) is checked with SymbiYosys on the wrapper ``formal/bnc_scheduler_fv.sv``. The wrapper drives the scheduler's ports from a small environment model, tracks one job by its tag and states the properties on the scheduler's ports. The codeword table size is the scheduler's parameter CODEWORDS, 512 in the product, and the proofs run the same RTL with CODEWORDS = 4, where codeword indices wrap at 4. Every other size comes from ``bnc_pkg`` (32 job slots, 16 frame records, 16 users), and the state space is cut down by constraining the inputs.

The RTL is read with ``read_slang --ignore-assertions -G CODEWORDS=4``, because Yosys takes only a clocked assertion of one expression and the units' own assertions use implication. The wrapper is then read on its own, with its assertions, and its instance of the scheduler refers to the module already read. Its CODEWORDS parameter must therefore equal the value in the first read, and the override warning of that second read is switched off. Registers without a reset start at zero in the proofs (``setundef -zero -init``).

Progress within a bound is proved on four of the scheduler's units alone, each in its own wrapper (``formal/bnc_drr_fv.sv``, ``formal/bnc_dispatch_fv.sv``, ``formal/bnc_job_table_fv.sv`` and ``formal/bnc_job_account_fv.sv``), by k-induction, so these proofs are unbounded. They are described under Progress bounds below. Completion uniqueness is proved the same way on the two units that own jobs and completions together (``formal/bnc_completion_fv.sv``), and so is the pass queue of the dispatcher (``formal/bnc_pass_queue_fv.sv``), as described under Completion uniqueness and the pass queue. Exclusive ownership of codeword indices is proved by k-induction on the scheduler with its dispatcher, pass control and job accounting cut away (``formal/bnc_codeword_owner_fv.sv``), and the CI subset runs the same properties bounded to depth 6, as described under Codeword ownership. The whole scheduler is too large for induction, and its wrapper's properties are proved to a depth.

Outside the scheduler, SymbiYosys also proves mutant M10 equivalent to the product from reset, by k-induction on a miter of the two FFT delay lines. That proof is run by ``make mutants-equiv``, not by ``make formal``, and is described in ``doc/verification.rst`` under Mutants.

Scheduler wrapper
-----------------

Environment
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Input
     - Model
   * - reset
     - asserted in the first cycle only
   * - ``i_cycle``
     - counts up from zero after reset
   * - ``i_watchdog_limit``
     - LIMIT (8 unless a task sets it)
   * - ``i_users``
     - users 0 and 1 with ENABLE and a 2-bit QUOTA, free values taken in reset and held. Every other field is zero
   * - ``i_job``
     - free ``valid``, ``late``, ``reason``, ``num_cw``, tag, user (0 or 1), PASS_WEIGHT and MAX_PASSES, with tags narrowed to TAG_W (2) bits and MAX_PASSES at most 3. An admissible job names the next frame to start and has one or two codewords, and it is offered only while fewer than MAX_JOBS (2) slots are valid, so only slots 0 and 1 are used. E is 512 at QPSK, so a codeword takes one LLR page. Every other descriptor field is zero
   * - ``i_abort_valid``, ``i_abort_tag``
     - free, tag narrowed to TAG_W bits
   * - ``i_event``
     - frames start in identifier order, at most MAX_FRAMES (4) of them, each with one data symbol at 512 points. A frame can be cut once, with a count of 0 to 2 queued symbols, pilot included, that is never below what its reports so far imply. The next frame starts only after the channel report and the sweep of the previous one, or after a cut with nothing queued
   * - ``i_chan_frame``, ``i_sweep_done``
     - one channel report per started frame with ``lost`` free, none for a frame cut before its pilot was queued, then one sweep report per data symbol still expected unless the estimate was lost
   * - ``i_cw_ready``
     - for a started job in slot 0 or 1, codewords in index order with ``dropped`` and ``partial`` free, none after the job's stop notice on ``o_abort_job``. The report of a per-codeword pass (``extra`` = 1, ``dropped`` free) follows its ``i_pass_done`` by one cycle unless the stop notice came first, and a first-pass report waits behind it
   * - ``i_pass_ready``, ``i_pass_done``
     - the detector holds one pass. ``o_pass`` is taken within PASS_WAIT (3) cycles while the detector is idle, and ``i_pass_done`` follows within DETECT_WAIT (3) cycles, also after a stop notice
   * - ``i_decode_ready``
     - one command outstanding at a time, and a command waiting at an idle decoder is taken within DECODE_WAIT (4) cycles
   * - ``i_result``
     - one result per command, on the command's engine, within RESULT_WAIT (4) cycles, with ``crc_ok``, ``dropped``, ``harq_written`` and ``extrinsic_sent`` free (no extrinsic output on a dropped result)
   * - ``i_publish``
     - one report after each result with ``extrinsic_sent``, within PUBLISH_WAIT (3) cycles and before the decoder takes its next command, ``flipped`` equal to the command's ``publish`` and the version opposite to the codeword's published one
   * - ``i_dma_done``
     - one write response per write announced by a result (decoded data, and HARQ when ``harq_written``), after the result, within WRITE_WAIT (4) cycles of the last response while writes are pending, with ``error`` and ``window`` free
   * - ``i_compl_ready``
     - free, and asserted at the latest after ACCEPT_WAIT (4) cycles of ``o_compl_valid``

The tracked tag is a free value taken in reset. The environment offers it at most once after reset, so every completion with that tag belongs to the tracked job, whether the job is admitted or completed at once as LATE or INVALID.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement in the wrapper
   * - completion uniqueness
     - a completion with the tracked tag is taken from ``o_compl`` only after the tracked job was admitted, and at most once
   * - progress
     - the tracked job completes within BOUND cycles of its admission (stated but not proved, see below)
   * - live decode
     - while ``o_decode_valid`` is asserted, the command's job slot is valid and not stopped
   * - own codeword
     - the command's codeword lies in its job's range (``cw - cw_base`` modulo CODEWORDS below ``num_cw``)
   * - exclusive codeword
     - while slots 0 and 1 are both valid, no codeword index lies in the ranges of both (``o_jobs``, ``cw - cw_base`` modulo CODEWORDS below ``num_cw``)
   * - own pass
     - while ``o_pass_valid`` is asserted, the pass's job slot is valid and not stopped and its codeword lies in the job's range
   * - exclusive pass
     - a pass is first offered on ``o_pass`` only for a codeword with no pass in flight, counted from a first-pass report or a grant to the pass's result without extrinsic output or its publish report
   * - pass order
     - a pass numbered 0 is a retry of a codeword whose first-pass or retry LLRs were dropped. Pass n above 0 follows pass n - 1 of the codeword, whose result did not pass CRC and whose publish report flipped, and n is below the job's MAX_PASSES
   * - decode once
     - every decode command answers one waiting report: a first-pass report, or the report of a granted pass with the same pass number
   * - nothing lost
     - when the tracked job's completion is formed with a status other than ABORT, WATCHDOG or INPUT_ERROR, none of its codewords has a reported pass without a decode command or a granted pass without its report

Cover points show that the tracked job can complete with STATUS_OK, STATUS_WATCHDOG or STATUS_ABORT after a decode, with STATUS_INPUT_ERROR and with STATUS_LATE, that a retry is granted, that the nothing-lost check is reached, and that an extra pass is granted.

Progress bounds
---------------

Each progress property is a monitor counter in the wrapper and an immediate assertion on it, which is the form Yosys proves, and the same property written as a concurrent assertion for Verilator. A wrapper reads registers inside its unit through probe signals. The proof drives them with ``connect -set`` after flattening, because the RTL is read apart from the wrapper, and simulation drives them by hierarchical reference. read_slang drives a variable that is never assigned from a buffer of constant x, and a plain ``connect -set`` also cuts the aliases through which a process reads the probe. The round robin and ownership proofs therefore delete that buffer before ``proc`` and connect with ``connect -nounset -set``, and their prepared models contain no undriven net. In the latest CI run the other unit proofs' logs show no driver conflict, and their prepared models no undriven net. The strengthening invariants that the induction needs are assertions in the same wrappers, so they are proved with the bound and also checked in simulation.

A wrapper's inputs are free apart from rules that the rest of the scheduler keeps, which are built into the wrapper: a job is admitted only into a free slot, a frame record is released only when its jobs are stopped, a per-codeword pass is queued only while the queue has room, a decode result comes only for a command taken on that engine, and a slot is DONE once per admission. Two waits on neighbouring units are assumed, and each is named below with its proof.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Unit
     - Bound
     - Condition
   * - ``bnc_drr``
     - granted at the latest in committed decision 16 ceil(16 / w)
     - the user is a candidate with the same weight w > 0 at the start of every decision
   * - ``bnc_dispatch``
     - reserved, or its dropped codeword passed over, at the latest in cycle DECODE_WAIT + 7 of the condition
     - the job is a candidate ahead of every other candidate by the earliest-deadline rule (wrapped deadline, then lower slot) in every cycle
   * - ``bnc_job_table``
     - out of WAIT and RUN at the latest in cycle LIMIT + 33 after the admission cycle, and in DRAIN the cycle after an abort hit
     - the watchdog limit LIMIT is nonzero and unchanged
   * - ``bnc_job_account``
     - loaded into the output register at the latest in cycle ACCEPT_WAIT + 1 of the condition
     - the job is DONE and no lower slot is DONE

The round robin has the only bound that counts decisions rather than cycles. A decision's deficits and visit position are held until ``bnc_pass_select`` commits its grant (``i_commit``), and a decision that is dropped at its commit step changes neither, so the bound counts committed decisions. The wrapper commits a held decision from a free input, never in the cycle that starts the next one, as ``bnc_drr`` asserts. A user that is a candidate needs v = ceil((16 - d) / w) more visits, at most ceil(16 / w), and lies p places (0 to 15) after the visit position. If it loses a committed decision in which it was visited k times, v falls by k and stays at least 1. If it was not visited, the winner reached 16 in its first round and lies between the position and the user, and the position moves past the winner, so p falls while v is unchanged. The measure 16 (v - 1) + p therefore falls by at least one per lost decision, and it starts below 16 ceil(16 / w). The wrapper counts lost decisions at their commit and asserts that the count plus the measure, taken from the deficit and position registers, stays below the bound. A change of the user's weight restarts the count.

The snapshot and winner registers of a decision in progress, and the held result of a decision waiting for its commit, are free in an induction step unless invariants tie them to the state they came from. Before the commit step was added, the proof needed depth 6 to reach back to the start of a decision. The invariants are: one stage is active at a time, the tracked user's snapshot holds it as a weighted candidate with its weight and with the rounds that its deficit gives, the registered winner's key (rounds, then distance from the visit position) is no larger than the tracked user's, and a held decision that grants another user has already lowered the measure by one in its held deficits and position. The induction then closes at depth 2. Only the tracked user's entries are constrained, because the other users' rounds enter the argument only through the winner's key.

A decision is done three cycles after the cycle that starts it, and the round robin is busy in those three cycles, so back-to-back decisions are four cycles apart. In the scheduler ``bnc_pass_select`` starts a decision only when it is idle, no pass is held on ``o_pass`` and the engines have room, and a granted decision spends three more cycles finding and committing the codeword, so decisions are at least seven cycles apart. Retries go ahead of the round robin, and the time that ``o_pass`` waits for the detector and the engine room waits for decodes come from the neighbouring units, so no bound in cycles is proved for an extra pass.

The dispatcher's choice is three cycles old. In the first three cycles of the condition it can still reserve another job, at the latest in the third. That command is read and addressed in the next two cycles, offered from the cycle after and taken within DECODE_WAIT more, and the dispatcher is idle again in the next cycle, where the choice names the tracked job. Per-codeword passes are taken from the queue only while no job is a candidate, so they cannot start while the tracked job waits. The cover task reaches the worst case. The proof assumes that a decoder takes an offered command within DECODE_WAIT cycles. The specification sets no such limit, so the bound is in terms of it. Jobs with earlier deadlines go first, as the specification allows, and each of their codewords keeps the dispatcher from one reservation to the next for at most DECODE_WAIT + 4 cycles. The invariants say that after three cycles of the condition the earliest-deadline choice names the job, and they limit the count for each dispatcher state.

The watchdog scan visits each slot once in 32 cycles and decides two cycles after the visit, from the elapsed time read one cycle after it. A job whose age reaches LIMIT just after its visit therefore waits for the next visit. The invariants equate the elapsed time with the wrapper's age count and bound the age by LIMIT plus the cycles since the scan last visited the slot. The bound is 8 cycles tighter than the 40 that the interface section allows (Job lifetime, abort and watchdog), and simulation reaches it exactly. It is proved for LIMIT 8 and LIMIT 200.

The completion register loads the lowest DONE slot first, and an immediate completion only when no slot is DONE. Both orders are asserted in the wrapper, and the cover task reaches the bound. The proof assumes that the output register is taken within ACCEPT_WAIT cycles. The host takes it whenever the completion ring has room, and the interface section holds completions back while the ring is full, so the obligation falls on software to pop the ring. This is the only fairness assumption among the four proofs that the specification places on the environment. When several jobs are DONE at once, which happens while the output register is held, they leave in slot order. The interface section gives the order in which their outcomes were decided instead, and the two differ when a higher slot was decided first.

A job with lower DONE slots waits for them. A lower slot is given back only when its frame record is released, records are released oldest first, and a record is not released while one of its jobs is DONE. A lower slot can therefore complete ahead of the tracked job at most twice (once in a record older than the tracked job's and once more after it is reused), and the job in slot j is loaded within (2 j + 1)(ACCEPT_WAIT + 1) cycles of becoming DONE. This argument is not proved.

Two more steps between an abort or watchdog decision and a free slot are not proved either. A DRAIN job waits for its passes in flight, decode results, publish reports and write responses, whose timing the neighbouring units set. The release of a frame record, and with it the reuse of its job slots, waits for older records and for the sweep of the frame. A released slot is free in the next cycle, and admission can take it then.

Completion uniqueness and the pass queue
----------------------------------------

``formal/bnc_completion_fv.sv`` joins ``bnc_job_table`` and ``bnc_job_account`` as the scheduler joins them, with every other input free. Two rules of the scheduler are built in: a job is admitted only into a slot that is not valid, and a frame record is released only when none of its valid jobs is short of STOPPED, which is how ``bnc_scheduler`` forms the record's busy flag. An immediate completion is loaded only while none waits, as ``o_job_ready`` allows. The counters of first passes, results, writes, detections and publish reports are reduced to one free bit per slot that says whether they have settled, so every order and timing of those events is allowed, and the watchdog limit, the cycle count, aborts, frame starts, frame ends and orphans are free. The host's ready is free, and no fairness is assumed.

The harness tracks one slot, a free value taken in reset, through all its admissions. Ghost registers record whether the slot was ever admitted, whether the completion of its latest admission was formed (the slot was loaded into the output register), whether the output register holds one of its completions and with which tag, and whether that completion was taken.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement in the harness
   * - at most one
     - a completion of the slot is formed only after an admission and at most once per admission, and it carries the admitted job's tag
   * - none lost to reuse
     - the slot is admitted again only after the completion of its previous admission was formed
   * - none overwritten
     - a formed completion stays in the output register, with its tag, until the host takes it, and it is taken once

The invariants that close the induction say that a valid admitted slot is STOPPED exactly when its completion was formed, that an admitted slot that is no longer valid was formed, that the job table's tag is the admitted one, and that a formed completion not yet taken is the one in the output register. Every admission therefore yields at most one completion, and exactly one once the job reaches DONE. That a job reaches DONE is the progress part: ``watchdog_prove`` bounds WAIT and RUN and ``completion_prove`` the load of a DONE slot, while DRAIN to DONE depends on the neighbouring units and is not proved (see Progress bounds).

``formal/bnc_pass_queue_fv.sv`` wraps ``bnc_dispatch`` with CODEWORDS = 4. A per-codeword pass is pushed only while the queue has room, and a decode result comes only for a command taken on that engine. Candidates, deadlines, marks, admissions and the decoder's ready are free. The harness counts the entries pushed and not yet taken as a decode command (``o_queue_taken``), and it tracks one pushed entry at a time, chosen by a free input, with the number of entries ahead of it.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement in the harness
   * - nothing duplicated
     - no decode command is taken from the queue without an entry for it
   * - nothing lost
     - the entries pushed and not yet taken equal the queue's count plus the one that the dispatcher holds (state READ, ADDRESS or OFFER with the command from the queue)
   * - order and content
     - the tracked entry leaves as the command taken after exactly the entries ahead of it, with its codeword, job and pass number

The invariants give the queue's count against its pointers and ready and valid registers, the place of the tracked entry in the queue's storage or in the dispatcher's command registers, and the agreement of the dispatcher's state with its valid register. The queue's storage is mapped to registers (``memory_map``) before the harness is read, so that the proof can reach it through probes.

Both proofs were run on faulty copies to show that they can fail. A job table that can keep a slot DONE after its completion is loaded fails ``unique_prove`` (the induction step fails at depth 3, and a bounded run to depth 8 finds a second completion of the slot), and a queue that skips a read-pointer advance fails a bounded run of ``queue_prove``. The random run fails on both copies as well.

Codeword ownership
------------------

Codeword indices are allocated in ``bnc_scheduler`` (the ring registers ``alloc_r`` and ``free_cw_r``), held in ``bnc_job_table`` (each valid slot's ``cw_base`` and ``num_cw``) and freed when ``bnc_frame_table`` releases the oldest record, whose total is the sum of its jobs' counts. ``formal/bnc_codeword_owner_fv.sv`` therefore instantiates ``bnc_scheduler`` itself with CODEWORDS = 4. After the RTL is read, the outputs of ``bnc_dispatch``, ``bnc_pass_control`` and ``bnc_job_account`` and the job table's phases are cut into free values (``cutpoint``), so counts, reports, completion pushes and job phases take any value in any cycle, and a record is released whenever the frame table's own conditions and a free busy flag allow it. Every scheduler input is free. What remains is the ring, the frame table, the job table's slots and the admission rule (a free slot, enough free indices, closed in the cycle of a frame start), so the check covers every release timing and every job outcome.

No assumption is made on frame starts. The ingress refuses a frame start while all 16 records are in use (interface section, Frames in flight), and the frame table also creates no record for a frame start that would need one then, so no start can overwrite the oldest record whatever the events. The harness asserts that no record is created by a frame start while the table is full, a property of the frame table on its own. ``bnc_frame_table`` and ``bnc_scheduler`` assert in simulation that such a start never arrives, which the ingress's refusal ensures.

The harness keeps ghost state: for each index, whether it is held and by which slot, set by an admission for the indices from ``alloc_r`` on and cleared by a release for the indices from the oldest held one on. Ring positions carry one bit above the index, so that a full ring and an empty one differ, and each record's first position is recorded when the record is created.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement in the harness
   * - exclusive
     - no index lies in the ranges of two valid slots (``cw_base`` and ``num_cw`` of ``o_jobs``, modulo CODEWORDS)
   * - allocated while free
     - an admission takes only indices that are not held
   * - freed once, by the owner
     - a release frees only held indices, each held by a valid job of the released record
   * - freed whole
     - every index of a valid job of the released record lies in the freed part, so the job leaves the job table with all of its indices in the release cycle
   * - no use after free
     - every index in a valid job's range is held, with that job as its owner

The scheduler registers its reset, so it leaves reset one cycle after the harness. The ghost state leaves reset with the scheduler, and the properties are checked from that cycle on. The invariants written for the induction tie the scheduler's reset stage to the harness's copy of it, and they relate ``alloc_r`` and ``free_cw_r`` to the ghost positions, the frame table's count to its head, tail and valid records, each valid record to a contiguous run of indices that starts where the one before it ends (the oldest at the oldest held index, the newest ending at ``alloc_r``), and the held indices to the allocated part of the ring, each owned by a valid job that has it in its range and lies in that job's record's run. Runs of valid records are also asserted in order, pairwise, so that a freed index cannot lie in a later record's run. A valid record whose weights were given up (``weights_given_r``) is started or orphaned, because only such a record gives them up, so a record that admissions can still join is never the one released. Only two tracked slots, free values taken in reset, carry the properties that name a slot (exclusive, no use after free, freed whole), and they stand for every pair because their choice is free. The per-index properties and invariants cover all 32 slots through the owner.

``owner_prove`` proves the properties and the invariants together by k-induction at depth 1 with bitwuzla, so they hold at any depth. It took 141 s of wall time and 137 s of CPU time on one core (``taskset -c 3``) at a load average of about 13. With yices the same induction step did not finish within 18 minutes. It passed again in 147 s on one core (``taskset -c 7``) on the scheduler whose inputs and handshake outputs were registered for the port budgets. ``owner_bmc`` checks the properties alone from reset to depth 6 with yices. ``formal/run.sh ci`` runs both with a limit of 600 seconds each (``OWNER_LIMIT``). The cover task ``owner_cover`` reaches a release and an admission of indices in one cycle at step 7.

Decode commands and passes name their codeword on ``o_decode`` and ``o_pass``, which come from the cut units. That they use only held indices of their own job follows from the no-use-after-free property together with the scheduler's own codeword assertion (a decode command's codeword lies in its valid job's range), which the scheduler wrapper proves to its depth and the unit tests simulate. The simulation counterpart below checks the uses directly.

A copy of ``bnc_scheduler`` whose ring advances one index short per admission fails the induction step of ``owner_prove`` within 30 s, on the invariant that ties ``alloc_r`` to the ghost allocation position. It passes ``owner_bmc`` to depth 6, and a bounded run to depth 10 finds it at step 6 (no use after free), while the product passes that run in 35 s. The random run below fails on the same copy in seeds 1 to 5, on the allocated-while-free assertion. A copy of the harness without the weights-given invariant fails the induction step of ``owner_prove`` within 30 s as well.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 12 26 24 14 24

   * - Task
     - Properties
     - Size
     - Engine
     - Result
   * - ``drr_prove``
     - round robin bound, decision timing
     - 16 users, free candidates, weights and starts
     - smtbmc yices, k-induction, depth 2
     - proved, unbounded (124 s in the ``formal/run.sh ci`` run below. Before the commit step, 112 s and 20 s of CPU against 292 s and 81 s at depth 6 in one run side by side)
   * - ``dispatch_prove``
     - first-pass dispatch bound
     - 32 jobs, CODEWORDS 4, deadlines within 8 of 0xFFFFFFFC, DECODE_WAIT 4
     - smtbmc yices, k-induction, depth 6
     - proved, unbounded (24 s)
   * - ``watchdog_prove``
     - watchdog bound, abort to DRAIN
     - 32 slots, LIMIT 8
     - smtbmc yices, k-induction, depth 4
     - proved, unbounded (19 s)
   * - ``watchdog_long_prove``
     - as ``watchdog_prove``
     - 32 slots, LIMIT 200
     - smtbmc yices, k-induction, depth 4
     - proved, unbounded (35 s)
   * - ``completion_prove``
     - completion order and bound
     - 32 slots, ACCEPT_WAIT 4
     - smtbmc yices, k-induction, depth 8
     - proved, unbounded (11 s)
   * - ``unique_prove``
     - at most one, none lost to reuse, none overwritten
     - 32 slots, 16 records, one tracked slot
     - smtbmc yices, k-induction, depth 3
     - proved, unbounded (96 s, 15 s of CPU)
   * - ``queue_prove``
     - nothing duplicated, nothing lost, order and content
     - queue of 4, 32 jobs, CODEWORDS 4, one tracked entry at a time
     - smtbmc yices, k-induction, depth 3
     - proved, unbounded (71 s, 11 s of CPU)
   * - ``owner_bmc``
     - exclusive, allocated while free, freed once by the owner, freed whole, no use after free
     - scheduler with CODEWORDS 4, 32 slots, 16 records, two tracked slots, free inputs, phases and unit outputs
     - smtbmc yices
     - passed, bounded to depth 6 (36 s on this revision)
   * - ``owner_prove``
     - as ``owner_bmc``, with the invariants
     - as ``owner_bmc``
     - smtbmc bitwuzla, k-induction, depth 1
     - proved, unbounded (141 s on one core, 137 s of CPU)
   * - ``owner_cover``
     - a release and an admission in one cycle, both with indices
     - as ``owner_bmc``
     - smtbmc yices
     - reached at step 7
   * - ``unique_cover``, ``queue_cover``
     - a tracked slot admitted again after its completion was taken, and the tracked entry taken with five entries held
     - as the proofs
     - smtbmc yices
     - reached at steps 6 and 7
   * - ``drr_cover``, ``dispatch_cover``, ``completion_cover``
     - a grant after three lost decisions, and each bound's last cycle
     - as the proofs
     - smtbmc yices
     - reached at steps 17, 13 and 8
   * - ``bmc``
     - uniqueness, live decode, own codeword, exclusive codeword, own pass, exclusive pass, pass order, decode once, nothing lost
     - two jobs, LIMIT 8, waits 4
     - smtbmc yices
     - passed, bounded to depth 13 (382 s, 234 s of CPU, before exclusive codeword joined; 1,113 s in the last full run)
   * - ``bmc_one``
     - as ``bmc``
     - one job, LIMIT 1, waits 4
     - abc bmc3
     - passed, bounded to depth 18 (326 s, 209 s of CPU, before exclusive codeword joined; 995 s in the last full run)
   * - ``cover``
     - cover points except the watchdog and the extra pass
     - two jobs, LIMIT 8, waits 4
     - smtbmc yices
     - all six reached (LATE at step 4, nothing-lost check at step 7, input error at step 8, retry at step 12, OK and abort at step 16), 337 s
   * - ``cover_pass``
     - cover points except the watchdog, retry and nothing-lost check, with the extra pass
     - one job, LIMIT 8, waits 4
     - smtbmc yices
     - all five reached, the extra pass at step 22, 328 s
   * - ``cover_one``
     - watchdog cover point
     - one job, LIMIT 1, waits 4
     - smtbmc yices
     - not run on this harness. Before the codeword table joined the scheduler it reached all five at step 39 in 10 minutes, over the limit
   * - ``progress``
     - progress with BOUND 64
     - one job, LIMIT 1, waits 2
     - abc bmc3
     - not run on this harness and never proved. Before the codeword table joined the scheduler, step 67 had not finished after 9 minutes

``make formal`` (``formal/run.sh``) runs every task above except ``cover_one`` and ``progress``, two at a time, the four scheduler-wide tasks first, and then the three random runs described below. A scheduler-wide task is stopped at 1,800 seconds (``SCHEDULER_LIMIT``) and every other task at 600, because each scheduler-wide task reads and prepares the whole scheduler before its solver starts. ``formal/run.sh ci`` runs the six unbounded proofs (the four progress bounds, completion uniqueness and the pass queue) with a limit of 300 seconds each, ``owner_bmc`` and ``owner_prove`` with a limit of 600 seconds (``OWNER_LIMIT``, which also applies to ``owner_cover``), 20 seeds of the progress and uniqueness random runs and 10 seeds of the scheduler wrapper's. Other tasks are run by name (``formal/run.sh progress``). Every task is reported as PASS, FAIL or TIMEOUT, a task that reaches its limit or ends undecided fails, and so does the run. ``FORMAL_LIMIT`` sets one limit in seconds for every task.

The last ``make formal`` passed every task and all three random runs in 2,048 s of wall time and 1,513 s of CPU time, on a host with a load average of 20 to 30 on 8 cores. The scheduler-wide tasks took 1,113 s (``bmc``), 995 s (``bmc_one``), 682 s (``cover``) and 663 s (``cover_pass``), each inside its limit, and the unit proofs 13 to 214 s (``drr_prove`` the longest). The times in the Results table come from runs on a less loaded host, except those of ``unique_prove`` and ``queue_prove``, which come from a run at the load above. In an earlier run of ``formal/run.sh ci`` held to two cores at that load, ``drr_prove`` reached the 300-second limit (it took 85 s on a less loaded host and 214 s in the full run), so the CI subset can fail on time alone on a loaded host. The next run of ``formal/run.sh ci``, held to two cores with ``taskset -c 0,1`` at a load average of about 20, passed in 354 s of wall time and 325 s of CPU time, with ``drr_prove`` at 182 s, ``unique_prove`` at 33 s and ``queue_prove`` at 25 s, and its 10 scheduler seeds granted 46 extra passes. Those runs predate the round robin's depth-2 proof, its commit step and the ownership tasks.

The round robin's depth-6 proof and its depth-2 proof were run side by side on the round robin of before the commit step, under ``taskset -c 0-5`` at a load average of about 35: 292 s of wall time and 81 s of CPU time against 112 s and 20 s. The latest ``formal/run.sh ci``, on the round robin with its commit step and with the ownership tasks, passed every proof and random run under ``taskset -c 0-5`` at a load average of about 30 in 924 s of wall time and 351 s of CPU time: ``drr_prove`` 124 s, ``dispatch_prove`` 84 s, ``watchdog_prove`` 78 s, ``completion_prove`` 37 s, ``unique_prove`` 88 s, ``queue_prove`` 67 s and ``owner_bmc`` 203 s, with 46 extra passes in the 10 scheduler seeds. A second run on the final sources passed in 198 s of wall time and 166 s of CPU time at a load average of about 19, with ``drr_prove`` at 39 s and ``owner_bmc`` at 66 s and the Verilator builds taken from ccache. Held to two cores with ``taskset -c 0,1`` at a load average of about 28, ``owner_bmc`` alone passed in 143 s of wall time and 40 s of CPU time. No complete ``make formal`` has been run since the commit step and the ownership tasks were added.

The wrapper's own progress bound follows from the pipeline. With LIMIT 1, the watchdog decides a WAIT or RUN job at most LIMIT + 33 cycles after admission, as ``watchdog_prove`` shows. A command reserved just before the decision then needs up to 3 cycles to be offered, up to 3 to be taken and up to 3 for its result, and each of its two writes ends within 3 cycles of the previous response. The completion waits at most for one record already in the output register and is then taken within 3 cycles. This adds up to about 59 cycles, and the ``progress`` task checks BOUND 64. The estimate has not been confirmed by a finished proof, and a granted per-codeword pass adds its detection and report to the bound.

Simulation
----------

The wrapper's properties and assumptions are concurrent assertions, so they also run in Verilator. ``formal/tb_scheduler_fv.sv`` drives the wrapper with random inputs that keep to its assumptions, for 4,000 cycles and 200 frames instead of four, with two jobs, LIMIT 48, waits of 4 and BOUND 100, and with the scheduler's own assertions on. A violated assumption fails the run like a violated property. ``formal/run.sh`` runs seeds 1 to 50 and fails unless the seeds together grant at least one extra pass.

The run passed seeds 1 to 100. Seeds 1 to 50 granted 196 extra passes and 424 retries together, and the nothing-lost check was met in 34 of them. Seed 1 completes 285 jobs, among them 49 with STATUS_OK, 12 with STATUS_DECODE_FAIL, 6 with STATUS_QUOTA, 15 by the watchdog, 36 by abort, 35 with an input error, 60 LATE and 56 INVALID, and it grants 9 extra passes and 17 retries. With the exclusive-codeword assertion added, seeds 1 to 50 pass again with the same 196 extra passes, and a copy of the scheduler whose index ring never advances fails that assertion in seeds 1, 2 and 3.

``formal/tb_progress_fv.sv`` drives the four progress wrappers together for 20,000 cycles with random inputs that change slowly, so that a user or job stays eligible long enough to approach its bound. Their environments are built into the wrappers from free inputs, so every random input keeps to them. A seed fails unless every wrapper met its condition at least once. The round robin's commit input is driven at random, so that many decisions are dropped before their commit. Seeds 1 to 20 passed in the ``formal/run.sh ci`` run below, and each granted and committed the tracked user 161 to 231 times, after at most 17 lost committed decisions, far inside the bound for its weight at the time. The other figures in this paragraph come from seeds 1 to 50 of a ``make formal`` before the commit step. The preferred job was reserved after at most 10 cycles, a job stayed open for at most 40 cycles with LIMIT 8, and the tracked completion was loaded after at most 4 cycles, which are the three bounds exactly.

``formal/tb_unique_fv.sv`` drives the completion and pass-queue harnesses together for 20,000 cycles with random inputs. Slots and records are drawn from a few values, so that the tracked slot is admitted, started, finished, completed and released many times, and the queue is held full often. A seed fails unless the tracked slot's completion was taken, the slot was admitted again, a tracked queue entry was taken and the queue and dispatcher held five entries at once. Seed 1 takes 198 completions of the tracked slot and 409 tracked queue entries, with five entries held in 5,519 cycles.

``formal/bnc_codeword_owner_sva.sv`` holds the ownership properties as concurrent assertions, in a module that the file binds into every ``bnc_scheduler`` of a build that lists it. It keeps the held and owner state of every index (512 in the product) and walks only the ranges that a cycle admits, frees or holds. Besides the five properties of the harness it checks that every command on ``o_decode`` and every pass on ``o_pass`` names a held index owned by the command's job. The scheduler wrapper's random run lists it (``formal/run.sh``), and its 10 seeds of the ``formal/run.sh ci`` run below passed with it. The same run with the wrapper's CODEWORDS set to 512 passed seeds 1 to 10 on a copy of the testbench. A copy of ``bnc_scheduler`` whose ring advances one index short per admission fails it in seeds 1 to 5. ``dv/unit/scheduler`` lists the file and passes with it (``make unit-scheduler``). An earlier version of the file stopped that test at its first admission on a fault in the file itself (the table size compared at the 9-bit width of a count, where 512 reads as 0). The top-level testbench does not list it.

The same properties are also written per job slot as concurrent assertions at the end of ``bnc_scheduler``, so that ``dv/unit/scheduler`` checks them against its own traffic. They are left out of synthesis.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Assertion
   * - completion uniqueness
     - a slot's completion is formed only after the slot was admitted and at most once per admission
   * - progress
     - a valid job is out of WAIT and RUN once the watchdog limit plus 40 cycles have passed since its admission or since the last change of ``i_watchdog_limit``, whichever is later
   * - live decode
     - while ``o_decode_valid`` is asserted, the command's slot is valid, not stopped and has a dispatched codeword without its result
   * - own codeword
     - as in the wrapper
   * - exclusive pass, pass order
     - ``bnc_cw_table`` asserts that a grant finds its codeword without a pass in flight and waiting for that kind of pass, and ``bnc_pass_control`` that a grant takes a waiting codeword of a job whose passes still fit before the slot reuse
   * - own pass, decode once, nothing lost
     - ``dv/unit/scheduler`` checks every grant against its own model of the codewords and quota pages, every decode command against the reports that wait for one, and every completion's pass counts

What the reduction leaves out
-----------------------------

The proofs and the random run do not cover the following.

* The scheduler wrapper uses only slots 0 and 1 and users 0 and 1. The completion order over 32 slots, the earliest-deadline choice among 32 candidates and the round robin over 16 users are proved only on their own units, by the progress proofs. The codeword table has four entries, so running out of codeword indices is reached, but the 512-entry table itself is covered only by simulation.
* Every admissible job names the next frame, so no orphaned record is made. Symbol events with overflow and dropped frames are not produced, and each frame has one data symbol, so a release that becomes due for slot reuse is not produced.
* The descriptor fields other than tag, user, frame, codeword count, PASS_WEIGHT, MAX_PASSES, ``late`` and ``reason`` are constant, and tags have two bits. Every codeword takes one page, so QUOTA values up to 3 cover room with and without the sweep's reserve but not unequal codeword sizes.
* Reset is applied only in the first cycle, so a reset in mid-traffic is not covered.
* The decoders hold one command at a time, the detector one pass, no HARQ reads are reported, a publish report never arrives before its result, and a write response never arrives before the result that announces it, so the signed write count never goes below zero.
* Registers without a reset start at zero.
* The watchdog limit is fixed.
* A proof bounded to depth N says nothing about traces longer than N cycles. The scheduler-wide tasks and ``owner_bmc`` are bounded, and the other tasks of ``formal/run.sh ci`` are unbounded.
* The uniqueness proof reduces the counters that decide when a job finishes or drains to one free bit per slot, and the pass-queue proof takes the dispatcher with its first-pass candidates free. Neither covers a second tracked slot or entry at the same time, which the single tracked one stands for because its choice is free.
* Exclusive ownership of codeword indices is proved with four indices, unbounded, and needs no assumption on frame starts. It is checked from the cycle in which the scheduler leaves its own reset. That decode commands and passes use only their own held indices is proved only together with the wrapper's bounded own-codeword property, and is otherwise simulated.
* The progress proofs take one unit each, with its neighbours replaced by free inputs and the rules stated above. The bounds that join them (DRAIN to DONE, the wait behind lower DONE slots, frame record release) are argued, not proved, and no bound in cycles is proved for an extra pass or for a whole job.
* The dispatch proof keeps deadlines within 8 cycles of one another and cuts the parameter RAM's read data and the two offset multipliers into free values, because they only form the command's addresses.
