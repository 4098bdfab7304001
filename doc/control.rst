Control units
=============

The control path is made of three units. The host unit (``bnc_host``) holds the registers, binds and validates job descriptors and keeps the completion ring. The scheduler (``bnc_scheduler``) admits validated jobs into the job table, allocates codeword indices, tracks frames and their release, issues first-pass decodes in earliest-deadline order, grants further passes by deficit round robin, keeps the published state of every codeword, accounts for every write and forms exactly one completion per job. The DMA (``bnc_dma``) is the AXI4 master for the decoders' output writes and for HARQ reads and write-backs. What software and the memory system see is specified in the interface section (doc/interface.rst). This section describes how the units work inside and what they expect from the units around them.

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
     - pending and armed frame configuration, commit checks, frame start tracking, frame drop, refusal and overflow counters, refused marks per FRAME_ID, noise status from the channel estimator's frame reports
   * - ``bnc_job_check``
     - job queue, frame binding, validation pipeline, hand-over to the scheduler
   * - ``bnc_code_shadow``
     - code table headers for validation, circulant list tracking, mark-valid and invalidate commands, forwarding of code table writes
   * - ``bnc_user_table``
     - per-user enable, quota, window and budget, cumulative error and slot-drop counters
   * - ``bnc_reset_copy``
     - copy of ``i_rst_n`` for the next state of the handshake registers, also used by the DMA

A register write is taken from the bus in one cycle, decoded from registered address and data in the next and answered in the cycle after that. Every side effect (commit, push, pop, abort, code command) therefore happens in one known cycle, and the next write cannot take effect until two cycles later. A read is answered from a registered address through one multiplexer stage.

The ingress registers its take of the armed configuration, which therefore reaches ``bnc_host_frame`` in the cycle after the frame start, and the armed configuration is cleared at the end of that cycle. A take that arrives in the cycle after an accepted commit is ignored. The ingress read the armed registers before the commit had changed them, so the take belongs to the replaced configuration, and the committed one stays armed for the next frame as the interface section requires for a commit in the cycle of a frame start. A commit accepted in the cycle in which the take arrives is kept armed as well, because that frame also read the configuration armed before it.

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

Validation is a free-running pipeline over the descriptor and the armed configuration, five register stages deep, beside a scan of the 32 job table entries at one per cycle for OVERLAP and DUPLICATE. The stages hold the range lengths and field checks, the sums and products (C x E, C x nnz, budget x D), the capacity and buffer sizes, the buffer ends (41-bit sums) and the window and HARQ comparisons. The decision is taken in RUN step 35, after the scan's last entry has been compared. From the cycle the descriptor reaches BIND with its frame armed to the offer is 38 cycles, the scheduler takes the offer one cycle later at the earliest, and the interface section rounds this to 40.

The scan reads the scheduler's job table directly. A job handed over in OFFER is written into the table at the end of that cycle, and the next descriptor cannot start its scan until two cycles later, so every scan sees every earlier admission.

``o_job`` carries two fields beyond the descriptor. ``out_beats`` is ceil(K_info / 128) and ``harq_beats`` is ceil(Ncb / 16), the 16-byte beats of one codeword's output and HARQ buffers, because the scheduler has no view of the code table. Both are zero unless the job is admissible.

The code shadow keeps header words 0 to 3 of each entry and, for the circulant list, the count of writes since word 0, an in-order flag, the last row and column, and the largest row, column and shift. A mark-valid command is latched in the cycle it takes effect, its entry's state is captured a cycle later and the result is written in the third cycle, before the next bus write can take effect. An entry counts as in use when the job table holds an uncompleted job that names it, or the job in RUN or OFFER names it and the entry is valid.

The completion ring is a ``bnc_fifo`` of 32 records of 226 bits in RAM. Its first-word fall-through head feeds COMPL_ENTRY0 to COMPL_ENTRY7, and a pop takes effect before the answer to the COMPL_POP write, so the next read sees the next record.

The host registers ``i_rst_n`` once, so it enters and leaves reset one cycle after ``i_rst_n`` falls and rises. Its handshakes towards the other units (``o_armed_valid``, ``o_job_valid``, ``o_abort_valid`` and ``o_compl_ready``) take ``i_rst_n`` into the next state of their registers, which holds them low in the cycles of the unit's reset with no gate after the register. The AXI4-Lite handshakes and the interrupts are also held low by ``i_rst_n`` itself, so they are low from the first cycle in which it is low. These registers and the two reset stages take ``i_rst_n`` through ``bnc_reset_copy``, which synthesis keeps as a level of hierarchy. The mapper then cannot load the reset input with their logic, which would otherwise put a buffer in front of the gates of the bus outputs.

Scheduler
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``bnc_scheduler``
     - admission, codeword index ring, decode result arbitration, abort matching
   * - ``bnc_job_table``
     - job table, descriptor fields, watchdog, job outcome, stop notices
   * - ``bnc_job_account``
     - per-job counters, completion records, late and invalid completions
   * - ``bnc_frame_table``
     - 16 frame records in start order, deadlines, input errors, ring slots, weight-ring use, release
   * - ``bnc_dispatch``
     - decode commands, with the job parameter RAM, the dropped-codeword map and the queue of per-codeword passes
   * - ``bnc_edf_select``
     - earliest-deadline choice among 32 jobs in three register stages
   * - ``bnc_pass_control``
     - per-job pass counters, closing of jobs for further passes, page estimate and room per user, engine room
   * - ``bnc_cw_table``
     - state of every codeword index in registers, published version, pass in flight and its end
   * - ``bnc_pass_select``
     - choice of the next per-codeword pass, retries first, and the grant on ``o_pass``
   * - ``bnc_drr``
     - deficit round robin over the 16 users in closed form, three register stages

The scheduler registers ``i_rst_n`` once, so it enters and leaves reset one cycle after ``i_rst_n`` falls and rises. Its handshake outputs (``o_job_ready``, ``o_result_ready``, ``o_decode_valid``, ``o_pass_valid`` and ``o_compl_valid``) leave registers that also take ``i_rst_n`` into their next state, so they are low in every cycle of the unit's reset with no gate between the register and the port. ``o_result_ready`` is high from the first cycle after reset. The three valids are copies of the valids inside ``bnc_job_account``, ``bnc_dispatch`` and ``bnc_pass_select``, which the scheduler's own logic uses, and ``o_job_ready`` is the register that admission itself samples.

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

A RUN job is finished when every codeword is final, every decode command has its result, every granted pass has been reported done by the detector, every extrinsic stream has its publish report and every write its result announced has ended. A DRAIN job moves on when the same holds for its passes and writes and its waiting codewords have been closed, whatever its codewords' state. Writes are counted up when a result announces them (one decoded-data write unless the result is marked dropped, and one HARQ write when ``harq_written`` is set) and down when ``i_dma_done`` reports them. The count is signed, because a write can end before its result is taken.

Admission needs a free slot, as many free codeword indices as the job has codewords and a frame record, either the newest record when it is the unstarted record of the job's frame or a new one within the record limit of the interface section (Frames in flight). It is refused in the cycle of an EVENT_FRAME_START event, so that a record is never created and started in one cycle. A LATE or INVALID job needs only the one-entry register that holds an immediate completion.

``o_job_ready`` is a register. The scheduler judges the job offered in one cycle and raises ``o_job_ready`` in the next when the job can be admitted, so a job is admitted in the second cycle of its offer at the earliest and the ready is high for that one cycle. Between the two cycles only an admission, an immediate completion or a frame start can take room away, and each of them keeps the ready low. A job taken in the cycle of an EVENT_FRAME_START event waits in a holding register, with ``o_job_ready`` low, and is admitted in the first later cycle with room. The host withdraws an admissible offer in the cycle after the armed configuration is taken, which is before the event, so this does not happen in the block.

Codeword indices are allocated as a ring, each job taking the next C indices modulo 512. They are freed when the job's frame record is released. Records are released in order and jobs are admitted in frame order, so the freed indices are always the oldest ones and a count of free indices is enough.

Frame records
~~~~~~~~~~~~~

A record is created by the first admission for a frame, or by a frame start that finds none. Admission leaves one record for a frame start without jobs, so with 16 records in use every record has started or is an orphan, which an assertion checks. At a frame start every unstarted record of another FRAME_ID becomes an orphan, and its jobs complete with INPUT_ERROR. The deadline of a started record is computed a cycle after the start and copied into each of its jobs. Symbol, end and cut events, channel reports and sweep reports find their record by FRAME_ID among the started records, because the events of one frame can arrive after the next frame has started. The record of a frame whose estimate was lost can leave before the frame's cut and its last queued symbols have passed the FFT, and their events then find no record and change nothing. An overflow in any symbol marks the frame's jobs with an input error, and a cut ends them. A started record expects its D data symbols to be swept. After a cut it expects one fewer than the symbols the cut event counts, because that count includes the pilot. A frame cut before its pilot was queued will get no channel report, so its record is marked as lost at the cut and is finished at once.

Weights are given up in record order, one record per cycle, by the oldest record that still holds them. It gives them up when it is an orphan, its channel estimate was lost, or its estimate was stored and every expected data symbol has been swept, and no job of it has a granted pass without its ``i_pass_done`` (``i_detecting``). Its release must also be due, or no job of it may be in WAIT or RUN with a codeword that is not final (``i_reading``). ``o_weight_release`` pulses in the cycle after a record whose estimate was stored gives them up, which is the first cycle in which the record's release is due. It is registered because it drives the weight ring's pop and adder, and the ring frees the region one cycle later. A grant needs a waiting codeword of a running job whose release is not due in the grant cycle, and is counted in ``i_detecting`` from the next cycle, so none can meet or follow the cycle in which the weights are given up. Because a record short of weight room makes the oldest holder due, decodes that wait for write responses hold the weights only until another frame needs them. The oldest record is released when it has given up its weights and none of its jobs is waiting for its completion to be formed. Completions that are held back therefore hold records, job slots and codeword indices, but no weight-ring room.

``o_start_room`` is a register that is low in the cycle after one in which all 16 records were in use. The ingress refuses a frame start in a cycle in which it is low (interface section, Frames in flight), so an EVENT_FRAME_START never needs a record while 16 are in use. One that would need a record anyway creates none, starts no job and orphans none, so that the oldest record is never overwritten, and the assertions of ``bnc_frame_table`` and ``bnc_scheduler`` report it. EVENT_FRAME_REFUSED is ignored by the scheduler. No new record is created in the cycle after one in which ``o_start_room`` was low. The take of a frame refused in the cycle before reaches the host only in that cycle, and a job of that frame waiting in OFFER could otherwise be admitted once two releases had left 14 records in use.

A record's release becomes due, and stays due, when a later frame needs its data slot or its weight region. The record takes its first ring slot f from its first EVENT_SYMBOL_DONE (slot - symbol + 1), and the table keeps the slot that the next data symbol will take. The distance d = (f - next slot) mod 16 counts the slot writes still ahead of f, and release is due from d <= 1. Each record's distance is a register, loaded from the data symbol's event in the same cycle as the next slot, so the subtraction is not on the grant path. For the weight ring, the table adds K of every frame whose estimate was stored and subtracts it when the record gives up its weights. While the sum exceeds the ring's 3200 entries, the oldest record that still holds weights is due. ``o_jobs[j].release_due`` shows the flag of the job's record in the same cycle. It is a register per job, loaded from the next state of the job table and the records, because the records' flags also steer the weight release and would load the port. The same register closes the job for further passes, so the record lookup is not on the grant path.

Dispatch
~~~~~~~~

A job is a candidate while it is in RUN, has its deadline and has reported first-pass codewords not yet dispatched. ``bnc_edf_select`` compares all pairs of each group of four in parallel, so one 32-bit subtraction lies between registers, and ties go to the lower slot. Its choice is three cycles old, so ``bnc_dispatch`` checks the job again. Codewords are dispatched in index order within a job. A codeword reported as dropped is passed over in one cycle. Otherwise the job's parameters are read, the codeword's offsets (number times beats times 16) are formed in the next cycle and its addresses in the one after, and the command is held on ``o_decode`` until it is taken. The engine with fewer commands outstanding is chosen, alternating on a tie.

Results are taken one per cycle. When both engines have one, they alternate, and the result that waits is taken in the next cycle. ``o_result_ready`` of an engine is high while the engine's holding register is empty, so a result is accepted when it is offered and one that loses the arbitration is kept in that register, with the engine's ready low for the cycle in which it is taken.

A per-codeword pass (an extra pass or a retry) enters a four-entry queue when rate recovery reports it (``extra`` = 1, not dropped). The queue is served only in a cycle in which no job is a first-pass candidate, so a per-codeword decode never overtakes a first pass that is waiting. Its command carries the pass number and is built like a first-pass command. ``publish`` is set unless the job's release is due when the command is formed.

Passes beyond the first
~~~~~~~~~~~~~~~~~~~~~~~

Every codeword index has its own registers in ``bnc_cw_table``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - state, version
     - SOFT_NONE, SOFT_PUBLISHED or SOFT_ABORTED and the published version bit, driven on ``o_cw_soft``
   * - job, user
     - owner, written for the job's C indices at admission
   * - in flight
     - set by a first-pass report or a grant, cleared when the pass ends
   * - result seen, publish seen, flipped
     - progress of the pass in flight
   * - CRC
     - a result of the codeword passed its CRC
   * - pass
     - number of the pass in flight or last ended (0 for a first pass and a retry)
   * - waiting
     - the codeword waits for an extra pass (eligible)
   * - retry
     - the codeword's first-pass LLRs were dropped and it waits for a retry

Allocation sets the state to SOFT_NONE and keeps the version bit. A publish report with ``flipped`` = 1 sets SOFT_PUBLISHED and its version in one update, unless the codeword's job is stopping. A job is stopping from the cycle in which its outcome is decided by abort, watchdog or input error (the job table's ``o_stopping``, combinational in that cycle and registered as the end kind after it), and from the next cycle every codeword of the job is SOFT_ABORTED. A report in the decision cycle or later therefore counts as not flipped, for the codeword's state and for the end of its pass. The stop notice of the job (one job per cycle on ``o_abort_job``) comes at least two cycles after the decision and is meant for rate recovery and the decoders.

A pass is in flight from its grant, or from the first-pass report, until its result arrives with ``extrinsic_sent`` = 0, or until both its result and its publish report have arrived, in either order or together. At its end the codeword becomes waiting when its CRC has not passed, the pass was flipped, pass + 1 is below MAX_PASSES and its job is open for extra passes. Otherwise the codeword is final. A first-pass report with ``dropped`` set makes the codeword wait for a retry, and a retry whose LLRs are dropped again waits again. An extra pass whose LLRs are dropped ends the codeword with its previous outcome and counts in DROP_COUNT.

A job is closed for extra passes once it has started and any of these holds: it left RUN, its release is due, its user's weight is 0, its MAX_PASSES is 1 or less, its passes no longer fit before the slot reuse (below, registered, so this condition closes the job a cycle after the distance shrinks), its user is disabled or its quota is smaller than one codeword's pages. The same list without the weight and MAX_PASSES conditions closes it for retries. The weight and quota conditions are registered per job from the values that the job table, the weights and the pages will hold in the next cycle, and the quota condition from the user table of the cycle before, so a write to USER_CTRL closes a job one cycle after it reaches rate recovery. Closing is sticky. One closed job per cycle then has its waiting codewords made final, and its retrying codewords final with a quota drop, by clearing their flags and adding the job's counts of them to its final and drop counts.

``bnc_pass_select`` grants one pass at a time. A retry comes first. ``bnc_edf_select`` chooses among jobs with a retrying codeword, open for retries, with their deadline and with room in their user's quota, and the job's oldest retrying codeword is taken. Otherwise the deficit round robin chooses a user among those with a waiting codeword and quota room, and the user's oldest waiting codeword is taken. Oldest means first in allocation order from the oldest allocated index. The search is a rotated find-first over the 512 flags in two register stages. The codeword and its job are checked once more, with its user's quota room and its job's fit under the slot rule, and the pass is committed to the codeword table and held on ``o_pass`` until the detector takes it. The codeword's job and user are registered when it is found and read again in every cycle of the commit step, so the commit step selects the job's flags and the user's room by register. An index changes owner only at its allocation, which clears its pass flags, so a registered owner that is one cycle old never meets a commit. The grant's pages and counts are added last, as a select between two sums formed without it. The commit step waits while the user's room or the slot rule is settling (at most four cycles). A choice whose codeword was closed, or that no longer has room or fits, is dropped. A choice starts only within the engine room of the interface section (Pass scheduling), which counts the NUM_ENGINES granted per-codeword passes without a decode command in all, not per engine.

Rate recovery gives the scheduler no page count, so room is estimated from what the scheduler sees. A codeword's pages are the n of the datapath specification (LLR memory) for its job. A user's held pages add n at a first-pass report that is not dropped and at every grant, and take n off at the result or at a dropped per-codeword report. A stop notice takes the job's remainder off at once. Room is the rule of the interface section (Pass scheduling), with the held pages as the user's count and n_max the largest n among the user's live jobs. A job's n enters n_max two cycles after its admission, when ``pages_r`` has followed the job table, because the slot can still show a former job's n before then. Room is registered, so it follows n_max one cycle later. For those three cycles the user's room is held low, and the same per-user flags (``i_user_settling`` of ``bnc_pass_select``) hold a choice of the user in its commit step rather than judge it there. The estimate never falls below the pages rate recovery holds, because pages are freed before the result. Assertions check that every live job's n is within its user's n_max once admission has settled, and that every commit meets the room rule recomputed from the job table's own columns and modulation.

Deficit round robin
~~~~~~~~~~~~~~~~~~~

``bnc_drr`` decides in three cycles and takes a new decision only when the previous one is done, so back-to-back decisions are four cycles apart. ``bnc_pass_select`` starts one only when it is idle and spends three more cycles finding and committing the granted codeword, so the scheduler makes at most one extra-pass decision every seven cycles. The eligible set and the weights are sampled in the first cycle. For each eligible user with weight w > 0 and deficit d (0 to 15), stage one looks up the visits it needs, v = ceil((16 - d) / w), from a 256-entry constant table. Stage two orders users by the key {v - 1, (u - position) mod 16} and takes the smallest, which is the first user in visit order to reach 16. Stage three applies every visited user's update: the winner's deficit becomes d + v w - 16, every other eligible user visited k times (v - 1, or v when it lies before the winner in the last round) gains k w, and a visited user without an eligible codeword drops to zero. The position moves to the winner plus one. Weight-0 users are visited but never gain. The result is the one the visit-by-visit rule gives for the same eligible set, and an assertion checks that no other eligible user would have reached 16 first.

Stage three writes the new deficits and position into a held copy, and the copy replaces the round robin's state only when ``bnc_pass_select`` grants the chosen pass at its commit step (``i_commit``). The codeword is checked again there, because its job can have closed, its user lost quota room or its job stopped fitting the slot rule with the current catch-up charge while the choice was made. A choice that fails the check is dropped, and the deficits and the position stay as they were before it, so a dropped choice costs no user its share and gives none to the users visited before the winner. The next decision samples the eligible set again. An assertion checks that a commit follows a held choice and never meets a start.

Release and slot reuse
~~~~~~~~~~~~~~~~~~~~~~

The data-symbol ring cannot wait, so a pass is granted only if its detection ends before the frame's first slot is written again. The ingress FFT takes at least 4 x 512 = 2048 cycles per symbol, even when it drains a backlog, so a slot's writes start at least 2048 (d - 1) cycles after the current moment, where d is the distance above. The detection of a pass of a codeword with C columns is bounded by B = 4 C + 3328 cycles: two cycles per subcarrier and at most one subcarrier per resource element, doubled because the sweep takes less than half of the detector in steady state (2K cycles in a symbol period of at least 4N cycles, K <= 7N/8), plus one full-band symbol sweep (3200 cycles) already in progress and 128 cycles for the sweep's priority over a pass step, far more than the one subcarrier slot of the detection specification (Sharing the datapath). B is the detection bound of the slot rule in the interface section (Pass scheduling), where d gives the slots that remain, and a job whose bound no longer fits is closed for further passes. B has no term for the fixed latencies of a pass, 3 cycles from its acceptance to its first step and 6 cycles from its last step to its done report. The 4 C term covers them, because the sweep takes at most 7/16 of the detector (2K cycles in a symbol period of at least 4N, with K <= 7N/8), so the 2 C cycles of steps take at most 32 C / 9 cycles and leave 4 C / 9. Where the rounding of B / 2048 leaves no cycle, C is at least 192 (B = 4096), and 4 C / 9 is then at least 85 cycles. An assertion checks at every commit that the bound holds and the release is not due, and another that no job of a record has a granted pass without its ``i_pass_done`` when the next data symbol takes the record's first slot.

The fixed bound covers one symbol of sweep work ahead of the pass. At a frame start the sweep trails the weights (8 cycles per subcarrier against its 2) and then sweeps the symbols that arrived meanwhile back to back with priority, so the backlog can reach several symbols. The frame table counts, per record, the data symbols received (EVENT_SYMBOL_DONE, up to the expected count) and swept, and forms from them the sweep backlog P and the catch-up charge X of the interface section (Pass scheduling). The detection of a pass granted under that rule ends within 4 C + 3328 + 2 E cycles of the grant, where E = 2 (P - 1600) is the backlog's sweep time beyond one full-band symbol: the symbol in progress and the sweep's priority hold the pass for at most 3328 cycles, a backlog of E cycles is cleared within 2 E because new symbols bring less than half the detector's time, and the pass's own 2 C cycles of steps take at most 4 C cycles after that. X is ceil(2 E / 2048), so the slots that remain cover the whole time.

Only the fixed part closes a job. X is charged while the backlog lasts, so a job that fits without it stays open, its waiting codewords drop out of the eligible set (the per-job fit is applied to every codeword through its job) and they return when the backlog shrinks. X is formed in four register stages: the record counts, K times each record's backlog, two half sums and the charge. ``bnc_pass_control`` registers each job's two slot tests (d below the fixed bound, and the fit with X) to keep the frame table's distances and X off the grant path, so a grant is judged on the tests of the cycle before. A data symbol reaches X in the fourth cycle after its event and the registered fit in the fifth, and the commit step waits in the four cycles after the event (``o_catchup_settling``), so no grant is judged on a distance or a charge without the newest symbol. Nothing else raises X or lowers d, and a release that becomes due closes the job in its own cycle. Sweep reports only lower X, so a charge that lags them is conservative. Assertions check that every slotted record's registered distance equals (f - next slot) mod 16, that X, once settled, is never below the charge recomputed from the frame records as they stand, and that every commit fits with the distance and X as they stand and comes outside the settling cycles.

A record's weight region is reused only after every granted pass of it, started or not, has its ``i_pass_done`` and no further pass of it can be granted. The slot rule above keeps its data slots from being written while a pass of it still reads them. Codeword indices are freed when the record leaves, so only after every job of the frame has completed.

Outcomes
~~~~~~~~

The watchdog compares one slot per cycle over three stages, so an expiry is seen within the lag that the interface section allows (Job lifetime, abort and watchdog). An abort is compared with all 32 tags at once and ends every undecided job with that tag. ``o_abort_miss`` pulses one cycle after an abort that matched none. A job ended by abort, watchdog, cut or lost frame is announced once on ``o_abort_job``, one job per cycle. Orphaned jobs are not announced, because nothing of theirs has started.

Completions come from jobs in DONE, lowest slot first, and then from the immediate-completion register. The record is formed from the job's counters in the cycle it is loaded into the output register, and the job is STOPPED from then on.

Limits
~~~~~~

``i_weight_progress`` is not used.

Rules for the neighbouring units
--------------------------------

The scheduler relies on the following rules. Each is checked by an assertion where it can be.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Rule
   * - ``i_armed_take``
     - asserted once per frame start with a configuration armed, in the cycle after it, followed within four cycles by the EVENT_FRAME_START or EVENT_FRAME_REFUSED event whose ``cfg`` is the configuration taken, before any other event of that frame
   * - ``o_start_room``
     - the ingress refuses a frame start in a cycle in which it is low and recognizes at most one frame start in 16 cycles
   * - ``i_event``
     - every event carries its frame's ``cfg``, so that events of a frame that arrive after the next frame started still find it. EVENT_PILOT_DONE and EVENT_SYMBOL_DONE carry in ``overflow_count`` the samples dropped in that symbol, and the host and scheduler add them up. EVENT_FRAME_CUT carries in ``symbol`` the symbols of the frame queued for the FFT, pilot included, whether a frame start or a full symbol queue cut it
   * - ``i_chan_frame``
     - one single-cycle report per started frame, in start order, with ``lost`` set when the frame found no channel-ring room
   * - ``i_sweep_done``
     - one report per data symbol of every frame whose estimate was stored, jobs or none
   * - ``i_cw_ready``
     - one report per codeword of a started job, in index order within the job, ``dropped`` when its LLRs were dropped, ``rewritten`` as well when the drop came from the detector's data-slot guard, and ``partial`` when some were lost, and none after the job's stop notice. A rewritten report makes its codeword final without a retry and is counted as the interface section gives (Data-slot guard). One report with ``extra`` = 1 for every per-codeword pass taken on ``o_pass``, unless the job's stop notice came first
   * - ``i_job``
     - held unchanged while ``i_job_valid`` is high and ``o_job_ready`` is low, or withdrawn
   * - ``o_decode``
     - per-codeword buffer addresses, ``pass`` 0 for a first pass and a retry and n for extra pass n, ``publish`` unless the job's release was due when the command was formed, ``harq_combine`` set when NEW_DATA is 0
   * - ``i_result``
     - exactly one result per decode command, after every HARQ read of that pass has ended. ``data_written`` and ``harq_written`` announce the writes of the pass, also on a dropped result whose writes had started before the abort
   * - ``i_publish``
     - exactly one report per extrinsic stream, that is per result with ``extrinsic_sent`` = 1, before or after the result, with the job of the command
   * - ``o_pass``, ``i_pass_done``
     - the detector takes a pass when ``i_pass_ready`` is high and reports it done once, after all its reads have returned and before the next data symbol takes its frame's first slot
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
   * - ``bnc_reset_copy``
     - copy of ``i_rst_n`` for the next state of the handshake registers

Each write stream has a front end that takes one request, forms its end address, checks it against the user's window in the next cycle and then either issues bursts or discards the request's data beats. A stream's data arrives in request order, so a refused request drains its beats only after the stream's earlier bursts have taken theirs. Bursts of the three streams are granted round robin into one AW register. Each grant reserves a place in a four-entry W order queue and records the burst in the stream's own eight-entry record queue, and the stream and length enter the W order queue when the AW transfer takes place, so no W beat is offered before its address has been accepted. W beats leave through a skid buffer, and B responses arrive through another, so no AXI ready depends on an AXI valid. The W order queue keeps its head in registers. ``o_wr_req_ready`` and ``o_wr_data_ready`` are registers, formed a cycle ahead from the next state of the stream, of its record queue, of the order queue's head and of the W skid buffer, and ``o_rd_req_ready`` likewise from the next state of the read stream. A response pops the head record of the stream its ID names, and the last burst of a request reports on ``o_done``. A refused request leaves a record that reports without a response, in its place in the stream's order.

The read stream works the same way, and its beats leave for rate recovery through a skid buffer. A refused read, or one whose bursts return errors, still delivers its full number of beats to rate recovery, with ``error`` set on each affected beat and data zero for a refused one. Rate recovery must consume them.

HARQ write requests are kept in a four-entry table from acceptance until their completion is reported. A read waits after its window check until no entry overlaps it, and the HARQ write stream stops taking requests while the table is full. Completions from the four sources are granted round robin into the ``o_done`` register, one per cycle. A source that is not granted holds its response, and the B or R channel waits behind it.

The DMA registers ``i_rst_n`` once, so it enters and leaves reset one cycle after ``i_rst_n`` falls and rises, and its client handshakes (``o_wr_req_ready``, ``o_wr_data_ready``, ``o_rd_req_ready``, ``o_rd_data_valid`` and ``o_done_valid``) are low in reset. The readies and ``o_rd_data_valid`` also take ``i_rst_n`` into the next state of their registers, which holds them low in the cycles of the unit's reset with no gate after the register. The AXI4 valid and ready outputs are also held low by ``i_rst_n`` itself, so they are low from the first cycle in which it is low. As in the host, every register that takes in ``i_rst_n`` does so through ``bnc_reset_copy``, and ``i_rst_n`` itself drives only the reset stage and the gates of the AXI4 outputs.

Verification
------------

Each unit has its own testbench with an independent model of the rules above and in the interface section.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Testbench
     - Checks
   * - ``dv/unit/host``
     - reset value and access type of every register (the per-user words of users 0, 5, 10 and 15) and 15 unmapped addresses, an access in the first cycle after reset, every commit rule, arming, replacement, refusal and frame start, every validation reason with descending, touching and self-overlapping ranges (DR-6), budget at and one past its limit, LATE and waiting jobs, 300 random descriptors against a reference, queue overflow, code table commands and forwarding, completion ring push, pop, empty, full and hold-back, per-user counters, the slot-drop counters with their saturation and clear, the noise status with a lost frame and the count's wrap, interrupts, abort forwarding and miss, refused frames (FRAME_REFUSALS, ERR_STATUS.FRAME_REFUSED, STATUS.RECORDS_FULL, FRAME_CURRENT and IRQ_STATUS.FRAME_START, a job offered when its frame is refused and one pushed later both marked refused, an older frame's job only late, the mark cleared by a commit of the FRAME_ID), reset in mid-traffic
   * - ``dv/unit/scheduler``
     - immediate completions, every completion field against a model of rate recovery, decoders, detector, remapper reports and DMA with random errors and delays, earliest-deadline order (a short frame started after a long one goes first), completion only after every announced write has ended, watchdog timing, abort against normal completion, orphaned, lost and cut frames (cut after the pilot with no data symbol and with one received, and cut before the pilot was queued, each released and followed by a frame that runs), waiting for codeword indices, release order after the sweep, weights given up only with no pass of the frame in detection or on ``o_pass`` and no grant after, a frame with every first-pass decode held keeping its weights until its release is due and giving them up then, a record released only after its jobs' completions were formed, reset in mid-traffic. A section holds completions until all 16 records are in use (16 frames): admission of a new frame waits with 15 and with 16 in use, ``o_start_room`` falls two cycles after the sixteenth record is taken and rises two cycles after the first release, an EVENT_FRAME_REFUSED leaves every record, orphan flag and job phase as it was, and a frame with jobs runs normally after the records have left. For passes beyond the first: every round robin decision against a reference written from the rule in the interface section, whose deficits and position advance only when the chosen pass is granted, the deficits and position of ``bnc_drr`` against the reference at every start, the eligibility of every grant, at most two undecoded per-codeword passes, no per-codeword decode ahead of a waiting first pass, ``publish`` against the release flag, ``o_cw_soft`` after every flip and stop notice, shares of saturated users of weights 15, 10, 5 and 1, weight 0, MAX_PASSES 2 and 3, users leaving as their CRCs pass, quota retries and a quota too small for any, release forced by a later frame's symbols with an extra pass in flight, abort with a pass in detection, watchdog in mid-pass, a granted pass held before the detector while release becomes due, a QUOTA of one codeword's pages with every first pass dropped, the quota room of every grant (the fewest pages counted over the 12 cycles before it, plus the largest codeword of the user's jobs admitted before the grant cycle, within QUOTA), the release flag and the slot rule of every grant judged in its grant cycle (the cycle before the pass is first offered), with the catch-up charge recomputed from the data symbols and sweep reports seen at the ports and no grant in the four cycles after a data symbol. Four directed sections cover the admission rules: a round robin choice of a user with a QUOTA of one page reaching its commit step from five cycles before to five after the admission of the user's job of two pages per codeword, where no grant may follow the admission; an abort from two cycles before to two after a held publish report, with the codeword's state and version checked in every cycle against the interface's table; and a later frame's data symbols received and swept one at a time (backlogs of none to five full-band symbols) while an earlier frame's job takes extra passes, which go on while the charge fits, stop while it does not and come back without the job being closed; and a choice of user 12 (weights 15, 10, 5 and 8 for users 9 to 12) dropped at its commit step because a later frame's data symbol raised the catch-up charge beyond what user 12's longer codewords fit, while users 9 to 11 still fit, after which the deficits must be those of the decisions before it and user 12 must come back when one symbol is swept. ``+section=NAME`` runs one section alone from reset (``immediate``, ``one_frame``, ``edf``, ``frames``, ``watchdog``, ``indices``, ``random``, ``abort_race``, ``shares``, ``weight``, ``retry``, ``release``, ``abort_pass``, ``held``, ``quota_one``, ``retry_abort``, ``room``, ``abort``, ``catchup``, ``drop``, ``full`` or ``reset``), with the settings that the full run leaves it, and ``+keep_going`` lists every broken rule before failing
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
     - passed, 933 register checks per seed
   * - scheduler
     - 1 to 8
     - passed, 249 to 283 completions, 2,942 to 3,395 decodes and 765 to 775 grants checked per seed, each also for quota room and the slot rule (53 to 59 of them with a nonzero catch-up charge), with every round robin decision and the deficits and position at every start against the reference, and 8 to 10 choices dropped at their commit step. In the section with every frame record in use, 16 frames held their records with completions held back, and room was checked low in the cycle after the first release and high in the cycle after that. A copy in which room fell at 15 records failed there, a copy whose frame table gave up a frame's weights without waiting for its passes failed in the section with a quota of one codeword's pages, where a job got no extra pass, and a copy that kept the weights of a frame whose release was due until its codewords were final failed in the release section. The section that sweeps a host abort over every cycle around a quota retry's choice finds the retry refused for aborts 2 to 6 cycles after the dropped report and granted from 7 cycles on. In the admission section the choices that reached their commit step 1 to 5 cycles after the admission were not granted and those at 0 to -5 were. In the abort section the reports 2 and 1 cycles before the abort flipped the version and those 0 to 2 cycles after did not, and every codeword read as aborted from the cycle after the abort. With seed 1 the saturated users of weights 15, 10, 5 and 1 took 193, 131, 64 and 12 of 400 extra passes (shares 0.483, 0.328, 0.160 and 0.030 against 0.484, 0.323, 0.161 and 0.032). Run against the unchanged design with ``+keep_going``, the three directed sections of admission rules fail with 10, 33 and 45 broken rules. The section with a dropped choice fails on the design before its round robin took ``i_commit``: after the choice of user 12 was dropped, the round robin held position 13 and deficits 11, 6, 14 and 0 for users 9 to 12, user 12 charged for a pass it did not get, against position 11 and deficits 11, 6, 9 and 8 in the reference
   * - dma
     - 1 to 6
     - passed, 520 to 540 completions and 11,800 to 12,600 checked beats per seed
