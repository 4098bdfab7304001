Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who were given only the requirements and the plan. Each finding below was shown with a failing case and fixed in the plan. A second review of the plan raised the R2 cases, a review of the window change of F9 raised F10 to F13, a review of the specified refusal of a frame start with every frame record in use raised FT-1 to FT-3, and a review of the register stages of the macro stores, before their RTL, raised S1 to S7. The last column names the test or run that covers each finding, and says plainly where that test does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 6 6 34 30 24

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-1
     - high
     - An extra pass admitted just before its frame expires finishes decoding after the codeword was made final, the job completed and the indices freed. Its remap then writes soft-store entries of the next frame's users, flips a reused index's version bit, and data lands after the completion.
     - A codeword is never final while a pass is in flight. Release only stops admissions. A pass that ends after release writes data and HARQ output but skips the remap and flip. Indices are freed only when every job of the frame has completed.
     - Murphi lifetime model (``make model``), including release with a pass in flight; ``scheduler`` (forced release by a later frame's slots with an extra pass in flight, no publish after release, data written before the completion) and the top-level ``top_release`` (frames due for release while their passes are in flight: no version flip after release, every write answered before its job's completion).
   * - DR-2
     - high
     - Pages freed when each pass's result was known left nothing to write back for a codeword made final later, and a watchdog in mid-sweep wrote back pages that held another user's stale LLRs.
     - Write back after every pass that fails CRC, to a HARQ output buffer distinct from the input buffer. Never write back a partly received codeword, and flag it in the completion.
     - ``ldpc`` (write-back of L_in after a failing pass), ``rate_recovery`` (harq and writeback phases), the top-level ``top_harq_retx`` (a failing first transmission and two combined retransmissions, bit-exact) and ``top_err_watchdog`` (watchdog in mid-sweep, HARQ_VALID 0 for undecoded codewords).
   * - DR-3
     - high
     - A 2048-point frame with D = 1 followed by three 512-point frames with D = 1: the small frames' estimates overwrite a channel buffer before Gram reads it, so weights are built from the wrong frame.
     - Channel and weight stores are rings of 3200 entries allocated by each frame's K. The estimator never writes an unread region, a frame with no room is lost and reported, and back substitution waits for room.
     - ``front_ingress`` (2048-point frame then three 512-point frames at minimum CP, every frame's region, report and channel entries checked, with no jobs, so the entries are the zero writes), ``front_chest_sizes`` (2048, 512 and 1024-point frames back to back, every estimate checked) and ``front_chest`` (a frame lost for lack of ring room).
   * - DR-4
     - high
     - A frame start in the middle of a D = 13 frame was dropped as an overflow, so the next frame's symbols were taken as the current frame's and its jobs hung or bound to the wrong frame.
     - An early frame start ends the current frame (missing symbols marked, jobs counted as input errors) and starts the new frame with the armed configuration. Each job's watchdog runs from admission.
     - ``front_ingress`` (a D = 13 frame cut in symbol 5, the next frame started) and ``scheduler`` (frames that are cut or never arrive end their jobs with one completion each).
   * - DR-5
     - high
     - On a third pass with tiny sigma^2 the effective noise formed as a difference goes negative and flips every LLR. With a dead antenna, sigma^2 below the 24-bit LSB made A singular.
     - The effective noise is the nonnegative sum sigma^2 ||w_n||^2 + sum of ``|g_nm|^2 v_m`` with the noise gain stored beside W. Gram floors sigma^2.
     - ``weights_chain`` and ``weights_qr`` (dead antenna with tiny sigma^2, the floor), ``detect_pass`` (third pass with a dead antenna: the sum stays positive where the difference form is zero or negative on 24 of 144 lanes) and the top-level ``top_dead`` (a codeword decodes on its third pass) and ``top_corner_dead_antenna``.
   * - DR-6
     - medium
     - A job with ranges [1000, 1095] then [0, 95], or with overlapping ranges, passed validation, so its codewords got the wrong bits or never filled.
     - Validation requires strictly ascending, disjoint ranges.
     - ``host`` (descending, touching and self-overlapping ranges) and the top-level ``top_err_ranges``.
   * - DR-7
     - medium
     - LLR memory banked by interleaver row takes two LLRs per row bank per cycle at 256-QAM, often for two users' pages, which one-port macros cannot accept.
     - Write-combining buffers per codeword and row write whole words, each row starts on a word boundary, and the banks give the sweep and the loader one access per bank per cycle.
     - ``rate_recovery`` (full_rate phase: 16 single-layer 256-QAM users at two lanes per cycle, zero stall cycles, with an assertion against stalls).
   * - DR-8
     - medium
     - Read literally, isolation fails when an aborted user's layers enter another user's cancellation as zero prior, although no memory was touched.
     - The invariant is stated precisely, with a stated SNR margin, and a fault found at validation must leave the others bit-identical.
     - Top-level ``top_iso_invalid``, ``top_iso_window``, ``top_iso_abort``, ``top_iso_watchdog``, ``top_iso_quota`` and ``top_iso_axi`` pass (the other users' data and completion fields as without the fault, with a 0.5 dB margin).
   * - DR-9
     - high
     - Extra-pass detection was granted far faster than the decoders could take it, waiting passes filled every quota, and the sweep dropped first-pass LLRs.
     - An extra pass needs engine room (at most one detected but undecoded extra pass per engine) and must leave quota for the sweep's next pages.
     - ``scheduler`` (at most two undecoded per-codeword passes, quota room per user). The top-level ``top_load_fail`` in ``make load`` (every codeword failing at full load with D = 13: no first-pass LLR dropped for quota, no overflow, latency within 4 T) passes.
   * - DR-10
     - high
     - Deficit round robin with a quantum equal to the weight grants up to 15 passes per visit, and shares missed the 10% target by up to 22%.
     - Replaced by the R2-3 rule below.
     - ``scheduler`` (every round robin decision against a reference, shares of weights 15, 10, 5 and 1 within 10%). The top-level ``top_fair`` and ``top_fair_equal`` in ``make load`` pass, with every grant replayed against the model and the shares within 10 %.
   * - DR-11
     - medium
     - The four-row target code shares most columns between consecutive layers, so one codeword at a time costs about 1.36 cycles per circulant.
     - Each engine interleaves the layers of two codewords.
     - ``ldpc`` measures 1.016 cycles per circulant on the target code with two codewords interleaved.
   * - DR-12
     - low
     - The per-frame budget added the channel estimate and the Gram chain (2.9 T) and claimed it fit 2 T.
     - Each takes under 2 T and they overlap on different frames.
     - ``make load``: ``top_load_d1`` and ``top_load_d13`` (eight back-to-back frames at full load, no overflow, latency within 4 T).
   * - DR-15
     - high
     - Quota room was judged with a user's former largest page count for three cycles after each admission, so an extra pass granted then could take the pages that the new job's first pass needs (the flooding of DR-9).
     - The user's room is held low for the three cycles in which the new job's count enters n_max, and the grant's commit step waits for them and judges room again, so no grant is judged on unsettled room (interface specification, Pass scheduling).
     - ``scheduler``, section on quota room around an admission: a round robin choice reaching its commit step in every cycle from five before to five after the admission of the user's job of two pages per codeword against a QUOTA of one page. The unchanged design granted the choices that reached their commit step one to five cycles after the admission. Commit assertions in ``bnc_pass_select`` and ``bnc_pass_control`` (room recomputed from the job table). At the top level, ``top_quota_admission`` admits a job of two-page codewords one cycle before a grant of its user, placed from a calibration run, and its replay fails any grant in the three cycles after the admission or without room, with DROP_COUNT zero in every completion.
   * - DR-16
     - high
     - The slot-reuse bound assumed the sweep never more than one symbol behind. At a frame start it trails the weights and then catches up with priority, so a pass granted on the fixed bound can still be reading when its slot is written again.
     - Scheduler part: a catch-up charge X = ceil((P - 1600) / 512) slots, from the sweep backlog P of received and unswept symbols, is added to the bound only while P exceeds one full-band symbol, and it defers grants without closing jobs (interface specification, Pass scheduling). The detector's write-mark guard is the second line and is specified with the detector.
     - ``scheduler``, section on the sweep's catch-up: a later frame's backlog grown to five full-band symbols and swept again one at a time while an earlier frame's job takes extra passes at 12 down to 7 slots, every grant checked against the charge recomputed from the ports. Passes go on while the charge fits, stop while it does not and come back without the job being closed. The unchanged design granted passes with a charge of 10 and 13 slots against 9 and 8 slots left, and within three cycles of a data symbol. Assertions in ``bnc_frame_table`` and ``bnc_pass_control``. At the top level, ``top_slot_reuse`` (D = 13, N = 2048, passes at slot distance 3 and grants under a nonzero catch-up charge, ``bnc_slot_monitor`` on every ring read, SLOT_DROP_COUNT zero) and ``top_slot_reuse_short`` (N = 512). Its round-robin replay failed while it judged each grant on the eligibility at the request instead of at the decision's sample, and passes since the replay takes the sample. The guard itself is tested in ``detect_pass``, ``detect_sweep``, ``rate_recovery`` and ``front_ingress``.
   * - DR-17
     - medium
     - A publish report that arrived in the cycle of the job's abort, or before the stop notice that follows it, still flipped the codeword's version, although an aborted job is never published.
     - The outcome is defined for each order of the report and the stop cycle (interface specification, Job lifetime, abort and watchdog). The codeword table refuses every flip of a job from its stop cycle on and sets its codewords aborted from the next cycle, without waiting for the stop notice.
     - ``scheduler``, section sweeping the abort from two cycles before to two after a held publish report, with the codeword's state and version checked in every cycle against the interface's table. The unchanged design flipped the version for reports in the abort cycle and the cycle after, and aborted the codeword only at the stop notice. Assertion in ``bnc_cw_table``. At the top level, ``top_abort_publish_m2`` to ``top_abort_publish_p2`` sweep the abort from two cycles before to two after the report, with the soft-store checker following codeword state, and the deliberate test bug ``abort_late`` applied to a copy is caught by ``top_abort_publish_p2``.
   * - DR-18
     - medium
     - From random initial state a block start without a valid sample reaches the first built stage of the estimator's inverse FFT. The estimator's alignment line of block starts has no reset and is 18 cycles long, two more than the testbench's reset, and the FFT carried a start on its delay-line tags whether or not the sample was valid.
     - The FFT takes a block start only with a valid sample, at its input, and every stage asserts that a start rides on a valid sample at its input and its output.
     - ``top_rand_init_small`` and ``top_rand_init_multi`` run with the assertions on and pass. Mutant M48 (a stage's start flag set in reset) is killed by ``front_fft``.
   * - DR-19
     - low
     - The synthesis SDC declared ``i_advance``, the QR's stall enable, a false path, although the enable is a real single-cycle path from one register to every register of the QR.
     - The exception is deleted. No synthesized unit has an ``i_advance`` port, because it is a port of the rotation, CORDIC and subtraction modules inside the QR and of the DMA's arbiter, so the exception matched nothing. The enable is the register ``advance_r`` inside ``bnc_qr`` and is timed as a register path and buffered before placement like any other net with many loads.
     - ``make synth`` of ``bnc_qr`` without the exception (``doc/synthesis.rst``, Results). The QR has not been laid out, so ``make pnr`` has not timed the enable with wires and a clock tree.
   * - R2-1
     - high
     - Full-band tap windowing smooths across allocation boundaries, so two users on one layer with different channels get a wrong estimate near their boundary, and the band edges and DC are biased.
     - The band is estimated per interval between allocation boundaries, each interval in its own block with a bridge from its end back to its start (front-end specification, channel estimator).
     - In the model: ``test_boundary_users_within_limit``, ``test_users_on_every_layer_within_limit``, ``test_other_subcarriers_bit_identical_when_one_user_changes``, ``test_band_edge_allocations_estimated_to_the_edge`` and ``test_noise_var_within_one_db``. On the RTL, bit-exact with the model: ``front_chest_boundary``, ``front_chest_noise``, ``front_chest_layers`` (a different user on every layer), ``front_chest_isolation`` (one user's channel changed), ``front_chest`` (allocations at both band edges and across DC), ``front_chest_sizes``, and ``top_multi`` and ``top_full`` at the top level.
   * - R2-2
     - high
     - A descriptor without a frame number binds late jobs of frame 5 to frame 6, and nothing separates jobs queued for two frames.
     - Every descriptor and frame configuration carries frame_id. A job is admitted only to the armed frame of its id, waits for a newer frame, and completes LATE once its frame has started.
     - ``host`` (late and waiting jobs across the identifier wrap) and the top-level ``top_err_binding``.
   * - R2-3
     - high
     - With one grant per visit every saturated user gets the same share whatever its weight, and with rounds that run until deficits are spent the tail of each round goes to the heavy users (14% error).
     - At each visit a backlogged user's deficit grows by its weight, a pass costs 16, and a pass is granted only when the deficit covers it.
     - The rule is in the interface specification and the reference model. ``scheduler`` checks every decision against a reference and the shares of saturated users, and the top-level pass tests replay every logged grant against the model.
   * - R2-4
     - high
     - One valid job with short codewords (Z = 32) needs more decoder time than its share, and EDF cannot protect the other users of the same frame.
     - Validation rejects a job whose first-pass decoding cost exceeds its user's budget. Software keeps the budgets within the decoders' capacity.
     - ``host`` (budget at and one below its limit) and the top-level ``top_err_budget``.
   * - R2-5
     - high
     - AXI error responses were ignored, so a failed decoded-data write reported success and a failed HARQ read corrupted the combined prior.
     - Read and write response errors are counted per user, reported in the completion, a failed prior is discarded, and the data or HARQ output is marked not valid.
     - ``dma`` (SLVERR on reads and writes), ``rate_recovery`` (a HARQ read error discards the prior), the top-level ``top_err_axi_write`` (data_valid 0 and the write error counted for one user, the other user unchanged) and ``top_harq_read_error`` (a HARQ read answered with SLVERR: prior discarded, counted, HARQ_VALID as specified).
   * - F1
     - high
     - N = 2048 with 64 intervals of 24: at cycle 1600 all have arrived but only 24 blocks have started, and the bridge kept the end values of the current interval only, so 39 intervals were bridged from overwritten values.
     - Every interval's first and last 24 values go to a per-antenna end-value store of 50 slots as they arrive, and the coefficients are prepared from the store for each block.
     - ``front_chest`` frame of 50 intervals of 32, checked bit-exact, with an assertion on the end-value slots.
   * - F2
     - high
     - Blocks of 1024, 64 and 64 points back to back: the third block's windows were written into a bank that the first block's layer transforms were still reading.
     - A circular window store of 1024 taps per layer and lane, and a block enters the inverse FFT only when the store will have room for its windows at its first tap.
     - ``front_chest_sizes`` (blocks of 1024, 64, 64 and 256 points back to back, bit-exact) and the window-store room assertion in every estimator test.
   * - F3
     - high
     - The interval rules needed reason codes 14, 15 and 16, but INVALID_REASON has four bits, and a count rule could never be the only one broken.
     - The per-frame interval rules are replaced by a grid: range ends on multiples of 32 (reason 15, GRID), K a multiple of 64. Every interval is then at least 32 long, there are at most 50, and the blocks add up to at most 2K + 128 < 2N, with no check across jobs.
     - ``test_validation_rules`` and ``test_grid_bounds_intervals_and_load`` in the model, and the host rule GRID (reason 15) in ``host`` and the model's ``test_grid_reason_last``.
   * - F4
     - high
     - A user with a wrong pilot root raises the pooled noise_var of every user of the frame by 37 dB at N = 2048 and 40 dB, and stays in the pool after its abort.
     - Fixed later by DR-13, which gives every interval its own noise variance. The pooled value is still formed and is shown to software in NOISE_VAR.
     - The tests of DR-13.
   * - F5
     - medium
     - noise_var read 3.8 dB low for intervals of 24, because the bridge's noise is correlated with the interval's and removes noise-tap energy.
     - Each block is weighted by its exact noise gain, 16 M L less a constant table entry per block size and window width. On the grid, uncorrected intervals of 32 would read 2.1 to 2.9 dB low.
     - ``test_noise_weight_matches_exact_gain`` (within 0.05 dB) and ``test_noise_var_within_one_db`` with short intervals. The N = 512, 40 dB cases read +1.48 and +1.62 dB from leakage and draw-to-draw scatter and are marked expected failures.
   * - F6
     - medium
     - The block-size table gave 512 for L = 225 to 227, where the rule gives 256.
     - The rule is the only definition, and the table lists the grid lengths.
     - ``test_block_sizes``.
   * - F7
     - low
     - With TAP_WINDOW = 480 at N = 2048, blocks of 64 points have no noise taps, so noise_var was 0.
     - TAP_WINDOW is limited to 7N/32, which left at least two gap taps in every block. Since the window change of F9 the 7P/32 cap inside W_P leaves a gap of at least P/32 taps in every block whatever TAP_WINDOW is (F13). The limit stays so that the cap never narrows a window below the programmed TAP_WINDOW, and a larger value is still refused with COMMIT_INVALID.
     - ``test_every_block_has_noise_taps_at_the_window_bound``, and the commit rule in ``host`` (TAP_WINDOW up to 7N/32).
   * - F8
     - low
     - The latency formula left out the first interval's position, the intermediate intervals, the layer stage and the zero writes, and its bound was exceeded by a valid frame.
     - The budget is given by the sequencing rules, computed by a cycle schedule of them: at most 4687 cycles (0.55 T) after the last pilot value at N = 2048 in the cases searched. Zero writes end before antenna 3's last pilot value.
     - ``front_chest_sizes`` measures 4687 cycles (0.55 T) on the longest shape found, and ``chest_interval.schedule`` matches the measured cycles of every estimator test run at antenna spacing N.
   * - F9
     - high
     - Eight users of 192 and 224 subcarriers on four layers at N = 2048, W = 64 and 40 dB SNR: the window of ceil(W P / N) = 8 taps in each block of 256 cuts off the responses, which a delay between taps and the bridge residual spread over more taps than the delay spread alone, so the estimates lie 27 to 36 dB below the channel and 11 of 32 codewords of ``top_load_short`` decode, against 32 with the true channel.
     - Every window keeps up to 16 taps more than the scaled tap window, W_P = min(ceil(W P / N) + 16, 7P/32). The estimates of that case lie 48 to 51 dB below the channel and 30 of the 32 codewords decode. A review of the change found that the smallest block, of 64 points, keeps G = 2 and M = 4, that the deficit table covers every reachable W_P, and that the noise weight is positive for every grid length, W_P and N (smallest 1106) and within 0.0096 dB of P^2 g. The widths fit, a tail within W/2 stays out of the next layer's window, and the 13-user case, the boundary case, the isolation figures (0 LSB on other subcarriers, 2.24 LSB on shared ones) and the cycle counts are unchanged. Its other findings are F10 to F13.
     - ``test_chest_users`` (full-size single user and eight users with their own channels or one shared channel, each against the true channel, one shared-channel seed an expected failure), ``test_noise_weight_matches_exact_gain`` (four widths per grid length), ``test_every_block_has_noise_taps_at_the_window_bound``, ``test_users_on_every_layer_within_limit``, ``test_boundary_users_within_limit`` and ``test_other_subcarriers_bit_identical_when_one_user_changes`` in the model, ``make chest-compare`` (isolation figures and schedule), and the estimator tests bit-exact on the RTL.
   * - F10
     - high
     - Four layers on the same subcarriers, the user on layer 0 with two equal paths d samples apart and the others flat, N = 2048, W = 448, intervals of 800, noise-free. At d = 200, well inside the window, the user's estimate is at -22.4 dB and the other users' at -25.2 dB, and with noise 40 dB below each layer the pooled noise_var of every user of the frame reads 16.4 dB high (the two-path user on half the band). At N = 512, W = 112 and intervals of 32, d = 40 gives -13.3 and -15.5 dB and noise_var 33.1 dB high.
     - Not fixed, because it needs a different bridge, which has not been designed. The bridge follows the phase turn of each residue class, 8 pi d / N per step of four subcarriers, only up to about pi/4, so the error grows with d/N and with shorter intervals and hardly depends on W. The front-end specification gives the supported delay spread by interval length and N (N/64 samples in every valid allocation, about N/32 in intervals of 384 and more), says what TAP_WINDOW means, and lists the limit and its effect on other users and the pooled noise_var as a known issue.
     - ``make chest-compare`` (delay part, the cases above and the delay-spread table), and on the RTL the tests of DR-14 at the supported spread.
   * - F11
     - medium
     - The specification gave the estimate's cost only for blocks of 256 points at N = 2048, about 1.5 dB of detector SINR. With four layers at 40 dB, intervals of 32 cost 2.90 to 2.98 dB at N = 2048 and 1024 and 3.45 to 3.74 dB at N = 512, and the whole band at N = 512 costs 2.47 to 2.64 dB. Against the previous window rule the estimate noise at W = N/8 is 0.4 to 1.6 dB higher.
     - The front-end specification gives estimate noise, error and SINR loss by N, allocation and W, compares them with the previous window rule, and states the range of the loss as a known issue. The design is unchanged.
     - ``make chest-compare`` (cost part). No decoding comparison has been run for intervals of 32.
   * - F12
     - low
     - The specification said every window keeps 8 taps more on each side. Where the 7P/32 cap applies it does not. Blocks of 64 points have W_P = 14 whatever W, at N = 2048 and W = 256 blocks of 64 keep 3 taps on each side and blocks of 128 keep 6, and at W = 7N/32 no block has any margin.
     - Wording. The front-end specification states that the full margin holds only for W up to 3N/32, 5N/32, 3N/16 and 13N/64 in blocks of 128, 256, 512 and 1024 points.
     - None needed, because the rule is unchanged. ``front_chest`` and ``front_chest_sizes`` check it bit-exact, with frames where the cap applies (TAP_WINDOW = 256, 300 and 448 at N = 2048 and 112 at N = 512).
   * - F13
     - low
     - The reason given for TAP_WINDOW <= 7N/32, that every block keeps noise taps (interface specification, the front-end host rules and F7), no longer holds, because the 7P/32 cap inside W_P now leaves a gap of at least P/32 taps on its own.
     - Wording. The limit and its commit check stay, because the capped window could not honour a larger value and the commit refuses it rather than narrowing the window without notice. The estimator no longer relies on the limit.
     - The commit rule in ``host`` (TAP_WINDOW up to 7N/32) and ``test_every_block_has_noise_taps_at_the_window_bound``.
   * - DR-13
     - high
     - The noise variance was pooled over the frame, so one user with a wrong Zadoff-Chu root raised every user's sigma^2 by 37 dB at N = 2048 and 40 dB SNR, and other users' codewords failed. Excluding outlier intervals from the pool does not fix it: honest intervals of 32 subcarriers scatter by about 1 dB, so a +2 dB limit flags an honest user in most frames of 50 intervals, a faulty user that holds most intervals reverses the exclusion, and a frame can end with an empty pool.
     - Each interval has its own noise variance from its own noise taps, stored with its channel-ring entries in a noise bank and used by the Gram unit and back substitution for the subcarriers of that interval. A pilot fault reaches only the intervals it occupies. Users on other layers of those subcarriers share the pilot and are not isolated, which the front-end and interface specifications state. The pooled value is shown to software in NOISE_VAR and used by no unit.
     - ``front_chest``, ``front_chest_noise`` and ``front_chest_boundary`` check every interval's value bit-exact against the model, ``front_chest_isolation`` checks that a user with a wrong Zadoff-Chu root leaves every other subcarrier's estimates and noise variance bit-identical while its own intervals' noise variance rises by 11.3 to 41.7 dB, and ``weights_chain`` runs sigma^2 that changes between neighbouring subcarriers. The model's tests compare decoding with interval and pooled noise variances. At the top level ``top_iso_pilot_root`` (wrong root) and ``top_iso_pilot_delay`` (excess delay spread) pass: the other four jobs' data and completion fields match the frame without the fault, while the pooled value rises from 364,407 to 2^32 - 1 and from 488,070 to 8,022,561. ``top_iso_pilot_root`` compares every completion field except the times and every buffer of the other users with the same frame without the fault. The model tests ``test_pilot_fault_stays_in_its_interval``, ``test_interval_noise_loses_no_codeword_against_pooled`` and ``test_interval_noise_var_mean_within_one_db`` check the rule in the model.
   * - DR-14
     - medium
     - The supported delay spread is N/64 in the shortest intervals, below the shortest CP (N/32). Removing one mean delay per interval before the bridge cannot raise it when the layers of an interval belong to users with different delays (layer 0 with paths at 0 and 16, layers 1 to 3 at 0, N = 512: mean 2, residue 14 against a bound of 10), because each residue class mixes all four layers.
     - The bridge stays. The front-end specification states the supported spread for every interval length and N.
     - ``make chest-compare`` (delay part) measures the table on the model. On the RTL, ``front_chest_spread_n64`` passes at N/64 in 68 intervals of every length and N, and ``front_chest_spread`` at the table's d fails in 3 of them by up to 0.9 dB (a listed known failure). At the top level, ``top_iso_pilot_delay`` runs two paths 28 samples apart in an interval of 192 at N = 512, beyond its supported 14, and the other users complete and write as without the fault.
   * - FT-1
     - high
     - The refusal protects against a full frame table, but a record held its weight-ring region until every completion of its frame was formed. With write responses held back from frame 1 at N = 2048, K = 1600 and D = 13, frames 1 and 2 fill the 3200 weight entries, frame 3's back substitution and then its sweep wait, frame 3's 13 data symbols and frame 4's first three fill the detector's 16-entry symbol queue, and frame 4's fourth data symbol rewrites frame 3's first slot with only four records in use. The sweep can then lose a symbol, its frame never finishes and every later frame is refused, a hang.
     - The oldest record that still holds weights gives them up once its frame is swept, no job of it has a pass in detection, and no pass of it can be granted, because its jobs have left WAIT and RUN or have every codeword final, or because its release is due. A frame short of weight room makes the oldest holder due, so decodes stalled by held write responses hold the weights only until then. Its release is due from then on. The record, its job slots and its codeword indices stay until every completion is formed. The suggested release right after the sweep was not taken, because it would stop every interference-cancellation pass, which runs after the sweep.
     - ``scheduler``: every weight release checked against the passes in detection and on ``o_pass``, no grant after it, every record release only after its jobs' completions were formed, and section ``full``, where 16 frames give up their weights while their completions are held. The release section holds every first-pass decode and checks that the weights stay until the release is due and go then. A copy whose frame table gave up the weights without waiting for the frame's passes, and one that kept them until the codewords were final, each failed the ``scheduler`` test. At the top level ``top_frames_load`` (``make load``) holds every write response for 20 frame periods at N = 2048, K = 1600 and D = 13 with the full load on air, and passed on the RTL before the stores' register stages (its run on this revision stopped when the disk filled): frames 3 to 16 are swept while the responses are held, every data symbol of every started frame is swept once, frames 17 to 21 are refused, every job completes once with the status its counts give, and frames 22 to 24 decode after the hold. ``top_frames_load_short`` (``make test``) holds them for six frame periods at D = 1 and passes, with frames 3 and 4 swept while frames 1 and 2 hold their records.
   * - FT-2
     - medium
     - Jobs of a refused frame completed as LATE with every count zero, which says that software pushed them too late. A job that waited at the head for a record while its frame was refused reported a fault of software, and FRAME_CURRENT, the only other trace, is overwritten by the next frame start.
     - The host keeps a refused mark per FRAME_ID, set by the refusal and cleared by an accepted commit or a start of that FRAME_ID and by reset. A job bound to a marked FRAME_ID completes with STATUS INPUT_ERROR and INPUT_ERROR 1.
     - ``host``: a job offered when its frame is refused and one pushed later are marked, a job of an older frame that was not refused is only late, and a commit of the refused FRAME_ID clears the mark. The status, formed in ``bnc_job_account``, is checked at the top level by ``top_frames_full``, ``top_frames_full_repeat``, ``top_frames_full_ring`` and ``top_frames_full_abort``, which pass, and by ``top_frames_load`` (``make load``) with the jobs of five refused frames.
   * - FT-3
     - low
     - The specification said that normal operation resumes once a record is free and that a frame started with 15 records in use runs without jobs "as today". Admission creates a record only while at most 14 are in use, so a frame whose jobs meet 15 in use starts without jobs and its jobs complete as LATE, which a verifier reading "normal operation" would not expect.
     - Wording. The limit of 14 was already the design's rule and is unchanged. The interface section (Frames in flight) now states that a frame is decoded only when its jobs reach admission with at most 14 records in use, and what a frame started with 15 in use does.
     - ``scheduler``, section ``full`` (admission waits with 15 and with 16 records in use, and a frame started with 15 in use takes the last record). At the top level ``top_frames_full_fifteen`` passes: with 15 records in use a frame start is not refused and the frame's waiting job is LATE, a job pushed after the start is LATE, and the frame's pilot is reported estimated.
   * - S1
     - high
     - The register stages of the macro stores named the RAM wrapper's output register as each group's read data register. In the mapped build a wrapper without its output register has none behind the macro, so the symbol store's read would return after 3 cycles instead of the stated 4 and keep the failing path from the macro select to the output register.
     - The symbol store's wrappers now have their output register (a flip-flop in both the behavioural and the macro build), so the four stages are the request register, the macro read, the wrapper's output register and the store's output register.
     - ``stores`` and ``stores_macros`` (the same testbench on the macro models) check every read in exactly cycle t + 4 and the output hold in every other cycle. A copy with the output register taken one stage early fails them.
   * - S2
     - high
     - If the detector's done report were carried behind the soft-store read, a pass numbered 0 (a retry), which reads no soft symbols, would never report done, its frame would keep its weights and its job would never complete.
     - The data and done pipelines of ``bnc_detect_pass`` start from the step's read cycle whether or not a read is issued (detection specification).
     - ``detect_pass`` checks every done report exactly 6 cycles after its pass's last step, among them three passes numbered 0 and the rewritten pass of the guard case. A rewritten pass numbered 0 is not in its stimulus.
   * - S3
     - medium
     - A read in flight when reset is asserted had no stated outcome, because only the request enables were said to be reset.
     - The valid bits of each store's return pipeline are reset, and the output register loads only out of reset. A write presented in the last cycle before reset is stored, and a read in any of the last three cycles before reset returns nothing.
     - ``stores`` asserts a reset of three cycles and one of one cycle in mid-traffic, checks the output hold through each and reads back the writes presented before and during it.
   * - S4
     - medium
     - The soft checker's prior check, the soft store's port table, the remapper's read depth, the architecture's gap argument and a mutant waiver still stated a read latency of 2.
     - The checker takes its delay from ``SOFT_RD_LATENCY``, the texts give the new figures, and the model's ``SOFT_STORE_LATENCY`` is stated to be the package's ``SOFT_RD_LATENCY``. M46 was run again, survives and stays waived with its reason.
     - Every top-level test of ``make test`` (among them ``top_ic``, ``top_dead``, ``top_iso_watchdog`` and the ``top_abort_publish`` tests) runs the checker with its new delay, and ``make model`` ran with a soft-store latency of 4. ``netlist_small`` was not run with the new store netlists.
   * - S5
     - low
     - The claim that the rounding of B = 4 C + 3328 to whole symbol periods absorbs the longer pass latency is false where B is a multiple of 2048 (C = 192).
     - The control specification (Release and slot reuse) states the fixed latencies of a pass and shows that the 4 C term leaves at least 85 cycles.
     - Argument only. The suggested ``top_slot_reuse`` case with C = 192 granted at d = 3 has not been written.
   * - S6
     - low
     - The store inputs still cross the core within the port budget, so the register stage removes the macro fan-out but not the wire, and the soft store forms its word address in front of its request registers.
     - Stated in the synthesis specification (Macro placement), with the fallback of one more register at the ports and read latencies of 5.
     - ``make pnr``: the symbol store meets setup after clock tree synthesis (+1051.2 ps at WC) and the soft store misses it (-431.3 ps at WC, from a macro through its group's bank select) (``doc/synthesis.rst``, Layout results). Neither was routed.
   * - S7
     - low
     - Two figures of the proposal were wrong: the weight ring's bank of 35 macros with halos is at least 377 um square, not 300, and groups of 10 macros would add 14,784 flip-flops, not 17,000.
     - Corrected in the synthesis specification.
     - none needed
   * - T1
     - high
     - Unit outputs formed in the same cycle from unit inputs (the soft store's write ready from the detector's read, rate recovery's write-back ready from the DMA, the remapper's intake ready from the engines' valid, the scheduler's job ready from the offered job, the host's AXI4-Lite write ready from both valids, the antenna ready from the host's enable) chain two or three units in one cycle, which no unit's timing covers.
     - No unit has a path from an input other than its reset to an output. Every such output is registered, with a skid or holding register where a ready is involved, and the timing run of every unit counts these paths and fails on one.
     - ``make synth`` (``bnc_feedthrough`` in every unit's timing log, ``doc/synthesis.rst``, Results) and the unit and top-level tests of each changed unit.
   * - T2
     - high
     - Reset registers in the top level, outside every unit, are placed and timed by no run, and their clock differs from the units' trees, so a unit with a deep tree could leave reset a cycle apart from the others.
     - Each unit registers its reset itself (``bnc_reset_stage``), on its own clock tree, and the unit's run times the stage's net to every register after buffering.
     - ``make synth`` (reset paths timed in every unit) and ``top_reset_traffic``, ``top_reset_first_write`` and ``top_reset_host_busy``, which check the registered reset at the ports.
   * - T3
     - medium
     - Outputs held to 0 ps and inputs assumed to change 20 ps after the edge left no hold margin and no room for skew between the units' clock trees.
     - Outputs change no earlier than 70 ps after the edge and inputs are taken to change no earlier than 20 ps, which allows 50 ps of skew between units (architecture, Timing between units).
     - ``syn/asap7.sdc``. The skew between units is an assumption of the block's assembly, which no run here checks.
   * - T4
     - medium
     - 100 ps of wiring between units and a 2 fF output load are too little for nets that cross units of 0.6 to 1 mm.
     - Outputs settle within 400 ps and inputs arrive at 800 ps, which leaves 350 ps of wiring and 50 ps of skew, and outputs drive 10 fF.
     - ``syn/asap7.sdc``. The wiring between units is not laid out here.
   * - T5
     - medium
     - With the reset registered, the block's port handshakes stayed active in the first cycle of ``i_rst_n`` low, against the AXI4 rule that valid signals are low in reset.
     - The host, the ingress and the DMA gate their port handshakes and interrupts with ``i_rst_n`` as well, so they are low from its first cycle (interface specification, Clock and reset).
     - ``top_reset_traffic`` and ``top_reset_host_busy``, which check the ports from the cycle in which ``i_rst_n`` falls.
   * - T6
     - low
     - The port budgets were stated only in the synthesis document.
     - The interface specification states them (Port timing).
     - none needed
   * - T7
     - low
     - A handshake output that is a bare register cleared by the unit's reset stage stays high in the first cycle of the unit's reset when it was set in the cycle in which ``i_rst_n`` fell: the DMA's ``o_done_valid`` after a last B response in that cycle, the LDPC engine's write-data, write-request, result, write-back and extrinsic valids, and rate recovery's HARQ read request and codeword report. The DMA, LDPC and rate recovery documents say that every output valid is low in reset. No transfer takes place, because every consumer's ready is low in that cycle, and a pulse reaches only registers that the same reset clears.
     - Each such output is to take ``i_rst_n`` into its register's next state, as the detector's and the QR's handshake outputs do (architecture, Timing between units). Not yet made, listed in the README.
     - none yet: no unit testbench resets with a done, request or report in flight in that cycle.
   * - T8
     - none
     - The registered ring reads of the detector with the data-slot guard decided a cycle earlier on the unregistered marks, the registered copy of the job routing fields, the scheduler's registered release flags and quota tests, the engine's registered CRC polynomial and the soft store's registered write ready were each worked through cycle by cycle (a mark set in the cycle between the decision and the read, a job admitted or aborted as its fields are copied, a user word or CRC_POLY written as a job closes or a pass drains, three writes in a row, resets of one cycle and longer) without a fault.
     - none needed
     - ``detect_sweep`` and ``detect_pass`` (rewritten slots), ``scheduler`` seeds 1 to 8, ``ldpc``, ``soft_protocol``, and the top-level tests of each changed unit.

A further point from the plan's own analysis: the requirement that the diagonal stays real holds for each diagonal element at the moment it becomes a pivot, not for a33 and a44 in between, which are complex (for A = [[2,1,1],[1,2,j],[1,-j,2]] the first rotation pair gives a33 = (8 - j)/sqrt(30)). The QR stores them as complex values and checks each pivot's imaginary part against the rounding bound.

The protocol models of the soft-symbol versions found further cases (codeword made final at release, abort in flight, index freed at codeword final, remap or flip after release, slot reuse before a granted pass starts, admission out of order, flip timing and the write gap). They are listed with their event order in the protocol-model section. The read-pipeline cases (write gap, version select, flip timed from the first write) are directed tests in ``soft_protocol`` and ``detect_pass``. The lifetime cases are directed sections of the ``scheduler`` testbench, where the remap and flip after release are checked from the scheduler's side (the remapper's own side is in ``remap``: release and abort in mid-stream and between the last write and the flip).
