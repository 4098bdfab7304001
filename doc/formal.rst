Formal proofs
=============

The scheduler (``bnc_scheduler`` with ``bnc_frame_table``, ``bnc_dispatch``, ``bnc_edf_select``, ``bnc_job_table``, ``bnc_job_account``, ``bnc_pass_control``, ``bnc_cw_table``, ``bnc_pass_select`` and ``bnc_drr``) is checked with SymbiYosys on the wrapper ``formal/bnc_scheduler_fv.sv``. The wrapper drives the scheduler's ports from a small environment model, tracks one job by its tag and states the properties on the scheduler's ports. The codeword table size is the scheduler's parameter CODEWORDS, 512 in the product, and the proofs run the same RTL with CODEWORDS = 4, where codeword indices wrap at 4. Every other size comes from ``bnc_pkg`` (32 job slots, 16 frame records, 16 users), and the state space is cut down by constraining the inputs.

The RTL is read with ``read_slang --ignore-assertions -G CODEWORDS=4``, because Yosys takes only a clocked assertion of one expression and the units' own assertions use implication. The wrapper is then read on its own, with its assertions, and its instance of the scheduler refers to the module already read. Its CODEWORDS parameter must therefore equal the value in the first read, and the override warning of that second read is switched off. Registers without a reset start at zero in the proofs (``setundef -zero -init``).

Environment
-----------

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
     - frames start in identifier order, at most MAX_FRAMES (4) of them, each with one data symbol at 512 points. A frame can be cut once, to zero or one symbol. The next frame starts only after the channel report and the sweep of the previous one
   * - ``i_chan_frame``, ``i_sweep_done``
     - one channel report per started frame with ``lost`` free, then one sweep report per data symbol unless the estimate was lost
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
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement in the wrapper
   * - completion uniqueness
     - a completion with the tracked tag is taken from ``o_compl`` only after the tracked job was admitted, and at most once
   * - progress
     - the tracked job completes within BOUND cycles of its admission
   * - live decode
     - while ``o_decode_valid`` is asserted, the command's job slot is valid and not stopped
   * - own codeword
     - the command's codeword lies in its job's range (``cw - cw_base`` modulo CODEWORDS below ``num_cw``)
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
   * - ``bmc``
     - uniqueness, live decode, own codeword, own pass, exclusive pass, pass order, decode once, nothing lost
     - two jobs, LIMIT 8, waits 4
     - smtbmc yices
     - passed, bounded to depth 13 (382 s, 234 s of CPU)
   * - ``bmc_one``
     - as ``bmc``
     - one job, LIMIT 1, waits 4
     - abc bmc3
     - passed, bounded to depth 18 (326 s, 209 s of CPU)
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

``make formal`` (``formal/run.sh``) runs ``bmc``, ``bmc_one``, ``cover`` and ``cover_pass``, two at a time, each stopped at 600 seconds, and then the random run described below. It passed in 13 minutes of wall time and 17 minutes of CPU time on a host whose load average was between 14 and 40, with the times above. The other tasks are run by name (``formal/run.sh progress``) and have no result within 600 seconds.

The depth is the number of cycles from the reset cycle. The model keeps the full 32 job slots and 16 frame records, about 11,000 flip-flop bits, and the solver time per step grows quickly past step 11 with two live jobs, so depth 13 is the deepest that stays well inside the limit with two jobs and depth 18 with one. At depth 13 both jobs can be admitted, reported, dropped and retried, and the tracked job can complete as LATE, INVALID or with an input error, but a decode result, a normal completion (step 16) and an extra pass (step 22) lie beyond it. At depth 18 a single job can also complete after a decode (the cover point for STATUS_OK is reached at step 16), but an extra pass is still out of reach. Extra passes are therefore shown reachable by ``cover_pass`` and checked against the pass properties only by the random run and by ``dv/unit/scheduler``. A watchdog expiry lies beyond both passing depths, so its meeting with an abort or a normal finish is also covered only by the random run and ``dv/unit/scheduler``.

The progress bound follows from the pipeline. With LIMIT 1, the watchdog decides a WAIT or RUN job at most LIMIT + 33 cycles after admission. A command reserved just before the decision then needs up to 3 cycles to be offered, up to 3 to be taken and up to 3 for its result, and each of its two writes ends within 3 cycles of the previous response. The completion waits at most for one record already in the output register and is then taken within 3 cycles. This adds up to about 59 cycles, and the ``progress`` task checks BOUND 64. The estimate has not been confirmed by a finished proof, and a granted per-codeword pass adds its detection and report to the bound.

Simulation
----------

The wrapper's properties and assumptions are concurrent assertions, so they also run in Verilator. ``formal/tb_scheduler_fv.sv`` drives the wrapper with random inputs that keep to its assumptions, for 4,000 cycles and 200 frames instead of four, with two jobs, LIMIT 48, waits of 4 and BOUND 100, and with the scheduler's own assertions on. A violated assumption fails the run like a violated property. ``formal/run.sh`` runs seeds 1 to 50 and fails unless the seeds together grant at least one extra pass.

The run passed seeds 1 to 100. Seeds 1 to 50 granted 196 extra passes and 424 retries together, and the nothing-lost check was met in 34 of them. Seed 1 completes 285 jobs, among them 49 with STATUS_OK, 12 with STATUS_DECODE_FAIL, 6 with STATUS_QUOTA, 15 by the watchdog, 36 by abort, 35 with an input error, 60 LATE and 56 INVALID, and it grants 9 extra passes and 17 retries.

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

* Only slots 0 and 1 and users 0 and 1 are used, so the completion order among many DONE jobs, the earliest-deadline choice among more than two candidates and a round robin over more than two users are not covered. The codeword table has four entries, so running out of codeword indices is reached, but the 512-entry table itself is covered only by simulation.
* Every admissible job names the next frame, so no orphaned record is made. Symbol events with overflow and dropped frames are not produced, and each frame has one data symbol, so a release that becomes due for slot reuse is not produced.
* The descriptor fields other than tag, user, frame, codeword count, PASS_WEIGHT, MAX_PASSES, ``late`` and ``reason`` are constant, and tags have two bits. Every codeword takes one page, so QUOTA values up to 3 cover room with and without the sweep's reserve but not unequal codeword sizes.
* Reset is applied only in the first cycle, so a reset in mid-traffic is not covered.
* The decoders hold one command at a time, the detector one pass, no HARQ reads are reported, a publish report never arrives before its result, and a write response never arrives before the result that announces it, so the signed write count never goes below zero.
* Registers without a reset start at zero.
* The watchdog limit is fixed.
* A proof bounded to depth N says nothing about traces longer than N cycles. No property is proved unbounded.
