Verification
============

Every unit has its own self-checking testbench in ``dv/unit/``, and the whole block is tested at the top level through its ports in ``dv/tb/tb_top.sv`` with bus-functional models (antenna drivers that ignore TREADY, an AXI4-Lite host task library, and an AXI4 memory model with seeded random latency, backpressure and error ranges). Expected values come from the NumPy reference model in ``dv/model/bnc_model``, which is written from the specification, or from an independent NumPy implementation in the testbench's ``gen.py``. NumPy's FFT and linear solver are the independent checks of demodulation and of W. Test channels come from the Kronecker model with exponential correlation (0.5 at the receiver and 0.3 at the transmitter, and 0.9 and 0.7 for ill-conditioned sets). Every testbench has a cycle watchdog, runs with assertions on, and uses fixed seeds. At the top level the watchdog counts a host write, an accepted antenna sample and every handshake on the memory bus as progress, but not a host read, so a block that stops while the host polls for its completions is ended by the watchdog (200,000 cycles unless ``+watchdog`` sets another limit).

Unit tests
----------

====================== ======================================================================================================
Test                   What it checks
====================== ======================================================================================================
lib_ram                RAM wrappers against a shadow array, including same-address read and write
lib_ram_macros         the same wrappers built from the ASAP7 macro models under BNC_ASAP7_MACROS
lib_fifo               FIFO and skid buffer against a scoreboard with random push, pop and mid-traffic reset
lib_cmul               complex multiplier against exact integers, ties and saturation
lib_recip              reciprocal bit-exact against the documented algorithm over every input, and its error bound
lib_arbiter            round-robin fairness
bfm                    the bus-functional models against each other, with planted protocol errors
front_fft              the shared FFT bit-exact and within its bound against numpy.fft at every size
front_ingress          frames at every size, a 2048-to-512 change at minimum CP, a cut frame, a frame with nothing armed,
                       a refused frame that cuts a D = 13 frame, overflow at one sample every 3 cycles, reset in
                       mid-frame, the data-slot mark of every ring write
front_chest            the per-interval estimate, every noise-bank entry and the pooled noise variance bit-exact over nine
                       frames, a lost frame, reset in a pilot
front_chest_noise      each interval's and the pooled noise variance within 1 dB of the noise present from 10 to 40 dB SNR
                       (whole band), and the scatter of intervals of 32 to 96 reported without a limit
front_chest_boundary   two users with different channels on one layer, each against its own channel, noise bank bit-exact
front_chest_layers     a different user on every layer with independent channels, each against its own channel
front_chest_isolation  two users' channels changed and one user's wrong Zadoff-Chu root, every estimate and noise variance
                       outside their intervals bit-identical, the wrong root's intervals at least 10 dB noisier
front_chest_sizes      back-to-back 2048, 512 and 1024-point frames, and the time to the last channel entry
front_chest_spread     two paths at the table's supported spread in 68 intervals of 32 to 800, every layer at -40 dB
                       (a known failure in 3 intervals at N = 1024)
front_chest_spread_n64 the same intervals with two paths N/64 apart, every layer at -40 dB
weights_qr             the four-CORDIC QR: R against A, pivots real and nonnegative, a zero element, rate,
                       reset in mid-traffic with a full output buffer and in the first cycle of a period, and an input
                       offered in the first cycle after reset
weights_backsub        back substitution against the model, every handshake low in reset, a reset in mid-traffic with an
                       entry held at the ring, a transfer of each input in the first cycle after reset
weights_chain          Gram to weight ring: W and G against numpy.linalg.solve, detector output error, dead antenna, floor,
                       sigma^2 that changes between neighbouring subcarriers (runs of 1, 8 and 32, zero and 2^32 - 1),
                       reset in mid-frame with the Gram and QR handshakes low in reset
detect_sweep           routing, owner map, codeword starts, accuracy, the sweep chasing slow weights, reset mid-sweep,
                       a slot rewritten in mid-symbol (data-slot guard)
detect_pass            per-codeword passes: walk, read order and versions, priors, accuracy on the first and third pass,
                       a slot rewritten under a pass in flight (data-slot guard)
remap                  remapper bit-exact, every modulation and rv, release and abort in mid-stream, flip timing
soft_protocol          soft store, and the read-pipeline counterexamples of the protocol models
stores                 symbol store, soft store and weight ring against reference arrays: every read in its exact return
                       cycle, the output held between returns, reads and writes of one entry 1 to 5 cycles apart, weight
                       reads in the first cycle of their report, commits held by reads, resets of three cycles and one
stores_macros          the same testbench built from the ASAP7 macro models under BNC_ASAP7_MACROS
detect_demap           demapper bit-exact for every modulation and edge value
rate_recovery          deinterleaving, pages and quota, loads for every Qm, rv and E, HARQ prior and write-back, abort,
                       rewritten lanes
ldpc                   decoder bit-exact on the project codes, early stop, CRC polynomial, an input of zero LLRs
                       failing its CRC, rate, abort in every phase
host                   registers, commit, every validation reason, completion ring, interrupts, refused frames,
                       reset mid-traffic
scheduler              deadline order, one completion per job after its write responses, watchdog, abort, frame release,
                       every frame record in use
dma                    data and order against the memory model, 4 KB splits, window refusals, response errors
====================== ======================================================================================================

Top-level tests
---------------

The generators in ``dv/tests/top/`` produce the antenna streams, register scripts and expected memory for each case, and ``dv/tests/top/tests.txt`` lists them.

======================== =================================================================================================
Test                     Case
======================== =================================================================================================
top_small                one user, one pass, N = 512, one layer, QPSK, decoded data, every completion field and
                         NOISE_VAR against the model's pooled noise variance (also in top_multi and top_full)
top_multi                four users, disjoint subcarriers and shared subcarriers on different layers
top_full                 N = 2048, K = 1600, four layers, 256-QAM, the target code, 32 codewords
top_err_ranges           descending and overlapping ranges rejected beside a valid job
top_err_binding          late jobs and a job that waits for its frame
top_err_budget           a job over its user's decoding budget
top_err_axi_write        SLVERR on one user's decoded-data writes
top_err_overlap          overlapping allocations and a second job of one user
top_err_window           buffers outside the user's window
top_err_abort            abort while the data symbols arrive, then an abort of a completed job (ABORT_MISS)
top_err_abort_decode     abort as the first decoded data of the job is written, no later write of the job
top_err_watchdog         watchdog expiring in the sweep, then a frame with the watchdog off
top_err_window_dma       window shrunk after admission under one codeword's output: request refused, data discarded
top_err_decode_fail      channel at -3 dB SNR: every codeword fails, DECODE_FAIL counted, HARQ output written
top_err_quota            quota of one codeword, two codewords dropped in mid-frame, the other user unaffected
top_err_quota_final      quota of one codeword in a 13-symbol frame followed back to back by the next: the dropped
                         middle codeword is final without a decode (QUOTA, DATA_VALID 0), the codewords before and after
                         it and the other user decode
top_err_quota_none       quota one page below a codeword: every codeword dropped and final without a decode, QUOTA,
                         outputs untouched, the other user unaffected
top_err_overflow         data symbols at four times the sample rate, then a frame with nothing armed
top_err_e_range          E just above 66 Ncb, and 61 Ncb with a prior, refused, and both limits admitted
top_harq_retx            failing first transmission, two retransmissions with RV 2 and 3 combined with the previous
                         HARQ output, HARQ outputs and decoded data bit-exact, no read for NEW_DATA 1
top_harq_read_error      SLVERR on the first beat of each prior: prior discarded, READ_ERROR_COUNT, HARQ_VALID 0
top_harq_window          window shrunk below the HARQ input after admission, and HARQ input validation
top_regs_map             reset value and access type of every register, unmapped addresses, host-side ERR_STATUS
                         bits and the error interrupt, a full job queue and a full completion ring
top_regs_shadow          pending configuration rewritten after the commit, a refused commit of the same FRAME_ID,
                         a dropped write to a code entry in use and a refused invalidate, then the frame decoded
top_reset_traffic        reset with a memory burst open and decodes in flight, a sample and a register read offered in
                         the cycle after ``i_rst_n`` rises and refused, the read taken in the next cycle (ID checked),
                         then a frame decoded
top_reset_first_write    as top_reset_traffic, with a write of CTRL.ENABLE taken in the first cycle after reset and
                         read back, and the next antenna sample accepted
top_rand_init_small      top_small from random initial state
top_rand_init_multi      top_multi from random initial state
top_corner_dead_antenna  antenna 3 delivering zeros with a flat channel and no noise beyond quantization, three layers,
                         sigma^2 at NOISE_FLOOR on every subcarrier in the model, NOISE_FRAME and NOISE_VAR against
                         the model
top_corner_zero_element  layer 1 reaching no antenna, so that subcarriers whose layer-1 estimate rounds to zero give an
                         exact zero between layers 0 and 1 (15 of 384, counted by the generator, which fails below 1),
                         NOISE_FRAME and NOISE_VAR against the model
top_corner_fft_change    back-to-back frames of 2048, 512 and 1024 points, each with a job that decodes, and NOISE_FRAME
                         and NOISE_VAR of each frame against the model while the later frames arrive
top_corner_guard         K = N - N/8 at N = 512 and 1024 in back-to-back frames: one user on the first and last 32
                         subcarriers next to the guard band and one between them, decoded, and ranges with LAST at or
                         above K (into the guard band) refused with reason RANGES, NOISE_FRAME and NOISE_VAR of each
                         frame against the model
top_corner_guard_layers  the same allocations on four layers with two data symbols per frame
top_silent_user          a valid job of 64 codewords of E = 14 with one payload bit each on a layer that reaches no
                         antenna, beside a user that decodes: CRC_PASS 0 and DECODE_FAIL 64
top_dead_layer           two layers on an identity channel with antenna 1 delivering zeros at 60 dB and NOISE_FLOOR
                         4: no assertion, DECODE_FAIL on every codeword of the dead layer, the other layer decoded
top_ic                   four users, one per layer, N = 512, correlated channel at 19 dB: codewords that decode at
                         once, after one extra pass and never, with every grant replayed against deficit round robin
top_dead                 antenna 3 dead and sigma^2 at its floor, four layers: a codeword that decodes on its third
                         pass
top_fair_short           two 512-point frames of saturated users with weights 15, 10, 5 and 1, every grant replayed,
                         shares printed
top_release              frames due for release while their passes are in flight: no version flip after release,
                         every write answered before its job's completion
top_load_short           two frames of the full load with D = 1: no overflow, every codeword's first pass written,
                         latency within 4 T
top_iso_invalid,         the isolation invariant, one run per fault type on one user (ranges out of order, output
top_iso_window,          past the window, abort, watchdog, LLR quota, SLVERR on its output) while the others need
top_iso_abort,           extra passes: their data and completion fields as without the fault
top_iso_watchdog,
top_iso_quota,
top_iso_axi
top_iso_abort_in_decode  a user that decodes in its first pass aborted while that decode is in the engine, so it never
                         publishes: another user's extra passes after the abort, its data and counts against the model
                         with the aborted layer at zero prior, and no version flip of the aborted job (post-run check)
top_iso_abort_publish    the same user aborted at its own first decoded-data write: no version flip after the abort
top_iso_abort_flip       the same user aborted so that its stop notice comes one cycle before its publish report (the
                         post-run check requires the report within 3 cycles): the flip is refused
top_iso_no_abort         the stimulus of the two runs above without the abort, every user against the model
top_iso_pilot_root       a user whose pilot uses a wrong Zadoff-Chu root, on subcarriers that no other user's layers share
                         (N = 512, four layers, the others at 256-QAM): the post-run check runs the same frame without
                         the fault and compares every completion field of the other users except the two times, and
                         both runs check each byte of the other users' buffers and the pooled noise variance against
                         the model
top_iso_pilot_delay      the same with the faulty user on two equal paths 30 samples apart, beyond the 14 that its
                         interval of 192 supports, against 8 apart in the frame without the fault
top_abort_publish_m2,    the same user aborted so that the abort reaches the scheduler two cycles before, one cycle
top_abort_publish_m1,    before, in, one cycle after and two cycles after its publish report, each placed from a
top_abort_publish_0,     calibration run without the abort (DR-17): the codeword published in the cycle after the
top_abort_publish_p1,    report only when the report comes first, aborted from the cycle after the stop cycle in
top_abort_publish_p2     every order, and other users' passes reading its layer as zero prior (soft-store checker)
top_slot_reuse           two back-to-back 2048-point frames of 13 data symbols at K = 1600 (DR-16): the first with
                         small failing codewords that take passes at slot distance 3, the smallest the slot rule
                         allows, during the second frame's pilot, the second the failing full load whose sweep
                         trails its weights and catches up, with passes of its own under a nonzero catch-up charge;
                         no ring read of a slot under write or of another frame's symbol and no rewritten lane
                         (``bnc_slot_monitor``), every grant against the slot rule with the charge and the round
                         robin, SLOT_DROP_COUNT zero
top_slot_reuse_short     the same at N = 512 and K = 384, where the backlog stays below the charge
top_quota_admission      a job of two-page codewords admitted one cycle before a grant of its user's one-page
                         codewords, placed from a calibration run (DR-15): no grant of the user in the three cycles
                         after the admission, every grant with room for the largest codeword of the user's admitted
                         jobs, no first-pass LLR dropped
top_frames_full          19 back-to-back 512-point frames (K = 128, D = 1) with every write response held from the
                         first sample until 2000 cycles after frame 17 starts (``+mem_b_hold``), so that frame 1's job
                         keeps its record: jobs of frames 1, 2, 8 and 15 admitted and held, frame 16's job waiting
                         with 15 records in use and LATE at its frame start, STATUS.RECORDS_FULL, frame 17 refused
                         (FRAME_REFUSALS 1, ERR_STATUS.FRAME_REFUSED, IRQ_STATUS.FRAME_START, FRAME_ARMED.VALID 0,
                         FRAME_DROPS 0), its
                         waiting job and one pushed after the refusal completing at once with INPUT_ERROR, the held
                         jobs decoded once the responses come, frames 18 and 19 decoded, and one channel report
                         fewer than frames in NOISE_FRAME
top_frames_full_repeat   the same with frame 16 cut by frame 17's start, frames 17 and 18 refused (a job pushed after
                         each refusal an input error), frame 19 started
                         with nothing armed while the records are full and dropped (FRAME_DROPS 1), then frames 20
                         and 21 decoded, and ERR_STATUS showing exactly FRAME_CUT, FRAME_DROP and FRAME_REFUSED
top_frames_full_ring     20 such frames with no write response held: the completion ring is filled with 32 INVALID
                         completions (COMPL_LEVEL 32, STATUS.COMPL_FULL) before frame 1's job is admitted, jobs of
                         frames 1, 2, 8 and 15 admitted and none in frames 16 to 18, frame 1's completion formed in
                         the output stage in front of the ring so that its record leaves, STATUS.RECORDS_FULL after
                         frame 17 starts, frame 18 refused, eight entries popped so that the waiting jobs form their
                         completions, then frames 19 and 20 decoded and every completion read
top_frames_full_fifteen  the stimulus of ``top_frames_full`` with frame 16, which starts with 15 records in use, checked
                         at the ports: STATUS.RECORDS_FULL 0 while its job waits at the head and 1 after its start,
                         FRAME_REFUSALS 0, a job pushed for it after its start completing at once as LATE with
                         INPUT_ERROR 0, and NOISE_FRAME showing its estimate as the sixteenth report although it has
                         no job
top_frames_full_abort    the stimulus of ``top_frames_full`` with 721 JOB_ABORT writes of the TAG of frame 17's job
                         from the time it waits at the head, through its refusal, and 30 more after the frame
                         interrupt shows the refusal: ERR_STATUS.ABORT_MISS, the job completing with INPUT_ERROR and
                         not ABORT, and every other job as in ``top_frames_full``. The post-run check requires an
                         abort to reach the scheduler within 8 cycles of the refusal event
top_frames_load_short    nine back-to-back frames of the full load with D = 1 and every write response held until 2000
                         cycles after frame 7 starts (FT-1): frames 1 to 4 admitted and held (32 job slots), the jobs
                         of frames 5 to 7 LATE, frames 3 and 4 swept while frames 1 and 2 hold their records, frames
                         8 and 9 decoded
top_cut_records          twenty 512-point frames (K = 64, D = 1) with one job each, every frame cut by the next
                         frame's start two samples after its pilot, then an uncut frame: every job admitted before its
                         frame starts, INPUT_ERROR for the cut frames' jobs, FRAME_REFUSALS and STATUS.RECORDS_FULL 0
                         throughout and 20,000 cycles after the end, the last job decoded
top_cut_pilot,           the same with the cut inside the pilot (samples 300 and 530), inside data symbol 1 (sample
top_cut_pilot_end,       800) and inside data symbol 2 of frames of D = 2
top_cut_data,
top_cut_second_data
top_cut_weights          seven frames of K = 448 without jobs cut two samples after their pilots, holding 3136 weight-ring
                         entries, then an uncut frame of K = 448 whose job must decode
======================== =================================================================================================

The frame-record tests take the admission and refusal rules from the model of the frame records (``bnc_model.host.FrameRecords``): a job is admitted only while at most 14 records are in use, a record leaves once its frame's completions are formed (with the completion ring full, one of them in the output stage in front of it), a frame start finding 16 in use is refused and marks its FRAME_ID, a job that reaches binding after its frame has started is LATE, or INPUT_ERROR with INPUT_ERROR 1 when the FRAME_ID is marked refused, and records leave oldest first. Every job has exactly one completion, every field but the two times is checked, the LATE jobs' buffers must be untouched and the held jobs' decoded data and untouched HARQ outputs are compared word for word. The release time of the hold is fixed in ``tests.txt`` from the generator's frame layout, which prints the value, so a hold that ended too early would leave frame 17 started and one that ended too late would make the next frame's job LATE, and either fails the run.

``case_records_load.py`` builds the full-load case of FT-1 on the stimulus of ``gen_load.py``. Every frame carries the eight users of the full load on all four layers with first passes only, each frame has buffers of its own, WATCHDOG is 0 so that only the held responses keep the jobs open, and ``+mem_b_hold`` holds every write response until 2000 cycles after frame H + 1 starts (``--hold H``). The model of the frame records also counts the job table's 32 slots and the 512 codeword indices. With D = 13 a job has 26 codewords, so frames 1 and 2 are admitted whole and frame 3 for users 1 to 3. Every later job waits at the head and completes as LATE at its frame start, frames 4 to 16 start without jobs and take the remaining records, and frames 17 to 21 are refused with their jobs completing as INPUT_ERROR. After the hold, the held jobs complete, every record leaves, and the next frames are decoded as in ``top_load_d13``. A record of a decoded frame is taken to leave within the latency target of four symbol periods after the frame's last data symbol.

A codeword of a held job is either decoded or dropped for quota, and a dropped one is final without a decode once its frame's release is due. The model cannot tell which, so the held jobs' counts are given as ranges, and the post-run check requires that:

* PASSES equals the number of the job's codewords whose decoded data was written, and every undecoded codeword is counted in DROP_COUNT,
* DECODE_FAIL is NUM_CW less CRC_PASS, and CRC_PASS equals PASSES for a job whose codewords all decode with margin in the model,
* DATA_VALID and HARQ_VALID are 1 exactly when every codeword was decoded,
* STATUS is the one that the specification's order gives for these counts,
* every data symbol of every started frame is swept exactly once, and a refused frame has no start event and no sweep,
* frames 3 to H - 2 are swept before the first write response, which needs the weight-ring room that frames 1 and 2 give up while their jobs are held,
* at least one codeword is dropped for quota when some user's held codewords need more pages than its QUOTA (D = 13).

A robust codeword of a held job is preloaded with its transmitted bits, because it ends either decoded to them or untouched, and the write count above tells the two apart. Only the buffers of admitted jobs are listed in ``mem_expect.hex``, so under the strict comparison any write to a buffer of a job that was never admitted fails the run. The replay of ``pass_tests.py`` checks every grant and retry, and its check of PASSES against DROP_COUNT is not applied to jobs of refused frames, which have no pass. Three of the new tests were seen to fail on a wrong expectation: the post-run check of ``top_frames_load_short`` with one job of frame 1 declared robust in both codewords failed on its CRC_PASS of 1 of 2 decoded, ``top_frames_full_fifteen`` with a script that expected STATUS.RECORDS_FULL 1 while 15 records were in use failed at that read, and ``top_frames_full_abort`` with the refused frame's job expected as ABORT failed on its completion.

The cut-frame tests of ``case_cut_release.py`` pass. With a frame table that takes the count of a FRAME_CUT event, pilot included, as the data symbols still to be swept, ``top_cut_records`` fails at the read of FRAME_CURRENT after frame 16's job is pushed, because that job waits at the head until its frame starts, and the job of ``top_cut_weights`` gets no pass and ends by the watchdog with PASSES 0.

FRAME_REFUSALS has not been driven to saturation. It is a 32-bit count, and each refusal needs a frame start of its own, at least 16 cycles after the previous one, and a commit, so saturation would take more than 6.8 x 10^10 cycles. The case of a commit in the cycle of a refusal is not tested at the top level. The host driver of the testbench draws a random delay of up to three cycles before every address and data valid and logs no handshake, so a register script cannot put a commit into a chosen cycle, and no log shows in which cycle it took effect. Aborts need no such placement, because their outcome is the same in every cycle, so ``top_frames_full_abort`` writes them back to back through the refusal. With the default seed two of them reached the scheduler 5 cycles before and 2 cycles after the refusal event, and no cycle in between is covered.

In the two pilot-fault cases the other users' pilot values still differ between the runs by up to 2 LSB, because the faulty user's changed signal moves the rounding of the antenna samples and of the ingress FFT on every bin. Their noise variances are therefore not bit-identical from the antennas (the model gives changes of up to 0.05 dB), and the tests compare what the ports show: decoded data, HARQ buffers and completion fields. The model test ``test_pilot_fault_stays_in_its_interval`` holds the other subcarriers' pilot values and checks that every other interval's estimate and noise variance is then bit-identical. The model predicts that with the frame's pooled noise variance applied to every subcarrier, as in the previous revision, none of the other users' 12 codewords would pass with the wrong root and 11 with the excess delay.

The testbench matches completions by TAG, compares every field except the two times, and checks from the ports that every pushed job has exactly one completion and that no write to a job's buffers is still open when its completion is read or issued after it. Where the outcome of a codeword depends on timing (abort, watchdog, overflow), its counts and decoded data are not predicted, and the test checks the status, the flags and that no write follows the completion.

The HARQ tests keep every pass bit-exact by sending each codeword with the reset CRC polynomial at an SNR where every LLR saturates, and checking it against another polynomial where the pass must fail. The decoder then converges to the sent codeword, its input is exact, and the HARQ output can be compared byte for byte. The corner cases build their expected results from the per-interval estimate of the model (``bnc_model.chest_interval``), with each subcarrier's sigma^2 taken from its own interval's noise variance, as in the other top-level tests. The per-interval values are not seen at the ports, so a test sees them only through the decoded data, where a codeword that decodes with margin does not show a small error in them, and NOISE_VAR, which the specification defines bit for bit, is read as a consistent pair with NOISE_FRAME. The generators print every interval's noise variance. In the dead-antenna case they are 3302 and 3738 with 8 fraction bits, and the channel's power gives every subcarrier a scale exponent of 13, where these values come to 0.40 to 0.46 Q3.21 LSBs against a NOISE_FLOOR of 4, so the floor sets sigma^2 on all 384 subcarriers. In ``top_corner_fft_change`` the report of the 2048-point frame comes after the 512-point frame has started, because the pilot of four antennas takes 8192 cycles of the shared FFT, so the test polls each report only after every frame has been armed.

Pass tests
----------

The pass tests share ``dv/tests/top/pass_tests.py``. Their generators run the model's pass loop (``bnc_model.passes``), which detects extra passes in double precision from the soft symbols that the remapper model makes of the decoder's extrinsic LLRs, and decodes bit for bit. The remapper model follows the remapper's integer arithmetic. Because the detector is not modelled bit for bit and the order in which passes publish is free, every outcome is taken over twelve variants: four pass orders (all passes of a round see the previous round, each sees the ones before it in ascending or descending codeword order, or every pass sees the round before the previous one, as when extra passes are granted ahead of the other codewords' first publishes), each at the nominal detector error and with the error scaled by 0.5 dB up and down around the sent symbols. A codeword's data is checked only when every variant decodes it, and its pass count is checked as the range over the variants. The generators refuse a seed whose case does not arise with that margin.

Two monitors are bound into the testbench. ``bnc_pass_monitor`` sits on the scheduler's ports and logs job slots, codeword reports, decode commands, results, publish reports, extra-pass requests, frame events and completions. ``bnc_write_monitor`` logs the write bursts and responses of the memory port. After a run that passes, ``dv/run_top.sh`` calls the generator with ``--check``, which checks from the logs:

* every expected completion once, with each field inside the model's range, and PASSES equal to NUM_CW less DROP_COUNT plus EXTRA_PASSES,
* decoded data written once per pass and HARQ output once per failed pass, for every codeword with a predicted pass count,
* every write response of a job before its completion,
* every grant and retry against the settled-state rules of the interface specification (Pass scheduling): none of a user in the three cycles after one of its jobs is admitted, none whose user's page count two cycles before leaves no room for the largest codeword of the user's jobs admitted before it, none in the three cycles after a data symbol is received, and none below the fixed slot bound plus the catch-up charge, which the replay forms from the symbols received before the grant and the sweep reports made three cycles before it (``I``, ``F`` and ``S`` lines of the log),
* every extra-pass grant against ``bnc_model.schedule.replay``, which rebuilds eligibility and each user's quota room from the logged events, and closes a job for extra passes once they no longer fit before its frame's first data slot is written again (slots counted from the symbol events) and applies ``DeficitRoundRobin.grant`` from the model of the host. A decision samples the codeword table nine cycles before its request is raised on ``o_pass`` (``SAMPLE_DELAY``), so each grant is judged on the eligibility after the events of that cycle, or of up to 8 cycles earlier when the commit step waited. A codeword published between the sample and the request was still ineligible for the decision, and a visit to its user cleared the user's deficit. Whether a frame is still being swept is not logged, so a user whose room depends on it is tried both ways. The round robin chooses the user from its sample, and the search for the user's oldest waiting codeword reads the flags in the cycles after it (control specification, Passes beyond the first), so the granted codeword must be the user's oldest at the sample or at some cycle between the sample and the request. With the store latencies of 4 cycles ``top_release`` grants codeword 5 of user 6 seven cycles after its publish report, which only the second case admits.
* for the load runs, the first-pass latency of every job, from FIRST_PASS_TIME and the frame start event, against 4 T. FIRST_PASS_TIME also counts the data writes of extra passes, so for a job with extra passes the end of its first passes is taken from the write log instead, as the response to the first stride of data written to each codeword. For first-pass jobs the two agree to within 2 cycles (``top_load_short``).

Load runs
---------

``make load`` runs the long cases of ``dv/tests/top/load.txt`` outside ``make test``. The full load is N = 2048, K = 1600, four layers, 256-QAM and the 4 x 24, Z = 128 code, with eight users, six of 192 and two of 224 subcarriers (the 32-subcarrier allocation grid), each with two codewords per data symbol of E = 16 times its width (3072 or 3584).

================ ===========================================================================================
Run              Case
================ ===========================================================================================
top_load_d13     eight frames of D = 13, first passes only
top_load_d1      eight frames of D = 1, first passes only
top_load_fail    eight frames of D = 13, every codeword decoded with the wrong redundancy version so that it
                 fails, MAX_PASSES 4 and weight 4 (the load of DR-9)
top_fair         saturated users with weights 15, 10, 5 and 1 in two-symbol 2048-point frames, three warm-up
                 frames, eight measured frames and eight frames without jobs: each user's share of the extra
                 passes granted in the eight frames within 10 % of its weight share, and every user with an
                 eligible codeword at every decision in them
top_fair_equal   the same with equal weights
top_frames_load  24 frames of the full load with D = 13, WATCHDOG 0 and every write response held for 20 frame
                 periods, until 2000 cycles after frame 21 starts (FT-1): frames 1 and 2 and three jobs of frame 3
                 admitted and held, frames 4 to 16 started without jobs, frames 17 to 21 refused, frames 22 to 24
                 decoded
================ ===========================================================================================

In the eight measured frames ``make load`` counted 571 extra-pass grants in each fairness run. With weights 15, 10, 5 and 1 the users took 276, 184, 92 and 19, within 0.1 % of their weight shares for the three heavier users and 3.2 % above it for the lightest. With equal weights each took 142 or 143. Every grant of both runs matched the model's round robin. The per-user table and the host's pacing are in ``dv/tests/top/README.rst``.

In ``top_load_fail`` (``make load``) all 64 jobs completed with DROP_COUNT and OVERFLOW_COUNT zero, so no first-pass LLR was dropped for an extra pass. The scheduler granted 432 extra passes, every one of them matched the model's round robin, and the worst first-pass latency was 2.62 T.

``top_frames_load`` was run with ``dv/run_top.sh`` as ``make load`` runs it, on the RTL of commit 89f11bb (before the stores' register stages), and passed in 27 min 15 s of wall time (65 s to generate and 1,567 s to simulate 2.86 million cycles) on a machine shared with other runs. The first write response came at cycle 2,369,323, after frames 1 to 16 had been swept, and every data symbol of the 19 started frames was swept once. The eight held jobs of frame 1 decoded 11 to 13 of their 26 codewords each, and every one of those passed its CRC. Their other codewords, and every codeword of the held jobs of frames 2 and 3, were dropped for quota and final without a decode, so all 19 held jobs completed with QUOTA, DATA_VALID 0 and HARQ_VALID 0. 109 jobs completed as LATE and the 40 jobs of frames 17 to 21 with INPUT_ERROR, FRAME_REFUSALS read 5, and frames 22 to 24 decoded 623 of their 624 codewords with no overflow. SLOT_DROP_COUNT was zero in every completion. ``top_frames_load_short`` in ``make test`` simulates 172,000 cycles in about 105 CPU seconds. Its run on the revision with the register stages stopped without a result after 1,443 s when the disk filled, so the case has not passed on this revision.

Gate-level netlist
------------------

``make netlist`` runs the synthesized netlists of ``make synth`` in simulation, outside CI. ``NETLIST_DIR`` lists the folders that hold them, each either a run folder of ``make synth`` (``SYNTH_WORK``), where a unit's netlist is ``results/asap7/bancroft/<unit>/1_2_yosys.v``, or a folder of ``<unit>.v`` files. The first folder that holds a unit's netlist is used. The target runs every line of ``dv/netlist/top_runs.txt`` and then starts every unit of ``dv/netlist/control_outputs.txt`` from X, or only the units in ``NETLIST_UNITS``. A run whose netlist is missing fails, and a failure listed in ``dv/known_failures.txt`` is reported without failing the target. The results are in ``build/netlist/summary.txt``.

Netlists in top-level tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A line of ``dv/netlist/top_runs.txt`` names a test of ``dv/tests/top`` and the units that run as netlists. ``dv/netlist/run_top.sh`` builds ``tb_top`` from ``rtl/bnc_top.f`` without those units' own files, together with their netlists, the macro models of ``syn/models.f`` and the standard-cell models of the PDK, read unchanged from ``$FLOW_HOME/platforms/asap7/verilog/stdcell`` (``ASAP7_VERILOG`` names another folder). Every other unit stays RTL with behavioural RAMs. Verilator 5.052 runs the gate primitives of the combinational cells and ignores the specify blocks, which hold zero delays only. The PDK's flip-flops are replaced by those of ``dv/netlist/asap7_flops.v`` (see Flip-flop models). The test then runs through ``dv/run_top.sh`` in a run folder whose ``build/top/obj`` is this build, so its generator, its checks against the model and its post-checks are those of the RTL run.

A netlist keeps the unit's module and port names, and the flow flattens struct and packed-array ports into vectors of the same width and bit order, so it connects to ``bnc_top`` as the RTL does. The build keeps Verilator's width and pin warnings, and any of them on a line of ``rtl/top/bnc_top.sv`` fails the run.

A unit that ``make synth`` maps as a shell (``bnc_scheduler.shell``) is found under ``results/asap7/bancroft/<unit>.shell``, and its black boxes are cells named after their module with ``_abstract`` appended. For each black box the scripts take the module's own netlist from ``NETLIST_DIR`` (``bnc_cw_table`` for the scheduler) and write an adapter module of the cell's name into the run folder, which instantiates that netlist with the same ports. The black box's RTL file leaves the build as well. Its netlist is checked for modules that the RTL still defines, as the unit's is, and a width or pin warning on a line of the shell or of the adapter fails the run. In the start from X a port width warning of Icarus fails the unit. A shell whose black box has several parameter sets fails, because each set would need a netlist of its own.

Testbench monitors read two kinds of names inside units. A register is listed in ``dv/netlist/internal_signals.txt`` (``u_remapper.u_output.cw_r``), and ``dv/netlist/wrapper.py`` renames the unit's netlist to ``<unit>_netlist`` and writes a wrapper with the unit's name and ports that rebuilds the register from the netlist's nets or flip-flops of that name. A missing bit or a width that differs from the RTL type fails the run. The wrapper only reads nets, so the unit behaves as its netlist. A name that no netlist keeps is listed in ``dv/netlist/defines.txt`` with a define, which ``dv/netlist/run_top.sh`` passes to the build of every run in which that unit is a netlist and writes into the run's ``summary.txt``.

=================== ======================== ====================================================================
Unit                Define                   Effect
=================== ======================== ====================================================================
``bnc_detector``    ``BNC_NETLIST_DETECTOR`` The soft checker gets zero for the owner word and the priors, and
                                             ``a_soft_read_not_written``, ``a_soft_prior_published`` and
                                             ``a_soft_aborted_zero`` are not checked. ``a_soft_stop_cycle`` no
                                             longer sees a read of a stopped codeword, only its soft state. The
                                             checker's summary line says ``owner and prior checks off`` and
                                             gives no prior counts, so a test that reads them fails.
``bnc_ldpc_engine`` ``BNC_NETLIST_LDPC``     ``bnc_top_monitor`` leaves out its periodic print of the decoders'
                                             drain state, which checks nothing.
=================== ======================== ====================================================================

The detector needs the define because ``owner_rd_data`` (selected from the owner map's macro outputs) and ``prior`` are combinational, so its flat netlist keeps neither name. Every RTL run keeps all of the soft checker's checks, and ``top_ic`` and ``top_abort_publish_0``, which read priors, passed with them. ``top_small`` was run with both defines on an all-RTL build (a copy of ``dv/netlist/run_top.sh`` with both defines set and no unit as a netlist), and it passed with the checker's summary line as above.

``bnc_top`` sets the ``ENGINE`` parameter of each LDPC engine, which sets the engine bit of its result and done records, and a netlist has no parameter. ``dv/netlist/parameters.txt`` names the netlist of each value: ``bnc_ldpc_engine`` for engine 0, and for engine 1 ``bnc_ldpc_engine.engine1``, the variant of ``syn/config.mk`` that is synthesized with ``ENGINE`` 1. A run that names either of them replaces the engine by a wrapper of the same name and ports, written by ``dv/netlist/parameter_wrapper.py``, which picks by the parameter the netlist of each value that the run names, renamed ``bnc_ldpc_engine_engine<N>``. An engine whose netlist the run does not name keeps its RTL, renamed ``bnc_ldpc_engine_rtl``, and the run's ``summary.txt`` then holds the line ``rtl bnc_ldpc_engine ENGINE <N>``. Only the top module of a netlist is renamed, so both netlists must be flat, and a netlist whose ports differ from those of the other fails the run. ``netlist_ldpc`` runs engine 0 as its netlist and engine 1 as RTL in ``top_small``, whose one codeword is decoded on engine 0. ``netlist_ldpc_pair`` runs both netlists in ``top_multi``.

Flip-flop models
~~~~~~~~~~~~~~~~

The PDK models every flip-flop with a sequential UDP table. Verilator 5.052 turns each edge row of such a table into a clocked block of its own that writes the output with a blocking assignment, and nothing makes a block that reads a flip-flop's output run before the block that writes it. Where the D pin of a flip-flop is the Q pin of another with no gate between them, the flip-flop takes the other's new value whenever the writer runs first, so one edge moves the data through two stages. Pipelines made of delay registers give many such pairs.

``dv/netlist/asap7_flops.v`` holds the plain flip-flops of the library (DFFHQNx1 to DFFHQNx3, DFFHQx4, DFFLQNx1 to DFFLQNx3 and DFFLQx4) with the PDK's names, ports and functions, and their outputs change through nonblocking assignments. ``cell_models verilator`` in ``dv/netlist/netlists.sh`` gives this file in place of the PDK's sequential cells, and ``dv/netlist/run_top.sh`` and ``dv/netlist/reset_random.sh`` use it. A netlist with any other sequential cell (a flip-flop with set or reset, a latch, a clock gate or a scan flip-flop) does not build in Verilator, so its run fails. Every netlist of this revision (see Netlists) and the seven of the earlier run that held the demapper use DFFHQx4 only. ``dv/netlist/reset_x.sh`` keeps the PDK's flip-flops, because the start from X depends on the X rows of their tables, and Icarus ran the demapper's netlist with them without this race (see below).

The demapper's netlist failed ``top_small`` through this race, and its RTL was not changed. In the C++ that Verilator generated for the netlist with the PDK's flip-flops, 296 flip-flops read a flip-flop that had already been written at the same edge. Among them are the codeword fields of each lane from stage 0 to stage 1 and from stage 9 to stage 10 (``meta_r``), the LLR signs (``llr_negative_r``, from ``difference_r`` and ``negative_r``) and the delay line of the reciprocal's mantissa (``mantissa_r``), so the fields and the LLRs of a beat left the lane early and out of step. The probes below, made outside the repository, ran the testbench of ``make unit-detect_demap`` on its generated inputs with the demapper's RTL replaced as listed. The front end is ``1_1_yosys_canonicalize.rtlil`` of the synthesis run, written out as Verilog, and the generic synthesis is Yosys' ``synth`` without ABC from that front end.

======================================= ========= ===================================================
Demapper                                Simulator Result
======================================= ========= ===================================================
RTL                                     Verilator PASS, 5,986 beats compared
Front end of the synthesis run          Verilator PASS
Generic synthesis                       Verilator PASS
Netlist, PDK flip-flops                 Verilator FAIL at the first output beat
Netlist, PDK flip-flops                 Icarus    No mismatch in the first 2,752 beats, after which
                                                  the run was stopped at its 40-minute limit
Netlist, ``dv/netlist/asap7_flops.v``   Verilator PASS, 5,986 beats compared, from the zero
                                                  initial state and from random states (seeds 2, 3)
======================================= ========= ===================================================

The front end and the generic synthesis pass the same test as the RTL, so neither the slang reader nor Yosys' coarse passes changed what this test sees. Icarus also ran the front end and the netlist with the PDK's flip-flops side by side for 300 cycles of beats with no backpressure, and every named flip-flop and every output beat agreed.

Flip-flops fed straight from another flip-flop were counted in the same seven netlists. The demapper has 2,312, the remapper 1,031 and the host 13, and the Gram unit, the channel ring, the symbol store and the soft store have none. The netlists of the other units were not counted.

Start from X
~~~~~~~~~~~~

``dv/netlist/reset_x.sh`` runs each unit's netlist alone in Icarus Verilog 13 with the PDK's cell models, its flip-flops included, and the same macro models. ``dv/netlist/reset_x_tb.py`` writes its testbench from the netlist's ports and the struct types of the unit's RTL ports. Nothing is initialized, so every flip-flop and macro output starts at X. Every input but the clock and reset is held at zero, or at the idle value that ``dv/netlist/idle_inputs.txt`` names for the unit. The ingress idles with ``i_enable`` and ``i_start_room`` high, which is its state between frames, and zero is idle for every other unit. The interface specification samples ``i_rst_n`` on a rising edge and sets no minimum length, so reset is held for one cycle (``+reset_cycles=N`` holds it longer). Every unit registers ``i_rst_n`` once, so its registers take reset at the edge after the first edge with ``i_rst_n`` low (the unit's reset edge), and an output driven from a register is X in the cycle between. The control outputs are therefore checked at every falling edge after the unit's reset edge, up to 256 cycles after reset, and a bit that is X or Z fails the unit. An output marked ``port:`` in the table is a block port that the interface specification holds low from the first cycle of ``i_rst_n`` low, and it is checked from the first edge on.

The control outputs of each unit are listed in ``dv/netlist/control_outputs.txt``. They are the valid, ready and request outputs, the interrupts, the valid bits inside struct outputs, and the outputs that hold reset state: the slot marks, the job and codeword tables, and the host's registers. Data outputs are not checked. The symbol store and the channel ring have data outputs only, so they have nothing to check. The second netlist of the LDPC engine (``bnc_ldpc_engine.engine1``) is checked as ``bnc_ldpc_engine`` with the same outputs, and ``make netlist`` starts it from X after the units.

``dv/netlist/reset_random.sh <unit>`` runs the same testbench in Verilator, with the flip-flops of ``dv/netlist/asap7_flops.v``, from four random two-valued initial states (seeds 1 to 4) and compares the control outputs of the seeds cycle by cycle. It tells a register that reset does not reach from an X that only the gate structure of the netlist keeps.

Because ASAP7 has no flip-flop with a synchronous reset, the flow builds every reset into the logic in front of the D pin, and ABC is free to merge it with the rest of the next-state logic. A register whose own output reaches its next state by two paths can then keep an X through reset in a three-valued simulation, although every two-valued state is cleared. The DMA and the weight ring failed the start from X this way before their RTL was changed:

================== ================== =========================================================================
Unit               Output             Register and cause
================== ================== =========================================================================
bnc_dma            ``o_done_valid``   ``done_valid_r`` of ``u_read`` (``bnc_dma_read``), X from the second cycle
                                      after reset with 1 or 16 cycles of reset. Its next state was an OAI21 of
                                      the inverted register, the set term and a clear term that carried the
                                      reset and was itself ANDed with the register through the done arbiter's
                                      request and grant.
bnc_weight_ring    ``o_wr_ready``     bit 6 of ``used_r``, X after a one-cycle reset while its other bits were
                                      0. The reset gated one term of the bit's next state and not the carry of
                                      the counter's adder, and the carries spread the X to the bits that
                                      ``o_wr_ready`` compares with the ring size.
================== ================== =========================================================================

In both units the register's own output, and the other operands of the logic that the reset must override, are now read only through an AND with ``i_rst_n``. In ``bnc_dma_read`` the hold term, the arbiter request (``o_done_valid``) and the read-data gate take ``done_pending``, which is ``done_valid_r`` masked by the reset. In ``bnc_weight_ring`` the adders of ``used_r`` and ``release_owed_r`` take their own values and the frame pop masked by the reset. Under reset every such input is then 0, so no X of these registers reaches their next state. Out of reset the logic is unchanged, and no reset length was added. ``make unit-dma``, ``make unit-weights_chain``, ``make unit-weights_backsub`` and the top-level tests ``top_small``, ``top_multi``, ``top_harq_retx``, ``top_harq_read_error``, ``top_ic`` and ``top_abort_publish_0`` pass on the changed RTL. The synthesized structure is not fixed by this, so every new netlist of a unit must pass the start from X again.

The ingress failed for another reason. In its netlist of commit 04a2dc4, started with ``i_enable`` high, bit 2 of ``o_ant_tready`` was X in every cycle after reset. An antenna's ready compares its next write word with the reader's word, and the write word depends on the cyclic-prefix length of the running frame configuration (``cfg_r`` of ``bnc_ingress_frame``). That register was loaded only at a frame start and had no reset, so it held X until the first frame, and the gates of antenna 2 did not mask it. The antennas also read it in the cycle that opens the first frame after reset. ``cfg_r`` is now reset to zero, which changes nothing out of reset. ``make unit-front_ingress`` and ``top_small`` pass before and after the change, and the completion record, pass log and write log of ``top_small`` are identical. The ingress synthesized again from commit 47e5438, which has the change, passed the start from X with ``i_enable`` high after one and after 16 cycles of reset.

Netlists
~~~~~~~~

The netlists of this revision's demapper, remapper, ingress and soft store were made by ``make synth`` with ``SYNTH_UNITS`` set to the four, one unit at a time, from commit 2d33d5e, whose ``rtl/`` and ``syn/`` are those of this revision (e48eb7c). The symbol store's and the channel ring's come from one earlier run of ``make synth`` and the weight ring's from another. The files that these three units read are those of this revision, except the assertions of ``bnc_reset_stage``, which do not reach a netlist. The seven netlists use DFFHQx4 as their only flip-flop.

================== ======= ====== ===================================
Unit               Cells   Macros Worst setup slack, slow corner
================== ======= ====== ===================================
``bnc_demapper``   120,462 0      +216 ps after buffering
``bnc_remapper``   70,342  8      +213 ps after buffering
``bnc_ingress``    137,798 26     +221 ps after buffering
``bnc_soft_store`` 12,365  100    +218 ps after buffering
================== ======= ====== ===================================

The netlists of the other units are of earlier revisions, from before every unit gained its reset stage. ``bnc_dma`` and ``bnc_weight_ring`` were made by ``make synth`` with ``SYNTH_UNITS`` set, one unit at a time (``SYNTH_PARALLEL=1``), from the ``rtl/`` and ``syn/`` of commit 5d117d8 in one run, ``bnc_symbol_store``, ``bnc_soft_store``, ``bnc_channel_ring``, ``bnc_remapper``, ``bnc_gram``, ``bnc_host`` and ``bnc_demapper`` in a second, ``bnc_ldpc_engine`` (with ``ENGINE`` 0) in a third and ``bnc_detector`` in a fourth. The rows of earlier revisions under Results ran on these, with the stores' former read latency of 2 cycles. The estimator's bridge was made from commit 2f9ec48, after its set was registered. The LDPC engine's second netlist (``bnc_ldpc_engine.engine1``) was made by ``make synth`` with ``SYNTH_UNITS=bnc_ldpc_engine.engine1`` from commit e5ecb5d, and the back substitution's with rate recovery from commit 89f11bb. The second LDPC netlist has the same 245,551 cells and worst setup slack (+80 ps in the netlist at the slow corner) as the first, and its engine bit is tied high.

The ingress and the scheduler's shell (``bnc_scheduler.shell``, every module kept and ``bnc_cw_table`` a black box) of earlier revisions come from one run of ``make synth`` from commit 04a2dc4, and the ingress was synthesized again from commit 47e5438, after the reset of its ``cfg_r``. The codeword table ``bnc_cw_table`` was synthesized alone from commit 43033da, and rate recovery comes from the run of commit 89f11bb.

Results
~~~~~~~

The figures below come from ``dv/netlist/run_top.sh`` and ``dv/netlist/reset_x.sh``, the two steps of ``make netlist``, run line by line and unit by unit on a machine shared with synthesis, layout and other builds. Times are wall-clock, and Peak is the largest resident memory of the run, which is that of its build.

This revision
^^^^^^^^^^^^^

The top-level runs used the ``rtl/`` and ``dv/`` of commit e48eb7c with the netlists of this revision (see Netlists), the flip-flops of ``dv/netlist/asap7_flops.v``, C++ at ``-O0`` (``TOP_CXX_OPT``) and two compile jobs (``JOBS=2``), at a load of 9 to 12 on eight cores.

================== ========= ====================================== ====== ======= ======= =======
Run                Test      Units as netlists                      Result Build   Run     Peak
================== ========= ====================================== ====== ======= ======= =======
netlist_demap      top_small bnc_demapper                           PASS   416 s   30 s    2.6 GB
netlist_remap      top_small bnc_remapper                           PASS   282 s   33 s    1.6 GB
netlist_front      top_small bnc_ingress, bnc_channel_ring          PASS   570 s   39 s    3.5 GB
netlist_ring       top_small bnc_weight_ring                        PASS   205 s   28 s    1.4 GB
(stores)           top_small bnc_symbol_store, bnc_soft_store,      PASS   164 s   31 s    1.4 GB
                             bnc_channel_ring
================== ========= ====================================== ====== ======= ======= =======

Every run passed every check of ``top_small``, which are the completion record, the register reads (``NOISE_VAR`` among them), the decoded data in memory against the model, the interrupts, the lost-sample counts and the monitors, and the job completed at cycle 13,079 in each. In ``netlist_remap`` the soft checker read the codeword of the remapper's output stage through the wrapper. The stores' row is ``netlist_stores`` without ``bnc_dma``, run as ``dv/netlist/run_top.sh netlist_stores3 top_small bnc_symbol_store bnc_soft_store bnc_channel_ring``, because the DMA's netlist that was synthesized beside this revision's comes from RTL that differs from that of commit e48eb7c.

The ingress's netlist reads the model's ``NOISE_VAR``. Its netlist of commit 47e5438 read it 0.015 % low, because Yosys with ``read_slang`` extends a one-bit select of a signed function argument inside a cast as signed, so the scaled FFT stages (``finish()`` of ``bnc_fft_stage``) subtracted their rounding bit where the RTL adds it. The RTL writes that increment as ``sum_t'({1'b0, value[1]})``, which both read alike. A scan of every function in ``rtl/`` for a cast of, or arithmetic on, a select of one of its arguments found no other such use, and casts of selects outside functions were not examined.

======================== ================ ======== ====================================
Unit                     Control outputs  Result   Time (Icarus build and 257 cycles)
======================== ================ ======== ====================================
bnc_symbol_store         none             none
bnc_soft_store           1                PASS     2 s
bnc_weight_ring          2                PASS     11 s
bnc_channel_ring         none             none
bnc_remapper             3                PASS     12 s
bnc_demapper             2                PASS     21 s
bnc_ingress              6                PASS     30 s
======================== ================ ======== ====================================

These five units leave reset with every listed output known after one cycle of reset, and the ingress and the weight ring also after 16 cycles. The first start from X checked every output from the first edge with ``i_rst_n`` low, as the testbench did before the reset was registered in each unit. The soft store, the demapper and the remapper passed it, because their handshake outputs are gated by a reset copy of their own. The ingress (``o_event.valid``, ``o_pilot_valid``, ``o_store_valid`` and ``o_slot_marks``) and the weight ring (``o_progress.valid``) failed it, with X in the cycle before the unit's reset edge only, because the RTL drives these outputs from registers that the registered reset clears one edge later. The testbench now waits for the unit's reset edge except at block ports (see Start from X). The same testbench with ``i_rst_n`` never asserted fails the weight ring with 256 X values on each of its two outputs.

Earlier revisions
^^^^^^^^^^^^^^^^^

The rows below ran on the netlists of earlier revisions (see Netlists), with the stores' former read latency of 2 cycles. The builds used C++ at ``-O0`` and one compile job each, except ``netlist_scheduler``, ``netlist_rate``, ``netlist_detector`` and ``netlist_ldpc``, which used two, at a load of 13 to 22 on eight cores.

================== ========= ====================================== ====== ======= ======= =======
Run                Test      Units as netlists                      Result Build   Run     Peak
================== ========= ====================================== ====== ======= ======= =======
netlist_small      top_small bnc_dma, bnc_symbol_store,             PASS   2418 s  180 s   4.0 GB
                             bnc_soft_store, bnc_weight_ring,
                             bnc_remapper, bnc_channel_ring
netlist_gram       top_small bnc_gram                               PASS   1307 s  301 s   2.7 GB
netlist_host       top_small bnc_host                               PASS   662 s   162 s   1.9 GB
netlist_detector   top_small bnc_detector                           FAIL   2569 s  1810 s  4.8 GB
netlist_detector   top_small bnc_detector (new flip-flops)          PASS   1921 s  31 s
netlist_ldpc       top_small bnc_ldpc_engine (engine 0)             FAIL   4775 s  739 s   6.2 GB
================== ========= ====================================== ====== ======= ======= =======

``netlist_small``, ``netlist_gram`` and ``netlist_host`` passed every check of ``top_small`` with the PDK's flip-flops, before ``dv/netlist/asap7_flops.v`` replaced them (see Flip-flop models). In an earlier run from the netlists of b773b29, a copy of the symbol store's netlist in which the flip-flop of bit 15 of ``o_rd_data`` (the sign of antenna 0's I value) took the next value of bit 47 (antenna 1's) made ``top_small`` fail at the job's completion record, which differed from the model's, so the netlist is what the test exercises. ``netlist_host`` was started again with the new flip-flops and did not build, because the host's RTL has gained a port (``i_start_room``) since the host's netlist of 5d117d8 was made. ``netlist_small`` and ``netlist_gram`` were not run again.

``netlist_scheduler`` did not finish. Its build read the shell and the codeword table's netlist, 482,346 cells in all, and after 75 minutes in Verilator's front end at 4.8 GB it was stopped by the machine's out-of-memory handler while a layout run took 7 GB. It had passed elaboration and width checking with no width or pin warning at ``bnc_top``, the shell or the codeword table's adapter, and the Icarus build of the start from X gave no port width warning either. There is no test result for the scheduler as a netlist.

``netlist_rate`` did not finish either. Its build of rate recovery's hierarchical netlist was still in Verilator's front end after 70 minutes at 3.2 GB and was stopped there, so there is no test result for rate recovery as a netlist.

``netlist_detector`` failed with the PDK's flip-flops: the detector's netlist finished no sweep, so the job never completed. In the RTL run the sweep of the first data symbol ends at cycle 11,337 and the completion is written at 12,902, and the netlist run had the same frame events up to the frame end at 11,658 but no sweep done by cycle 53,248, where it was stopped after 1,810 s. The testbench's watchdog then counted the host's register reads as progress, so only the 3,000 s limit of ``dv/run_top.sh`` would have ended it (it no longer counts them, see the start of this document). Run again with the flip-flops of ``dv/netlist/asap7_flops.v``, the same netlist passed ``top_small`` (build 1921 s, run 31 s), on the RTL of commit 990fe3a, whose stores still had the read latency of 2 cycles for which the detector's netlist was made. The failure was therefore the flip-flop models' artefact. The netlist predates the detector's longer read pipeline, so the detector has no netlist of this revision.

``netlist_ldpc`` fails. Engine 0's netlist returns no result for the job's one codeword. The scheduler events up to the decode command to engine 0 at cycle 12,080 are those of the RTL run, in which the result follows at cycle 12,454, and the netlist run had none by cycle 28,672, where it was stopped after 739 s. Engine 1 stayed RTL and idle. The netlist leaves reset with its control outputs known. The run used the PDK's flip-flops, whose race made the demapper's and the detector's netlists fail, and it was not repeated with those of ``dv/netlist/asap7_flops.v``. The cause has not been found. The run is listed in ``dv/known_failures.txt``.

============================ ================ ======== ==========================================
Unit                         Control outputs  Result   Time (Icarus build and 257 cycles)
============================ ================ ======== ==========================================
bnc_dma                      10               PASS     8 s
bnc_gram                     4                PASS     41 s
bnc_host                     21               PASS     31 s
bnc_ldpc_engine              7                PASS     87 s
bnc_ldpc_engine.engine1      7                PASS     121 s
bnc_detector                 8                PASS     46 s
bnc_backsub                  3                PASS     298 s (4.4 GB)
bnc_chest_bridge             3                PASS     50 s, netlist of 2f9ec48
bnc_scheduler                13               PASS     295 s (4.8 GB), shell of 04a2dc4, table of 43033da
bnc_rate_recovery            9                PASS     298 s (3.1 GB), netlist of 89f11bb
============================ ================ ======== ==========================================

These netlists of earlier revisions left reset with every listed output known after one cycle of reset. They predate the registered reset of each unit, so the check then started at the first edge with ``i_rst_n`` low, which was their reset edge. The DMA also passed with 16 cycles of reset, and ``dv/netlist/reset_random.sh`` passed for the DMA and the weight ring of 5d117d8 (four seeds give the same control outputs in every cycle from the reset edge on). Those two runs used the PDK's flip-flops and were not repeated with those of ``dv/netlist/asap7_flops.v``. With those flip-flops, ``dv/netlist/reset_random.sh`` passed for the demapper's earlier netlist (seeds 1 to 4, 244 s build, 2.3 GB peak).

Not run
~~~~~~~

``make netlist`` has not been run as a whole, and these parts of it have not been run on this revision:

* ``netlist_stores`` as listed and ``netlist_small``, because both hold ``bnc_dma``. The netlists of ``bnc_dma``, ``bnc_host`` and ``bnc_ldpc_engine`` that were synthesized beside this revision's come from RTL that differs from that of commit e48eb7c, so they were not used.
* ``netlist_gram``, ``netlist_host``, ``netlist_detector``, ``netlist_ldpc``, ``netlist_rate`` and ``netlist_scheduler``, and the start from X of these units, the DMA, the back substitution and the estimator's bridge, because none of them has a netlist of this revision's sources here. Their rows above are of earlier revisions, on which the builds of ``netlist_rate`` and ``netlist_scheduler`` did not finish.
* ``dv/netlist/reset_random.sh`` on any netlist of this revision.
* ``netlist_qr`` and ``netlist_chest``, and the start from X of the QR and of the estimator and its parts, because no netlist of either unit has been run. The QR's synthesis takes about three and a half hours and the estimator's four parts about three hours together.
* ``netlist_backsub``, whose netlist of an earlier revision came too late for a top-level build. It is 51 MB, and the detector's netlist of 30 MB took 2,569 s to build.
* ``netlist_ldpc_pair``, the only run with the second LDPC netlist in a top-level test. Engine 1 has run as a netlist only in the start from X, on an earlier revision.

Requirements not yet covered
----------------------------

The following have no test yet, because the logic they need is not built or the run has not been written: the Murphi counterexamples of the soft-symbol protocol as top-level directed tests (they are directed tests at the unit level), a HARQ retransmission whose first transmission fails for noise rather than for its CRC polynomial, a coverage run of the complete suite (see Coverage below), the scheduler-wide formal tasks in CI (only the unit proofs of the scheduler, the ownership check bounded to depth 6 and the wrapper's random run are there), and a finished induction for the ownership of codeword indices (``doc/formal.rst``, Codeword ownership). The pass, fairness, isolation and load tests exist, and those that fail on the design as it stands are listed with their reasons in ``dv/known_failures.txt``.

Continuous integration
----------------------

``.ci/run`` installs its tools, then starts ``make elab`` and ``make lint`` in the background and runs ``make test``. When the tests end, ``make coverage`` and ``make formal-ci`` start in the background and ``make mutants`` runs beside them. It exports ``COVERAGE=1``, so the tests are built with coverage once, the coverage stage only reports from their files, and the mutant builds share objects with the instrumented unit builds in ccache. Elab is one single-threaded Yosys process, so it starts first to stay off the end of the run. The proofs wait for the mutant stage, where fewer jobs compete with them than in the test stage, because every proof has a wall-clock limit (300 s in CI). Every stage runs to the end, its log is kept in ``build/ci_<stage>.log`` with its result and wall time in ``build/ci_<stage>.result``, and the run fails if any stage failed.

Every step (a generator, a build, a simulation, a check, the model self-tests, a mutant, and each stage as a whole) appends one line to ``build/steps.log`` with its label, wall time, user and system CPU seconds and peak memory in kilobytes, taken with ``/usr/bin/time``. ``.ci/run`` ends with the wall time and CPU seconds of each stage and their total, and then the CPU seconds of each kind of step. A stage's CPU time includes that of every process it started.

Each stage was made to fail once on a copy of the tree with a planted fault, never in the product: a narrowed assignment in ``bnc_skid`` (lint, Verilator ``WIDTHEXPAND``), the same module with the default assignment of ``load_skid`` removed, which Yosys reports as a combinational loop (elab), a skid flag set where it is cleared (test, ``make test UNIT_TESTS=lib_fifo`` with no top-level tests listed), a coverage list without top-level data (coverage), an added mutant row that swaps the operands of an AND (mutants, reported as an unlisted survivor), and ``o_done`` of ``bnc_drr`` tied low (formal, ``formal/run.sh drr_prove``). Each of these runs failed: lint on four ``WIDTHEXPAND`` warnings, elab on six problems in ``check -assert``, test with ``lib_fifo`` failing its skid assertion, coverage on the missing top-level data, mutants on the unlisted survivor, and the proof in its base case.

``make lint`` also runs ``dv/check_interface.py``, which compares the interface specification with the RTL and with ``sw/bnc_regs.h``. It reads the register map, the user table, the descriptor, completion and code table layouts, the ERR_STATUS bits, the STATUS, INVALID_REASON and RESULT codes and the error counts of the specification, the register constants and layout functions of the packages, the address decode, read multiplexer, write decode and reset branches of ``bnc_host`` and of the units it instantiates, and every define of the header. It fails on every offset, bit range, access type, reset value, code, name or define that one of the three lacks or gives differently, and on a table, an RTL construct or a define that it cannot read. The reset values of STATUS, CODE_STATUS, JOB_LEVEL and COMPL_ENTRY0 to COMPL_ENTRY7, which the host forms from combinational state, are not traced to a flip-flop and not compared, and the script names them in its output. Copies with the CTRL offset changed in the specification, in ``bnc_pkg`` or in the header, with one completion, descriptor or code table field moved by one bit, with the Completion records table renamed, and with an extra define in the header each failed it.

Scheduling
~~~~~~~~~~

``JOBS`` sets the number of cores and defaults to ``nproc``, which follows ``taskset``. ``dv/run_tests.sh`` and ``dv/mutants/run.sh`` run one job per core, but no more than one per 1.5 GB of available memory at their start, and each unit build in their pools compiles with one process (``VERILATOR_JOBS=1``). The shared top-level build starts first, beside the pool, with ``JOBS`` compilers, because every top-level test waits for it. The pools take first the jobs that took the most CPU time in CI: the unit tests of the scheduler, the ingress, the host and the longer estimator cases, then the remaining unit tests, then ``top_slot_reuse``, ``top_quota_admission``, the three frame-record tests and the other long top-level tests ahead of the rest, and in the mutant stage the rows of the scheduler and the ingress.

A mutant's run copies the generated inputs of its unit's own run (listed in ``gen.files`` in the unit's build folder) instead of running the generator again, unless a Python source under ``dv/`` is newer than that list.

A C++ compile of the generated model peaks at about 650 MB, the instrumented top-level build at 1.7 GB, and ``make elab`` at 3 GB. On two cores the pool, the top-level build and elab are expected to need about 7 GB together.

C++ optimization
~~~~~~~~~~~~~~~~

Unit models are compiled at ``-O0`` (``UNIT_CXX_OPT``), because a unit test's build costs far more CPU time than its run. The top-level model keeps Verilator's ``-Os`` (``TOP_CXX_OPT``), because its simulations run about ten times slower at ``-O0``, which would cost far more than the 530 s that ``-O0`` saves on its build. The Verilator runtime library is compiled at ``-Os`` in both.

ccache keeps every compiled object of the generated model under ``build/ccache``. A mutant's copy is built with the same flags and relative paths as its unit test, so only the files that hold the mutated line are compiled again. Verilator would join its C++ files into one per compile job (one in all for a unit build in the pool), which would leave nothing to reuse, so every build passes ``--output-groups 0``. For the ``detect_pass`` row M41 the build took 10.5 s of CPU time against 48 s for the first build of the unit (12 of its 14 objects came from the cache).

Verilator builds its precompiled header twice, once with the flags of the fast files and once with those of the slow ones. A unit build passes ``-O0`` for both, so the two compiles are the same and, when the build runs with one compiler as in the pools, ccache gives the second one (about 6 s of CPU time for an estimator testbench).

Run times
~~~~~~~~~

The figures below come from ``build/steps.log`` of the ``.ci/run`` of commit ``4045425``, made on a clean clone with an empty HOME (``env -i PATH=$PATH HOME= taskset -c 0-5 .ci/run``) on six cores of this machine while the two-core run below used the other two. It passed every stage in 15 min 3 s and 5,134 CPU seconds.

=================================== =============== ======================================
Kind of step                        CPU seconds     Largest single steps
=================================== =============== ======================================
top-level simulations               1,244           ``top_slot_reuse`` 121, ``top_frames_full_repeat`` 47
unit builds                         1,043           scheduler 171, host 94
top-level build                     955             one build, instrumented, ``-Os``
mutants                             823             M54 (scheduler) 164, M06 121
unit runs                           370             ``lib_recip`` 83, ``front_ingress`` 51, scheduler 41
formal-ci                           247             ``drr_prove`` 20 s of wall time
top-level generators                164             ``top_quota_admission`` 37
elab                                113             one Yosys process
unit generators                     67              ldpc 19
model self-tests                    34
lint                                30
top-level checks                    26
=================================== =============== ======================================

=================== =============== =============== ======================================
Stage               Wall time       CPU seconds     Result
=================== =============== =============== ======================================
lint                49 s            30              passed
elab                197 s           113             passed
test                702 s           3,911           101 passed, 0 failed, 1 known failure
coverage            10 s            6               passed, 97.5 % of lines, 96.1 % of
                                                    branches, 136 of 136 cover points
formal-ci           188 s           247             passed
mutants             189 s           828             42 run, 37 killed, 5 survivors listed
whole run           15 min 3 s      5,134           passed
=================== =============== =============== ======================================

Lint and elab ran beside the test stage, and coverage and formal-ci beside the mutants. Every testbench is built once, instrumented, and the coverage stage only merges files. The same run on all eight cores of a quiet machine, on a clean clone of commit ``4a99043``, passed every stage in 13 min 30 s and 5,741 CPU seconds (lint 44 s, elab 226 s, test 633 s, coverage 9 s, mutants 135 s and formal-ci 163 s of wall time). An earlier eight-core run of commit ``9e546ac`` took 12 min 37 s and failed test and coverage on ``top_err_channel_lost``, whose stimulus was changed after it.

The same run restricted to two cores (``taskset -c 6,7``), on a clean clone of commit ``9e546ac`` beside the six-core run, a ``make load`` run and a synthesis, took 44 min 25 s and 5,240 CPU seconds: lint 99 s, elab 307 s, test 2,115 s, coverage 15 s, formal-ci 290 s and mutants 537 s of wall time. Every stage passed except test and coverage, which failed on ``top_err_channel_lost`` as the eight-core run of that commit did.

Elab was measured apart with ``yosys -t`` on this revision: 213 CPU seconds and 3.0 GB at its peak, of which the slang frontend took 40 %, ``proc`` 16 %, ``opt_clean`` 17 % and ``check`` 27 % of the wall time. Reading the design with ``--best-effort-hierarchy`` and flattening it before the same checks took 290 CPU seconds and 3.7 GB, so elab keeps the flat read. It runs beside the test stage from the start and is not on the critical path of the run.

Scheduler unit test
~~~~~~~~~~~~~~~~~~~

The scheduler's unit test had become the longest job of CI at about 1,100 s of wall time with coverage. Its cost is the run, not the build. Every cycle evaluates the scheduler's combinational logic over the 512-entry codeword table, which a profile at ``-O0`` showed in both the active and the nonblocking region, and at ``-O0`` each loop step of that logic calls into the Verilator runtime (signed compares and sign extensions took about 30 % of the profile). Coverage instrumentation made the run 1.8 times longer. The testbench's file list therefore compiles the per-cycle C++ at ``-O1`` (``OPT_FAST``, which wins over the unit default) and leaves the cold files, which hold the coverage points' setup, unoptimized. Verilator inlines every task of the main sequence into one function, 8 MB of C++ that took more than 400 s of CPU time at ``-O1`` alone, so each section runs in an initial process of its own, in turn, and the largest file is now 1.6 MB. The section on codeword indices waited 20,000 idle cycles for its first frame to complete and now waits for the completions, so a run simulates about 80,000 cycles instead of 98,000. No check, section or cover point was removed.

The figures are for seed 1 of ``dv/run_unit.sh scheduler`` with ``VERILATOR_JOBS=2``, on this machine at a load average of 31 to 36, wall time and CPU time (user and system) in seconds. The plain build before the change came mostly from the compiler cache, and three uncached plain builds of that revision took 170 to 185 s of CPU time.

============================== =================== ===================
Step                           Before              After
============================== =================== ===================
build with coverage            407 wall, 265 CPU   420 wall, 396 CPU
run with coverage              1,341 wall, 801 CPU 118 wall, 111 CPU
build, ``COVERAGE=0``          48 wall, 28 CPU     218 wall, 236 CPU
run, ``COVERAGE=0``            832 wall, 454 CPU   59 wall, 58 CPU
============================== =================== ===================

With ``+section=NAME`` every section runs alone from reset in a process of its own, so the sections could also run in parallel from one build. The test runner starts one process per unit test and does not do that.

Coverage
--------

``make test`` builds every unit testbench and the top-level testbench with Verilator line coverage (which also gives the branch points) and user cover points, unless it is called with ``COVERAGE=0``. The instrumented builds sit beside the plain ones (``obj_cov`` instead of ``obj``), and every test that reaches its end writes ``coverage.dat`` in its build folder. ``dv/run_tests.sh`` then lists every test of the run with its result and coverage file in ``build/coverage/tests.txt``. ``make coverage`` runs no test. It merges the files of that list with ``verilator_coverage`` into ``build/coverage/merged.dat``, prints a table per RTL file and the cover points from ``dv/coverage/report.py`` and writes annotated sources to ``build/coverage/annotated``. CI calls ``make test`` and then ``make coverage``, so the suite runs once.

``make coverage`` fails when there is no list (``make test`` has not run with coverage), when a test that passed left no coverage file, when no data came from the top-level build, when line or branch coverage of the RTL is below 90 %, when a cover point is missed or is missing from the plan, or when an exclusion has no reason. A test that fails or times out writes no coverage file. The report names it, and its coverage is not counted, so a failing test can only lower the figures.

Points are counted by source location, merged over parameter sets and testbenches. A line counts as covered when every line point that spans it was reached. Verilator places line points in procedural blocks only, so a continuous assignment has no line, but the arms of its ``?:`` count as branches. The branches are the arms of every ``if``, ``case`` and ``?:``, including the implicit ``else`` of an ``if`` without one. Expression coverage has no target and is not collected, because it was the larger part of the instrumentation's cost (see Cost of the instrumented suite).

Exclusions are ``coverage_off`` rules in ``dv/coverage/coverage.vlt``, each group under a comment that gives its reason. The testbench, bus-functional models and monitors are excluded, and so are the three generated constant tables (``bnc_sincos_table``, ``bnc_chest_deficit`` and ``bnc_recip_seed``), whose case arms are table entries rather than logic. No RTL line is excluded otherwise. The functions of ``bnc_qr`` that check the rotation schedule at elaboration never run in simulation and are counted as missed lines and branches.

Measured coverage
~~~~~~~~~~~~~~~~~

The figures below come from the ``.ci/run`` of commit ``4045425`` on six cores (see Run times), whose ``make test`` wrote the coverage files of 100 of its 101 tests (``front_chest_spread``, a known failure, writes none). ``make coverage`` passed.

=============== ===================== =====================
Coverage        Covered               Share
=============== ===================== =====================
Lines           3,640 of 3,734        97.5 %
Branches        2,850 of 2,965        96.1 %
Cover points    136 of 136            100 %
=============== ===================== =====================

The largest gaps by uncovered line and branch points are ``bnc_qr`` (28, most of them in the elaboration-time schedule functions), ``bnc_gram`` (9), ``bnc_drr`` and ``bnc_demap_lane`` (8 each) and ``bnc_job_check`` (6). The report lists every gap with the lines of its missed points, and the annotated sources mark every one.

Cost of the instrumented suite
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cost was measured on a sample at ``JOBS=2`` while the 8-core machine carried a load average of 20 to 35 from other work, so the CPU times (user and system, from ``/usr/bin/time``) are the figures to compare. Unit builds were made at ``-O0`` with one compiler and without ccache, and top-level simulations ran from an ``-Os`` build.

=================================== ================ ================= =======
Step                                Plain            Instrumented      Ratio
=================================== ================ ================= =======
unit builds (lib_fifo,              236.8 s          304.5 s           1.29
detect_demap, host)
unit runs (the same three)          6.0 s            12.4 s            2.07
top-level build, ``-Os``            958 s            at least 1,612 s  1.7
top-level simulations (12 tests)    376 s            646 s             1.72
=================================== ================ ================= =======

The plain top-level build is that of another worktree at the same RTL and testbench, and the plain simulations ran on its binary. The instrumented top-level build was restarted after a first attempt was stopped, and ccache then supplied the objects that the first attempt had compiled, so its figure leaves those out. The instrumented build holds 1.7 GB at its peak against 0.8 GB. The 12 simulations are eight of the new tests (the first version of top_err_stages among them) and top_small, top_err_abort, top_iso_window and top_dead, and their ratios range from 1.58 to 2.17.

These builds also held expression coverage, which the suite no longer collects. A top-level coverage file of the previous revision held 17,225 expression points against 2,435 line, 4,210 branch and 134 cover points, and without ``--coverage-expr`` Verilator writes 80 MB of C++ for the top-level model instead of 117 MB (121 files instead of 147). One unit was measured in all three forms, built at ``-O0`` with one compiler and without ccache, while the host carried a load average of 30 to 40:

=================================== ================ ================= =================
``lib_recip``                       Plain            Lines, branches   With expressions
                                                     and cover points
=================================== ================ ================= =================
build                               45.1 s           57.0 s            58.7 s
run                                 99.6 s           105.0 s           128.3 s
=================================== ================ ================= =================

Its line and branch points and their counts are the same with and without expression coverage. Running the suite twice, plain for ``make test`` and instrumented for ``make coverage``, would cost a second build of every testbench and a second run of every test, far more than the instrumentation. A mutant's build is instrumented as well, so ccache gives it the objects of its unit's test build: rebuilding ``detect_demap`` after its mutant M12 took 10.7 s of CPU time against 57.8 s without the cache.

Cover points
~~~~~~~~~~~~

The cover points are kept in ``bnc_cover`` (``dv/tb/bnc_cover.sv``), which is bound into ``bnc_top`` in the top-level testbench and sees only the ports of the block. It rebuilds what it needs from the traffic. Register writes give the pending and armed frame configuration, each pushed descriptor by TAG and the code table headers, register reads give ERR_STATUS, the levels and every completion record read in order from COMPL_ENTRY0 to COMPL_ENTRY7, and the memory port gives the bursts of each job's buffers and every response. A frame starts when antenna 0 offers a sample with TUSER while CTRL.ENABLE is 1 and a configuration is armed, and ends when its (D + 1)(N + CP_LEN) samples have been offered. The sample counts whether ``o_ant_tready`` takes it or not, because the source ignores TREADY. In ``top_err_overflow`` the TUSER sample of the frame with nothing armed is offered while ``o_ant_tready`` of antenna 0 is low, and the block still counts the frame in FRAME_DROPS. Single events are ``cover property`` statements and the others are covergroup bins sampled by the module, so that ``--coverage-user`` writes both to the coverage data file. ``dv/coverage/report.py`` reads the table below, lists every bin of every row with its count from the merged data, and fails when one is missing from the data or was never hit, or when the data holds a point that the table does not name.

A job counts as admitted when its completion has a STATUS other than INVALID or LATE, and as decoded when it is admitted and PASSES is nonzero. The stage of an abort is taken when its JOB_ABORT write is accepted, against the start and end of the job's frame and its first decoded-data burst. The stage of a watchdog is taken from the DONE_TIME of the completion, against the start and end of the frame.

.. list-table::
   :header-rows: 1
   :widths: 22 26 28 10 14

   * - Point
     - Bins
     - Event
     - Sampled at
     - Test
   * - ``cg_frame.cp_size``
     - ``n512`` ``n1024`` ``n2048``
     - FFT_SIZE of a frame that started
     - frame start
     - top_small, top_multi, top_full
   * - ``cg_frame.cp_layers``
     - ``l1`` ``l2`` ``l3`` ``l4``
     - NUM_LAYERS of a frame that started
     - frame start
     - top_small, top_corner_zero_element, top_corner_dead_antenna, top_full
   * - ``cg_frame.cp_symbols``
     - ``d1`` ``d2_12`` ``d13``
     - NUM_SYMBOLS of 1, 2 to 12 and 13
     - frame start
     - top_corner_fft_change, top_small, top_err_overflow
   * - ``cg_frame.x_size_layers``
     - ``n512_x_l1`` ``n512_x_l2`` ``n512_x_l3`` ``n512_x_l4`` ``n1024_x_l1`` ``n1024_x_l2`` ``n1024_x_l3`` ``n1024_x_l4`` ``n2048_x_l1`` ``n2048_x_l2`` ``n2048_x_l3`` ``n2048_x_l4``
     - every FFT size with every layer count
     - frame start
     - top_small, top_corner_zero_element, top_corner_dead_antenna, top_ic, top_err_overflow, top_multi, top_corner_fft_change, top_release, top_full, top_modes_sizes
   * - ``c_fft_change_down``
     - 
     - a smaller FFT size than the previous frame, starting within one symbol period of its end
     - frame start
     - top_corner_fft_change
   * - ``c_fft_change_up``
     - 
     - the same with a larger FFT size
     - frame start
     - top_corner_fft_change
   * - ``c_frame_dropped``
     - 
     - a sample with TUSER accepted while nothing is armed
     - antenna 0
     - top_err_overflow
   * - ``c_frame_cut``
     - 
     - a sample with TUSER accepted before the current frame's samples have all been offered
     - antenna 0
     - top_err_cut
   * - ``c_input_overflow``
     - 
     - a sample offered inside a frame while ``o_ant_tready`` is low
     - antennas
     - top_err_overflow
   * - ``c_dead_antenna``
     - 
     - a frame in which one to three antennas deliver only zero samples
     - frame end
     - top_corner_dead_antenna
   * - ``cg_job.cp_modulation``
     - ``qpsk`` ``qam16`` ``qam64`` ``qam256``
     - MODULATION of a decoded job
     - completion
     - top_small, top_ic, top_full, top_modes_sizes
   * - ``cg_job.cp_layers``
     - ``l1`` ``l2`` ``l3`` ``l4``
     - layers in LAYER_MASK of a decoded job
     - completion
     - top_small, top_err_overlap, top_full, top_modes_sizes
   * - ``cg_job.cp_ranges``
     - ``r1`` ``r2`` ``r3`` ``r4``
     - subcarrier ranges (LAST_RANGE + 1) of a decoded job
     - completion
     - top_small, top_multi, top_err_reasons
   * - ``cg_job.cp_extra_passes``
     - ``first_only`` ``one`` ``several``
     - EXTRA_PASSES of 0, 1 and 2 or more in a decoded job
     - completion
     - top_small, top_ic, top_dead
   * - ``cg_harq.cp_transmission``
     - ``new_data`` ``combined_rv0`` ``combined_rv1`` ``combined_rv2`` ``combined_rv3``
     - a decoded job with NEW_DATA 1, or with NEW_DATA 0 whose HARQ input was read with no read error, by RV
     - completion
     - top_small, top_harq_retx, top_harq_rv
   * - ``cg_users.cp_users``
     - ``one`` ``two_to_four`` ``five_to_fifteen`` ``sixteen``
     - admitted jobs of one frame so far, counted at each of its completions
     - completion
     - top_small, top_multi, top_load_short, top_users_sixteen
   * - ``cg_allocation.cp_edge``
     - ``lower_guard`` ``upper_guard`` ``across_dc``
     - a range of a decoded job that starts at subcarrier 0, ends at K - 1 or spans K/2
     - completion
     - top_small
   * - ``cg_status.cp_status``
     - ``ok`` ``decode_fail`` ``invalid`` ``late`` ``input_error`` ``quota`` ``window`` ``axi_error`` ``watchdog`` ``abort``
     - STATUS of a completion
     - completion
     - top_small, top_err_decode_fail, top_err_ranges, top_err_binding, top_err_overflow, top_err_quota, top_err_window_dma, top_err_axi_write, top_err_watchdog, top_err_abort
   * - ``cg_reason.cp_reason``
     - ``user`` ``code`` ``layers`` ``ranges`` ``overlap`` ``capacity`` ``length`` ``window`` ``harq`` ``passes`` ``budget`` ``duplicate`` ``count`` ``e_range`` ``grid``
     - INVALID_REASON of an INVALID completion
     - completion
     - top_regs_map, top_err_ranges, top_err_overlap, top_err_window, top_harq_window, top_err_budget, top_err_e_range, top_err_reasons
   * - ``cg_flag.cp_flag``
     - ``input_error`` ``overflow_count`` ``drop_count`` ``window_count`` ``read_error`` ``write_error`` ``harq_invalid`` ``data_invalid`` ``partial_decode``
     - INPUT_ERROR set, a nonzero count, HARQ_VALID or DATA_VALID 0 in an admitted job, or DECODE_FAIL and CRC_PASS both nonzero
     - completion
     - top_err_overflow, top_err_quota, top_err_window_dma, top_harq_read_error, top_err_axi_write, top_err_abort, top_err_watchdog
   * - ``cg_watchdog.cp_stage``
     - ``before_frame`` ``during_symbols`` ``after_symbols``
     - DONE_TIME of a WATCHDOG completion before its frame starts, while its symbols arrive, or after them
     - completion
     - top_err_stages, top_err_watchdog, top_iso_watchdog
   * - ``cg_abort.cp_stage``
     - ``before_frame`` ``during_symbols`` ``after_symbols`` ``after_data`` ``after_completion`` ``no_job``
     - JOB_ABORT of a pushed job before its frame starts, while its symbols arrive, after them, after its first decoded-data burst, after its completion was read, or of a TAG never pushed
     - host write
     - top_err_stages, top_err_abort, top_err_abort_decode, top_regs_map
   * - ``cg_err_status.cp_bit``
     - ``commit_invalid`` ``commit_refused`` ``job_overflow`` ``compl_underflow`` ``abort_miss`` ``code_write_dropped`` ``code_refused`` ``frame_drop`` ``frame_cut`` ``overflow`` ``channel_lost`` ``frame_refused``
     - each ERR_STATUS bit read as 1
     - host read
     - top_regs_map, top_regs_shadow, top_err_overflow, top_err_cut, top_err_channel_lost, top_frames_full
   * - ``c_commit_invalid``
     - 
     - FRAME_COMMIT with a pending configuration that breaks a rule of the frame configuration
     - host write
     - top_regs_map
   * - ``c_commit_replaced``
     - 
     - valid FRAME_COMMIT while a configuration is armed
     - host write
     - top_regs_shadow
   * - ``c_job_queue_full``
     - 
     - JOB_LEVEL read as 16 or STATUS.JOB_FULL read as 1
     - host read
     - top_regs_map
   * - ``c_compl_ring_full``
     - 
     - COMPL_LEVEL read as 32 or STATUS.COMPL_FULL read as 1
     - host read
     - top_regs_map
   * - ``c_compl_ring_empty``
     - 
     - COMPL_LEVEL read as 0 after a completion was read
     - host read
     - top_small
   * - ``c_records_full``
     - 
     - STATUS.RECORDS_FULL read as 1
     - host read
     - top_frames_full
   * - ``c_host_write_slverr``
     - 
     - a host write answered SLVERR
     - host port
     - top_regs_map
   * - ``c_host_read_slverr``
     - 
     - a host read answered SLVERR
     - host port
     - top_regs_map
   * - ``c_irq_completion``
     - 
     - ``o_irq_completion`` rises
     - interrupts
     - top_err_decode_fail
   * - ``c_irq_error``
     - 
     - ``o_irq_error`` rises
     - interrupts
     - top_regs_map
   * - ``c_irq_frame``
     - 
     - ``o_irq_frame`` rises
     - interrupts
     - top_err_overflow
   * - ``cg_axi_error.cp_kind``
     - ``data_write`` ``harq_write`` ``harq_read``
     - a response error on a decoded-data write (ID 0 or 1), a HARQ write (ID 2) or a read
     - memory port
     - top_err_axi_write, top_harq_read_error, top_harq_write_error
   * - ``c_mem_aw_backpressure``
     - 
     - AWVALID held while AWREADY is low
     - memory port
     - top_corner_zero_element
   * - ``c_mem_w_backpressure``
     - 
     - WVALID held while WREADY is low
     - memory port
     - top_small
   * - ``c_mem_ar_backpressure``
     - 
     - ARVALID held while ARREADY is low
     - memory port
     - top_harq_retx
   * - ``c_mem_write_limit``
     - 
     - a write burst accepted that makes 8 open on its ID
     - memory port
     - top_mem_limits
   * - ``c_mem_read_limit``
     - 
     - a read burst accepted that makes 8 open
     - memory port
     - top_mem_limits
   * - ``c_mem_split_4k``
     - 
     - a burst of fewer than 16 beats ending at a 4 KB boundary, followed on its ID by a burst from that boundary
     - memory port
     - top_full
   * - ``c_reset_bursts_open``
     - 
     - reset asserted with a memory burst open
     - reset
     - top_reset_traffic
   * - ``c_reset_samples``
     - 
     - reset asserted while antenna samples arrive
     - reset
     - top_reset_traffic
   * - ``c_reset_host_busy``
     - 
     - reset asserted with a host access in progress
     - reset
     - top_reset_host_busy
   * - ``c_reset_jobs_open``
     - 
     - reset asserted with pushed jobs whose completion was not read
     - reset
     - top_reset_traffic
   * - ``c_reset_first_host_access``
     - 
     - a host access offered in the cycle after ``i_rst_n`` rises at the end of a mid-run reset
     - reset
     - top_reset_traffic
   * - ``c_reset_first_sample_refused``
     - 
     - a sample offered and refused in the cycle after ``i_rst_n`` rises at the end of a mid-run reset
     - reset
     - top_reset_traffic

The tests below were written for the points that no earlier test reached. Their generators are ``dv/tests/top/case_modes.py``, ``case_events.py`` and ``case_memory.py``, which build on the cases of ``gen_errors.py``, ``gen_harq.py`` and ``gen_reset.py`` and check every completion field and buffer that the model predicts.

======================== =================================================================================================
Test                     Case
======================== =================================================================================================
top_err_reasons          decoded jobs with three and four ranges on the two layers of a 512-point frame, and one descriptor
                         each with an unloaded code entry, a layer beyond the frame's layers, C x E above the allocation,
                         E not a multiple of Qm, MAX_PASSES 0 and no codewords, refused with CODE, LAYERS, CAPACITY,
                         LENGTH, PASSES and COUNT
top_modes_sizes          back-to-back frames of 1024 points on three and four layers and 2048 points on three layers, the
                         first with a 64-QAM job on three layers (32 dB SNR)
top_users_sixteen        all sixteen users in one 512-point frame, eight groups of 32 subcarriers on each of two layers, 13
                         data symbols
top_err_stages           a job whose WATCHDOG of 2000 cycles expires before its frame starts, a job aborted before its
                         frame starts and one aborted at the frame-end interrupt, whose one codeword needs the last data
                         symbol, so that none of the three writes anything, and a fourth job that decodes
top_err_cut              a 4-symbol frame whose last two data symbols are left out of the antenna files, so that the
                         next frame starts inside it: INPUT_ERROR, FRAME_CUT with the error interrupt, the next frame
                         decoded
top_harq_write_error     every codeword failing at -3 dB SNR with SLVERR on the HARQ output of codeword 0:
                         WRITE_ERROR_COUNT 1, HARQ_VALID 0, AXI_ERROR
top_harq_rv              a failing first transmission and retransmissions with RV 1 (failing) and RV 0 (passing), each
                         combined with the previous HARQ output, bit-exact as in top_harq_retx
top_reset_host_busy      the reset test of ``gen_reset.py`` with the host reading ID in a loop until reset, which comes at
                         cycle 16000
top_mem_limits           a retransmission of the Z = 128 code whose prior answers SLVERR on the first beat of each
                         codeword (12 bursts each, all read and discarded) and whose codewords fail again, with every
                         write response held 400 to 408 cycles (``+mem_b_delay``), so that eight HARQ reads and eight
                         HARQ writes are open
top_err_channel_lost     a 2048-point frame of 1600 subcarriers and a 1024-point frame of 896, both cut right after their
                         pilots, then a 1024-point frame of 896 whose estimate finds no channel-ring room because Gram
                         still holds the first frame: the jobs of the cut and the lost frame INPUT_ERROR with nothing
                         written, NOISE_FRAME and NOISE_VAR still those of the cut frame, CHANNEL_LOST and FRAME_CUT with
                         the error interrupt, and a later 512-point frame decoded
======================== =================================================================================================

``c_reset_host_busy`` once sampled the host port in the first cycle of reset, when the host's valids and the block's responses are low, so no test could hit it. It now takes the access from the cycle before reset, an access that was offered or taken and not yet answered, and ``top_reset_host_busy`` places its reset behind a host request with ``+reset_host``. The unit testbenches do not contain ``bnc_cover`` and add no cover points.

The hit counts below come from the run of Measured coverage. The two host-port points of the frame records (``cg_err_status.cp_bit.frame_refused`` and ``c_records_full``) are hit only by ``top_frames_full``, ``top_frames_full_repeat`` and ``top_frames_full_ring``.

=============================== ============= =============
Group                           Points        Hit
=============================== ============= =============
frames and antennas             28            28
decoded jobs                    27            27
completion records              43            43
host port                       23            23
memory port                     9             9
reset                           6             6
total                           136           136
=============================== ============= =============

Deliberate test bugs
--------------------

``dv/tests/top/planted.sh FAULT TEST`` copies ``rtl`` and ``dv`` to ``build/planted/FAULT``, plants the fault in the copy's RTL, builds the top-level testbench there and runs the test as ``tests.txt`` lists it. The fault counts as caught only when an assertion or the post-run check fails, and a failed build, a failed generator or a time-out counts as not run. The product is never changed.

=========== ============================================ ========================== =====================================
Fault       Change in the copy                           Test                       Result
=========== ============================================ ========================== =====================================
abort_late  the scheduler's abort input delayed by two   ``top_abort_publish_p2``   caught by ``a_soft_stop_cycle``: the
            cycles in ``bnc_top``, so a publish report                              codeword showed SOFT_PUBLISHED after
            in the stop cycle still flips the version                               its stop cycle
=========== ============================================ ========================== =====================================

The unchanged tree passes ``top_abort_publish_p2``. The checker as it was before it followed codeword state judged priors by the scheduler's state alone, so by that reading it would not have caught this fault, but that was not run. The fault was caught by the state check, before any other user's pass read the codeword, so this run does not show the zero-prior read check (``a_soft_aborted_zero``) firing on its own.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate test bugs (42 rows): one-line faults on RTL lines drawn once with shuf across the units (``dv/mutants/draw.sh 30 20261220`` with the file groups of each unit), half in control logic, each with its old text, new text and the unit test expected to catch it. ``make mutants`` applies each to a copy of the tree, never to the product, and runs that test (``dv/mutants/run.sh M15 M21`` runs only the rows named). A test failure or the testbench's cycle watchdog counts as a kill, and a build error does not. ``dv/mutants/enabled.txt`` names the unit tests that pass on the product, and only their mutants run. Later draws only add rows, and a row leaves the table only if it does not build or its line is gone. Rows M01, M09 and M11 left the table because their faults switch on an elaboration-time check that stops the build, and M31 to M33 were drawn in their place from control logic with a new seed. M28 left because its width change does not build, and M34 was drawn in its place from datapath logic. Rows M35 to M44 were drawn for the remapper, the detector's passes and the scheduler's new modules when their tests first passed. M32 left when the whole-band estimator was replaced and M39 when the pass's step condition changed, because their lines are gone, and M45 and M46 were drawn in their place from control logic of the same units (``KIND=control dv/mutants/draw.sh 1 20261221`` and ``20261222``). M44 left when the quota-room fix changed its line, and M47 was drawn in its place from datapath logic of the pass scheduler (``KIND=datapath dv/mutants/draw.sh 1 20261223``). M26 left when the FFT twiddle tables were cut to the angles each stage resolves, because its line is gone, and M48 was drawn in its place from datapath logic of the FFT (``KIND=datapath dv/mutants/draw.sh 1 20261224``). M48 (the reset value of a stage's block-start flag) is killed by ``front_fft`` through the stage's assertion that a block start rides on a valid sample, which returned when the FFT began to take a start only with a valid sample (design-review case DR-18). M47 left when the commit step of ``bnc_pass_select`` began to select the job's flags by the chosen codeword's registered owner, because its line is gone, and M54 was drawn in its place from datapath logic of the pass scheduler (``KIND=datapath dv/mutants/draw.sh 1 20261228 'rtl/control/bnc_pass_select.sv=scheduler' 'rtl/control/bnc_pass_control.sv=scheduler'``). M54 loosens ``room_check_r``, the room that an assertion recomputes for every commit, so it can only weaken a check. It survives ``dv/mutants/run.sh M54`` and is proved equivalent by eqy (see below). M34 left when the intake began to check the quota of every user before the job table's user selects among the results, because its line is gone, and M55 was drawn in its place from datapath logic of rate recovery (``KIND=datapath dv/mutants/draw.sh 1 20261229 'rtl/decode/bnc_rr_*.sv=rate_recovery' 'rtl/decode/bnc_rate_recovery.sv=rate_recovery'``). ``dv/mutants/run.sh M24 M55`` kills both. A row whose line moved with its text unchanged is found again by that text.

A survivor needs a new test or an equivalence proof, and at most two may be waived in ``dv/mutants/waivers.txt`` with a reason. A proof is not a waiver. ``make mutants-equiv`` runs ``dv/mutants/equiv.sh``, which applies a row to a copy and has eqy compare the mutated module with the product's at the parameters the design uses. The module and any unchanged submodules to be read as black boxes are given in ``dv/mutants/equiv.tsv``, with a parameter setting where a row is proved at a smaller size. M54 is proved on ``bnc_pass_control`` with CODEWORDS 8 (252 partitions, 235 s at a load average of about 13), because its line does not depend on CODEWORDS and the 512-entry codeword table gives eqy several thousand partitions. It was not proved at 512. A row is proved only when eqy passes every partition. Proved rows are listed in ``dv/mutants/equivalent.txt`` and reported by every run beside the waivers. The latest ``make mutants-equiv`` proved M18 (130 s), M10 and M54 again in 23 min 19 s of wall time. M18's line lies one below the table's line number and was found by its text. Survivors still waiting for a test or a proof are listed in ``dv/mutants/known_survivors.txt``, reported by every run, and do not fail it.

eqy compares every output from any state, so it cannot prove a mutant that differs from the product only before the first valid output after reset. Such a row names a miter in ``dv/mutants/equiv.tsv`` in place of the module, with the parameter settings to prove at. The script copies the mutated file with its module renamed to ``<module>_mutant``, and SymbiYosys proves the miter from reset by k-induction (smtbmc with yices, depth 72) once per setting. The miter's testbench then runs the same properties as concurrent assertions in Verilator, from random initial state, for 20,000 cycles with random inputs and a one-cycle reset on about one cycle in 2,000, on seeds 1 to 3. A row is proved only when every setting passes both.

The one such row is M10, which builds the flop delay line of ``bnc_fft_delay`` where the product builds the two-bank RAM line, at DEPTH equal to RAM_MIN_DEPTH (64). That depth occurs only in stage 4 of each transform (LOG2_MAX 11), in five instances: the ingress FFT (WIDTH 44), and in each of the two estimator lanes the IFFT (WIDTH 42) and the layer FFT (WIDTH 192). The pilot delay in ``bnc_chest_input`` has DEPTH 16 and is built from flops in both. In ``bnc_fft_stage`` the tag is ``{valid, first}``, its valid bit becomes ``o_valid`` one cycle later, and the butterfly reads the delayed data only with that bit set (the stage's own assertion). The data of a cycle whose valid bit is clear therefore never reaches a valid output. ``dv/mutants/bnc_fft_delay_miter.sv`` holds both lines with the same inputs and states the following.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - tag
     - ``o_tag`` is equal in every cycle after the first
   * - data
     - ``o_data`` is equal once DEPTH cycles have passed since the last reset
   * - qualified data
     - ``o_data`` is equal whenever the valid bit of the product's ``o_tag`` (bit TAG_W - 1) is set
   * - strengthening
     - the miter's count of cycles since reset stays at or below DEPTH and equals the RAM line's ``fill_r``

Reset is asserted in the first cycle and is a free input afterwards, so a reset in mid-traffic is covered. Every register and RAM word starts at any value. The strengthening invariant is needed because, without it, the induction step at WIDTH 1 fails at depth 72 from a state where the fill count and the miter's count are both 66, and the RAM line's tag then stays zero for 126 cycles while they wrap. With it, the induction step succeeds at 64 steps, when every word the RAM line reads has been written inside the trace.

===== ================== =============== ============== ==================================
WIDTH Instances          Proof           Simulation     Result
===== ================== =============== ============== ==================================
42    lane IFFT (2)      53 s            3 seeds        proved, unbounded
44    ingress FFT        39 s            3 seeds        proved, unbounded
192   layer FFT (2)      898 s           3 seeds        proved, unbounded
===== ================== =============== ============== ==================================

``dv/mutants/equiv.sh M10`` ran the three settings in turn in 17 min 14 s of wall time, at a load average of 12 to 14 on 8 cores. The proof times above come from that run. A copy of the miter that compares ``o_data`` from cycle DEPTH - 1 fails in the base case at step 64 (WIDTH 1), and its simulation fails the same assertion 64 cycles after reset (WIDTH 44), which shows that the unwritten RAM words are free in both. The proof and the simulation read the behavioural RAM model. In the layout build (``BNC_ASAP7_MACROS``) the 32 x 194-bit banks of the layer FFT's line are fakeram tiles, and that configuration was not proved.

The whole table was run on the current RTL with two rows at a time (``JOBS=2 VERILATOR_JOBS=1 make mutants``). Every row built and found its line, 35 of the 40 were killed, and the five survivors ended as follows. The run took 80 min 49 s of wall time and about 2,000 CPU seconds on a host with a load average of 20 to 30.

===== ============================= ======================================================================
Row   Module                        Result
===== ============================= ======================================================================
M16   ``bnc_ingress``               proved equivalent by eqy on 7 partitions, and since left the table (line gone)
M18   ``bnc_backsub_post``          proved equivalent by eqy on 137 partitions
M20   ``bnc_backsub_post``          waived: the added iteration reads outside ``w_r``, which Verilator reads as zero, so no Verilator test can see it, and eqy fails on ``magnitude_or`` because the value read is free there
M46   ``bnc_detect_pass``           waived: the reset value of ``data_valid_r`` differs only in the first cycle after reset, when ``o_prior`` carries soft-store data beside an invalid tag in the detector's datapath, so no qualified output changes (read from the RTL, not proved). eqy compares the register's next state, which differs in reset, so it cannot prove the row
M10   ``bnc_fft_delay``             proved equivalent from reset by SymbiYosys at WIDTH 42, 44 and 192 (see above): the flop and RAM lines differ in ``o_data`` only while the line fills, when the tag is zero in both
===== ============================= ======================================================================

M48 was killed in this run, and its kill was also checked on its own copy, where the assertion fails in the inverse transform's stage 2 of ``front_fft`` in the first cycle after reset.

The table was run again by ``.ci/run`` on the revision that added the per-interval noise variance, the data-slot guard and the admission rules. M16 (``bnc_ingress``) and M40 (``bnc_detect_pass``) found their text gone and left the table, and M19 (``bnc_ingress_frame``) survived. M19 widens a generate loop to an antenna that does not exist. Its earlier kills came from the plain Verilator build's out-of-range write, which the coverage-instrumented build no longer shows, and slang, the lint and synthesis front end, refuses the out-of-range index as an error, so the row does not build and left the table. M49 (ingress, datapath, ``KIND=datapath dv/mutants/draw.sh 1 20261225``) and M50 (detector pass, control, ``KIND=control dv/mutants/draw.sh 1 20261226``) were drawn in place of M16 and M40. In place of M19, one datapath line of the ingress was drawn (``KIND=datapath dv/mutants/draw.sh 2 20261227``, whose first line was M49's) as M51, an out-of-range generate index that slang also refuses, so it left before any run, and ``KIND=datapath dv/mutants/draw.sh 3 20261227`` then added the present M51 to M53. M49 to M53 are killed by their tests (``dv/mutants/run.sh M49 M50 M51 M52 M53``). The numbers M16, M19 and M40 are not used again, and M51 was used once for the row that left before any run.

Rows M02, M06, M08, M14, M17 and M49 to M53 (``bnc_ingress*``), M45 (``bnc_chest_taps``), M03, M04, M07, M12, M15, M31, M35 to M38, M41, M42, M46 and M50 (``rtl/detect``), M24 and M55 (``bnc_rr_gather``) and M13, M22, M33, M43 and M54 (``rtl/control``) lie in files that change often. Each is found again by its text when its line moves, and it leaves the table only when its text is gone from the file.
