Control units
=============

The control path is made of three units. The host unit (``bnc_host``) holds the registers, binds and validates job descriptors and keeps the completion ring. The scheduler (``bnc_scheduler``) admits validated jobs into the job table, allocates codeword indices, tracks frames, issues first-pass decodes in earliest-deadline order, accounts for every write and forms exactly one completion per job. The DMA (``bnc_dma``) is the AXI4 master for the decoders' output writes and for HARQ reads and write-backs. What software and the memory system see is specified in the interface section (doc/interface.rst). This section describes how the units work inside and what they expect from the units around them.

Host unit
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``bnc_host``
     - AXI4-Lite slave, address decode, control registers, read multiplexer, error and interrupt status, completion ring
   * - ``bnc_host_frame``
     - pending and armed frame configuration, commit checks, frame start tracking, frame drop and overflow counters
   * - ``bnc_job_check``
     - job queue, frame binding, validation pipeline, hand-over to the scheduler
   * - ``bnc_code_shadow``
     - code table headers for validation, circulant list tracking, mark-valid and invalidate commands, forwarding of code table writes
   * - ``bnc_user_table``
     - per-user enable, quota, window and budget, cumulative error counters

A register write is taken from the bus in one cycle, decoded from registered address and data in the next and answered in the cycle after that. Every side effect (commit, push, pop, abort, code command) therefore happens in one known cycle, and the next write cannot take effect until two cycles later. A read is answered from a registered address through one multiplexer stage.

The job queue is a ``bnc_fifo`` of 16 descriptors held in RAM, and the descriptor at its head moves into ``bnc_job_check``, which counts it in JOB_LEVEL. The head then passes through four states.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Action
   * - IDLE
     - takes the next descriptor from the queue
   * - BIND
     - admits to validation when the armed configuration carries the job's FRAME_ID, waits while the job's frame is newer than the last frame started, otherwise offers the job as LATE
   * - RUN
     - 36 cycles of validation, restarted in BIND if the armed configuration changes
   * - OFFER
     - presents ``o_job`` until the scheduler takes it, and returns to BIND if the armed configuration changes before an admissible job is taken

Validation is a free-running pipeline over the descriptor and the armed configuration, five register stages deep, beside a scan of the 32 job table entries at one per cycle for OVERLAP and DUPLICATE. The stages hold the range lengths and field checks, the sums and products (C x E, C x nnz, budget x D), the capacity and buffer sizes, the buffer ends (41-bit sums) and the window and HARQ comparisons. The decision is taken in RUN step 35, after the scan's last entry has been compared. From the cycle the descriptor reaches BIND with its frame armed to the offer is 38 cycles, and the interface section rounds this to 40.

The scan reads the scheduler's job table directly. A job handed over in OFFER is written into the table at the end of that cycle, and the next descriptor cannot start its scan until two cycles later, so every scan sees every earlier admission.

``o_job`` carries two fields beyond the descriptor. ``out_beats`` is ceil(K_info / 128) and ``harq_beats`` is ceil(Ncb / 16), the 16-byte beats of one codeword's output and HARQ buffers, because the scheduler has no view of the code table. Both are zero unless the job is admissible.

The code shadow keeps header words 0 to 3 of each entry and, for the circulant list, the count of writes since word 0, an in-order flag, the last row and column, and the largest row, column and shift. A mark-valid command is latched in the cycle it takes effect, its entry's state is captured a cycle later and the result is written in the third cycle, before the next bus write can take effect. An entry counts as in use when the job table holds an uncompleted job that names it, or the job in RUN or OFFER names it and the entry is valid.

The completion ring is a ``bnc_fifo`` of 32 records of 218 bits in RAM. Its first-word fall-through head feeds COMPL_ENTRY0 to COMPL_ENTRY7, and a pop takes effect before the answer to the COMPL_POP write, so the next read sees the next record.

Scheduler
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``bnc_scheduler``
     - admission, job table, per-job accounting, watchdog, abort, stop notices, completions
   * - ``bnc_frame_table``
     - 16 frame records in start order, deadlines, input errors, release
   * - ``bnc_dispatch``
     - first-pass decode commands, with the job parameter RAM and the dropped-codeword map
   * - ``bnc_edf_select``
     - earliest-deadline choice among 32 jobs in three register stages

Job table
~~~~~~~~~

A job slot is taken at admission and given back when the job's frame record is released, so ``o_jobs`` shows a job from its admission until its frame no longer needs it. ``o_jobs[j].stopped`` is set when the job's completion has been formed. The fields that only a decode command needs (RV, NEW_DATA, E, the three buffer addresses and the two beat counts) are kept in a 32-entry RAM and read when a codeword is dispatched. Every other field is in registers.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Phase
     - Meaning
   * - WAIT
     - admitted, frame not started
   * - RUN
     - frame started, codewords being reported, decoded and written
   * - DRAIN
     - outcome decided by abort, watchdog or input error, waiting for passes in flight and writes announced
   * - DONE
     - outcome decided, completion waiting for the output register
   * - STOPPED
     - completion formed, slot held until the frame is released

A RUN job is finished when every codeword is final (decoded or reported as dropped), every dispatched pass has its result and every write its result announced has ended. A DRAIN job moves on when its passes and writes have ended. Writes are counted up when a result announces them (one decoded-data write unless the result is marked dropped, and one HARQ write when ``harq_written`` is set) and down when ``i_dma_done`` reports them. The count is signed, because a write can end before its result is taken.

Admission needs a free slot, as many free codeword indices as the job has codewords and a frame record. It is refused in the cycle of an EVENT_FRAME_START event, so that a record is never created and started in one cycle. ``o_job_ready`` depends on the offered job: a LATE or INVALID job needs only the one-entry register that holds an immediate completion.

Codeword indices are allocated as a ring, each job taking the next C indices modulo 512. They are freed when the job's frame record is released. Records are released in order and jobs are admitted in frame order, so the freed indices are always the oldest ones and a count of free indices is enough.

Frame records
~~~~~~~~~~~~~

A record is created by the first admission for a frame, or by a frame start that finds none. At a frame start every unstarted record of another FRAME_ID becomes an orphan, and its jobs complete with INPUT_ERROR. The deadline of a started record is computed a cycle after the start and copied into each of its jobs. Symbol, end and cut events, channel reports and sweep reports find their record by FRAME_ID among the started records, because the events of one frame can arrive after the next frame has started. An overflow in any symbol marks the frame's jobs with an input error, and a cut ends them.

The oldest record is released when none of its jobs is waiting for its completion to be formed, and either it is an orphan, its channel estimate was lost, or its estimate was stored and every data symbol has been swept (the count from the cut event for a cut frame). ``o_weight_release`` pulses when a record whose estimate was stored is released.

Dispatch
~~~~~~~~

A job is a candidate while it is in RUN, has its deadline and has reported codewords not yet dispatched. ``bnc_edf_select`` compares all pairs of each group of four in parallel, so one 32-bit subtraction lies between registers, and ties go to the lower slot. Its choice is three cycles old, so ``bnc_dispatch`` checks the job again. Codewords are dispatched in index order within a job. A codeword reported as dropped is passed over in one cycle. Otherwise the job's parameters are read, the codeword's offsets (number times beats times 16) are formed in the next cycle and its addresses in the one after, and the command is held on ``o_decode`` until it is taken. The engine with fewer commands outstanding is chosen, alternating on a tie.

Outcomes
~~~~~~~~

The watchdog compares one slot per cycle over three stages, so an expiry is seen at most 40 cycles after the limit. An abort is compared with all 32 tags at once and ends every undecided job with that tag. ``o_abort_miss`` pulses one cycle after an abort that matched none. A job ended by abort, watchdog, cut or lost frame is announced once on ``o_abort_job``, one job per cycle. Orphaned jobs are not announced, because nothing of theirs has started.

Completions come from jobs in DONE, lowest slot first, and then from the immediate-completion register. The record is formed from the job's counters in the cycle it is loaded into the output register, and the job is STOPPED from then on.

Not yet built
~~~~~~~~~~~~~

Passes beyond the first (deficit round robin, ``o_pass``) are not built, so ``o_pass_valid`` is held low and every codeword is final after its first result. ``o_cw_soft`` reads SOFT_NONE for every index until the remapper's publish protocol is connected. A codeword whose LLRs were dropped for quota is final without a decode, and its retry is part of the extra-pass work. The forced release of a frame whose data slots are about to be reused is not built, and ``i_users``, ``i_weight_progress`` and ``i_publish`` are not used yet.

Rules for the neighbouring units
--------------------------------

The scheduler relies on the following rules. Each is checked by an assertion where it can be.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Rule
   * - ``i_armed_take``
     - asserted once per frame start with a configuration armed, followed within a few cycles by the EVENT_FRAME_START event whose ``cfg`` is the configuration taken, before any other event of that frame
   * - ``i_event``
     - every event carries its frame's ``cfg``, so that events of a frame that arrive after the next frame started still find it. EVENT_PILOT_DONE and EVENT_SYMBOL_DONE carry in ``overflow_count`` the samples dropped in that symbol, and the host and scheduler add them up. EVENT_FRAME_CUT carries in ``symbol`` the number of data symbols the frame will still be swept for
   * - ``i_chan_frame``
     - one single-cycle report per started frame, in start order, with ``lost`` set when the frame found no channel-ring room
   * - ``i_sweep_done``
     - one report per data symbol of every frame whose estimate was stored, jobs or none
   * - ``i_cw_ready``
     - one report per codeword of a started job, in index order within the job, ``dropped`` when its LLRs were dropped and ``partial`` when some were lost, and none after the job's stop notice
   * - ``o_decode``
     - per-codeword buffer addresses, ``pass`` 0 for the first pass, ``publish`` 0 (no extrinsic output while the remapper is not built), ``harq_combine`` set when NEW_DATA is 0
   * - ``i_result``
     - exactly one result per decode command, after every HARQ read of that pass has ended. A result marked ``dropped`` issued no write
   * - ``i_dma_done``
     - ``client`` gives the write stream (0 and 1 for decoded data, 2 for HARQ) so that the scheduler can tell the two kinds of write apart

DMA
---

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``bnc_dma``
     - the two engines below, the completion arbiter, fixed burst attributes
   * - ``bnc_dma_write``
     - three write streams, window check, burst split, AW arbitration, W ordering, response matching, HARQ hazard ranges
   * - ``bnc_dma_read``
     - the read stream, window check, hazard wait, burst split, error beats for refused requests

Each write stream has a front end that takes one request, forms its end address, checks it against the user's window in the next cycle and then either issues bursts or discards the request's data beats. A stream's data arrives in request order, so a refused request drains its beats only after the stream's earlier bursts have taken theirs. Bursts of the three streams are granted round robin into one AW register. Each grant reserves a place in a four-entry W order queue and records the burst in the stream's own eight-entry record queue, and the stream and length enter the W order queue when the AW transfer takes place, so no W beat is offered before its address has been accepted. W beats leave through a skid buffer, and B responses arrive through another, so no AXI ready depends on an AXI valid. A response pops the head record of the stream its ID names, and the last burst of a request reports on ``o_done``. A refused request leaves a record that reports without a response, in its place in the stream's order.

The read stream works the same way. A refused read, or one whose bursts return errors, still delivers its full number of beats to rate recovery, with ``error`` set on each affected beat and data zero for a refused one. Rate recovery must consume them.

HARQ write requests are kept in a four-entry table from acceptance until their completion is reported. A read waits after its window check until no entry overlaps it, and the HARQ write stream stops taking requests while the table is full. Completions from the four sources are granted round robin into the ``o_done`` register, one per cycle. A source that is not granted holds its response, and the B or R channel waits behind it.

Verification
------------

Each unit has its own testbench with an independent model of the rules above and in the interface section.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Testbench
     - Checks
   * - ``dv/unit/host``
     - reset value and access type of every register and 15 unmapped addresses, an access in the first cycle after reset, every commit rule, arming, replacement, refusal and frame start, every validation reason with descending, touching and self-overlapping ranges (DR-6), budget at and one past its limit, LATE and waiting jobs, 300 random descriptors against a reference, queue overflow, code table commands and forwarding, completion ring push, pop, empty, full and hold-back, per-user counters, interrupts, abort forwarding and miss, reset in mid-traffic
   * - ``dv/unit/scheduler``
     - immediate completions, every completion field against a model of rate recovery, decoders and DMA with random errors and delays, earliest-deadline order (a short frame started after a long one goes first), completion only after every announced write has ended, watchdog timing, abort against normal completion, orphaned, lost and cut frames, waiting for codeword indices, release order after the sweep, reset in mid-traffic
   * - ``dv/unit/dma``
     - data and order against ``bnc_axi_mem`` with random latency, backpressure and SLVERR ranges, splits at 16 beats and 4 KB against a reference split, window refusals never issued and never written, error reporting on both directions, HARQ read held behind an overlapping write-back, 400 random requests on every stream, reset in mid-traffic with traffic from the first cycle after it

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Testbench
     - Seeds run
     - Result
   * - host
     - 1 to 4 and 9
     - passed, 851 register and job checks per seed
   * - scheduler
     - 1 to 16
     - passed, 135 to 165 completions and 1,830 to 2,170 decodes checked for order per seed
   * - dma
     - 1 to 6
     - passed, 520 to 540 completions and 11,800 to 12,600 checked beats per seed
