Formal proofs
=============

The scheduler (``bnc_scheduler`` with ``bnc_frame_table``, ``bnc_dispatch``, ``bnc_edf_select``, ``bnc_pass_control``, ``bnc_cw_table``, ``bnc_pass_select`` and ``bnc_drr``) is checked with SymbiYosys on the wrapper ``formal/bnc_scheduler_fv.sv``. The wrapper drives the scheduler's ports from a small environment model, tracks one job by its tag and states the properties on the scheduler's ports. The scheduler's sizes come from ``bnc_pkg`` and are not parameters, so the proofs run at full size (32 job slots, 512 codeword indices, 16 frame records) and the state space is cut down by constraining the inputs instead.

The RTL is read with ``read_slang --ignore-assertions``, because Yosys takes only a clocked assertion of one expression and the units' own assertions use implication. The wrapper is then read on its own, with its assertions. Registers without a reset start at zero in the proofs (``setundef -zero -init``).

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
   * - ``i_job``
     - free ``valid``, ``late``, ``reason``, ``num_cw`` and tag, with tags narrowed to TAG_W (2) bits. An admissible job names the next frame to start and has one or two codewords, and it is offered only while fewer than MAX_JOBS (2) slots are valid, so only slots 0 and 1 are used. Every other descriptor field is zero
   * - ``i_abort_valid``, ``i_abort_tag``
     - free, tag narrowed to TAG_W bits
   * - ``i_event``
     - frames start in identifier order, at most MAX_FRAMES (4) of them, each with one data symbol at 512 points. A frame can be cut once, to zero or one symbol. The next frame starts only after the channel report and the sweep of the previous one
   * - ``i_chan_frame``, ``i_sweep_done``
     - one channel report per started frame with ``lost`` free, then one sweep report per data symbol unless the estimate was lost
   * - ``i_cw_ready``
     - for a started job in slot 0 or 1, codewords in index order with ``dropped`` and ``partial`` free, none after the job's stop notice on ``o_abort_job``
   * - ``i_decode_ready``
     - one command outstanding at a time, and a command waiting at an idle decoder is taken within DECODE_WAIT (4) cycles
   * - ``i_result``
     - one result per command, on the command's engine, within RESULT_WAIT (4) cycles, with ``crc_ok``, ``dropped`` and ``harq_written`` free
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
     - the command's codeword lies in its job's range (``cw - cw_base < num_cw``)

Cover points show that the tracked job can complete with STATUS_OK, STATUS_WATCHDOG or STATUS_ABORT after a decode, with STATUS_INPUT_ERROR and with STATUS_LATE.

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
     - uniqueness, live decode, own codeword
     - two jobs, LIMIT 8, waits 4
     - abc bmc3
     - passed, bounded to depth 18 (4 minutes)
   * - ``bmc_one``
     - uniqueness, live decode, own codeword
     - one job, LIMIT 1, waits 4
     - abc bmc3
     - passed, bounded to depth 28 (4 minutes)
   * - ``cover``
     - cover points except the watchdog
     - two jobs, LIMIT 8, waits 4
     - smtbmc yices
     - all four reached (OK and abort at step 16, input error at step 7, LATE at step 4), 3 minutes
   * - ``cover_one``
     - watchdog cover point
     - one job, LIMIT 1, waits 4
     - smtbmc yices
     - all five reached, the watchdog at step 39, but in 10 minutes, over the five-minute limit
   * - ``progress``
     - progress with BOUND 64
     - one job, LIMIT 1, waits 2
     - abc bmc3
     - not proved. Steps 0 to 66 passed in seconds, because the tracked job cannot be 64 cycles old before step 66, and step 67 had not finished after 9 minutes
   * - ``pdr``
     - uniqueness, live decode, own codeword
     - two jobs, LIMIT 8, waits 4
     - abc pdr
     - not proved, no result after 16 minutes

The results above were obtained before the codeword table and the pass choice joined the scheduler. With them, on a loaded host, ``bmc`` was stopped at the 600-second task limit while Yosys was still building the model, and ``bmc_one`` had passed steps 0 to 18 when it was stopped at the same limit, short of its depth of 28. ``cover`` reached three of its four cover points (at steps 4, 8 and 16) before the same limit stopped it. None of the three tasks passes now. The random run passed seeds 1 to 50 with the new modules.

``formal/run.sh`` runs the ``bmc``, ``bmc_one`` and ``cover`` tasks and then the random run described below, in about 12 minutes. The other tasks take longer than five minutes and are run by name (``formal/run.sh progress``).

The depth is the number of cycles from the reset cycle. The solver time per step grows quickly past step 14, because two live jobs, the tracked tag and the free result and response fields multiply the cases, so depth 18 is the deepest that stays under five minutes with two jobs and depth 28 with one. At depth 18 the tracked job can be admitted, decoded, written and completed once (the cover point for STATUS_OK is reached at step 16), but a watchdog expiry is out of reach. The scan reaches slot 0 or 1 only every 32 cycles and the first scan after reset passes before the job is admitted, so an expiry takes at least about 36 cycles. Every order of abort, cut and normal finish within the depth is checked, including their meeting in one cycle, but no cover point shows that meeting. A watchdog expiry lies beyond both passing depths, so its meeting with an abort or a normal finish is covered only by the random run and by ``dv/unit/scheduler``.

The progress bound follows from the pipeline. With LIMIT 1, the watchdog decides a WAIT or RUN job at most LIMIT + 33 cycles after admission. A command reserved just before the decision then needs up to 3 cycles to be offered, up to 3 to be taken and up to 3 for its result, and each of its two writes ends within 3 cycles of the previous response. The completion waits at most for one record already in the output register and is then taken within 3 cycles. This adds up to about 59 cycles, and the ``progress`` task checks BOUND 64. The estimate has not been confirmed by a finished proof.

Simulation
----------

The wrapper's properties and assumptions are concurrent assertions, so they also run in Verilator. ``formal/tb_scheduler_fv.sv`` drives the wrapper with random inputs that keep to its assumptions, for 4,000 cycles and 200 frames instead of four, with two jobs, LIMIT 8, waits of 4 and BOUND 100, and with the scheduler's own assertions on. A violated assumption fails the run like a violated property. ``formal/run.sh`` runs seeds 1 to 50. Seeds 1 to 100 pass. Seed 1 completes 313 jobs, among them 13 with STATUS_OK, 121 by the watchdog, 21 by abort, 35 with an input error, 48 LATE and 60 INVALID. Most admitted jobs end by the watchdog because LIMIT is small.

The same properties are also written per job slot as concurrent assertions at the end of ``bnc_scheduler``, so that ``dv/unit/scheduler`` checks them against its own traffic. They are left out of synthesis. Seeds 1 to 4 of ``dv/unit/scheduler`` pass with them.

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

What the reduction leaves out
-----------------------------

The proofs and the random run do not cover the following.

* Only slots 0 and 1 are used, so the completion order among many DONE jobs, the earliest-deadline choice among more than two candidates and running out of codeword indices are not covered.
* Every admissible job names the next frame, so no orphaned record is made. Symbol events with overflow and dropped frames are not produced, and each frame has one data symbol.
* The descriptor fields other than tag, frame, codeword count, ``late`` and ``reason`` are zero, and tags have two bits. PASS_WEIGHT and MAX_PASSES are therefore zero and every user's quota is zero, so no extra pass or retry is granted. The detector's pass ports, the publish reports and ``extrinsic_sent`` are held at zero. The codeword table and the pass choice are in the proofs but stay idle, and passes beyond the first are covered only by ``dv/unit/scheduler``.
* Reset is applied only in the first cycle, so a reset in mid-traffic is not covered.
* The decoders hold one command at a time, no HARQ reads are reported, and a write response never arrives before the result that announces it, so the signed write count never goes below zero.
* Registers without a reset start at zero.
* The watchdog limit is fixed.
* A proof bounded to depth N says nothing about traces longer than N cycles. No property is proved unbounded.
