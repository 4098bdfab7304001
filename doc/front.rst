Front end
=========

The front end turns the four antenna streams into frequency-domain symbols and one channel estimate per frame. The ingress (``bnc_ingress``) aligns each antenna to the frame, removes the cyclic prefix, buffers the time samples and runs one 1-sample-per-cycle FFT that the four antennas share. Data symbols go to the data-symbol ring (``bnc_symbol_store``). The pilot spectrum goes to the channel estimator (``bnc_chest``), which writes the channel ring (``bnc_channel_ring``).

The sine table, the FFT, the Zadoff-Chu generator and the estimator arithmetic are bit-exact, and every rule a model needs to reproduce them is given here. The FFT is also held to the error bound in `FFT accuracy`_.

Ingress
-------

Frame alignment
~~~~~~~~~~~~~~~

A sample is taken from antenna a in every cycle in which ``i_ant_tvalid[a]`` is high, whatever ``o_ant_tready[a]`` shows, because the source cannot be held.

A frame start is a sample with ``i_ant_tuser[a]`` set, on any antenna, while ``i_enable`` is high and no frame start was recognised in the previous 15 cycles. In that cycle the ingress takes the armed configuration. If ``i_armed_valid`` and ``i_start_room`` are high, the frame runs with ``i_armed_cfg``. If ``i_armed_valid`` is high and ``i_start_room`` is low, because all of the scheduler's frame records are in use, the frame is refused. In both cases ``o_armed_take`` is high for one cycle, the cycle after the frame start. If ``i_armed_valid`` is low the frame is dropped. A dropped or refused frame has every sample ignored until the next frame start. A TUSER sample within 15 cycles after a frame start belongs to that frame: it aligns its antenna if that antenna is not aligned yet, and is an ordinary sample otherwise.

Each antenna counts its own samples from its own TUSER sample, which is sample 0 of the pilot cyclic prefix. An antenna that has shown no TUSER sample 16 cycles after the frame start takes its next sample as sample 0. Symbol j of the frame (j = 0 for the pilot, 1 to D for data) occupies samples j (Ncp + N) to (j + 1)(Ncp + N) - 1 of the antenna. The first Ncp samples of each symbol are discarded and the remaining N are stored. Samples after the last data symbol, and every sample while no frame runs, are ignored.

A symbol is complete when all four antennas have received its last sample, and complete symbols are queued for the FFT in order. The frame ends when its last symbol is queued.

Time buffer and overflow
~~~~~~~~~~~~~~~~~~~~~~~~

Each antenna has a circular buffer of 4096 samples, held as 1024 words of four samples in a single-port RAM. The stored samples of consecutive symbols follow each other in the buffer, and the space of an abandoned symbol is reused by the next frame. The FFT frees a word when it reads it.

A stored sample belongs to word w of its antenna. If w is 1024 or more words ahead of the antenna's oldest unread word, the buffer is full and the sample is dropped. The drop is counted for its symbol, and the symbol is still processed, with whatever the dropped positions held. ``o_ant_tready[a]`` is high while the word that antenna a writes next has room, ``i_enable`` was high in the cycle before, outside reset (see Reset), so a stored sample is dropped exactly when it arrives with ``o_ant_tready`` low. Cyclic-prefix samples are never stored and never counted, even when they arrive with ``o_ant_tready`` low.

The positions of a symbol advance whether its samples are stored or dropped. A stream that stays faster than the FFT therefore keeps the buffer full, and every later stored sample of that frame is dropped and counted.

FFT sequencing
~~~~~~~~~~~~~~

The FFT takes the queued symbols in order, and the four antennas of each symbol in order 0 to 3. Each antenna is a block of N samples on consecutive cycles. The next antenna, and the next queued symbol, follow without a gap, so a symbol takes 4N cycles. Every block carries its own N and frame, and each stage of the FFT follows the block that reaches it, so back-to-back frames of different sizes need no flush.

One exception keeps the pilot path simple: a pilot that is queued straight after another pilot (a frame cut after its pilot, then the next frame) starts only N cycles after the previous block ends, where N is that of the previous block.

FFT arithmetic
~~~~~~~~~~~~~~

The FFT is a radix-2^2 single-path delay feedback pipeline with decimation in frequency. It has eleven butterfly stages s = 0 to 10 with delays d = 2^(10-s), held in single-port RAM for d of 64 and more. A block enters with positions p = 0 to N-1 and leaves in the same position order, and output position p holds bin bitreverse(p) over log2(N) bits. A block start is taken only together with a valid sample, and a start flag without one is ignored, because the delay lines carry the flag with the sample. A stage whose delay is N or more never sees a position with its delay bit set and only delays the data, which is how the 1024- and 512-point transforms use the same stages.

Every value is a pair of signed integers (re, im), and bit(p, i) is bit i of p. The stages treat the positions of a block as follows.

1. Stage 0 is a lone radix-2 stage. Stages 1, 3, 5, 7, 9 are the first butterflies of a pair, and stages 2, 4, 6, 8, 10 the second.
2. Ahead of a second butterfly, every position with bit(p, log2 d + 1) = 1 and bit(p, log2 d) = 1 is multiplied by -j, so (re, im) becomes (im, -re), without saturation.
3. The butterfly pairs positions p and p + d with bit(p, log2 d) = 0. Position p receives a + b and position p + d receives a - b, where a is the value at p and b the value at p + d.
4. After stage 0, every position with bit(p, 10) = 1 is multiplied by W_2048^(p mod 1024). After the second butterfly of a pair with delay d (d = 256, 64, 16, 4), position p is multiplied by W_(4d)^e with e = (p mod d)(b1 + 2 b2), b1 = bit(p, log2 d + 1) and b2 = bit(p, log2 d). W_L is exp(-j 2 pi / L).

Each stage handles its butterfly outputs in one of three modes:

- grow (G): a + b and a - b are kept exactly, and the width grows by one bit;
- scale (S): a + b and a - b are halved and rounded to nearest with ties to even, (v + bit(v, 1)) >> 1, then saturated to the stage width;
- saturate (T): a + b and a - b are saturated to the stage width.

A twiddle multiplication by W_L^e takes angle alpha = e 4096 / L from the sine table below and turns (re + j im) into ((re C + im S + 2^13) >> 14, (im C - re S + 2^13) >> 14), each saturated to the width of the stage it follows. Saturation to width w clips to [-2^(w-1), 2^(w-1) - 1], and >> is an arithmetic shift.

The ingress FFT multiplies each 16-bit input by 2^3, enters with 20 bits and uses modes S, G, S, G, S, G, S, G, S, G, S for stages 0 to 10, so their output widths are 20, 21, 21, 22, 22, 23, 23, 24, 24, 25, 25. The output is (v + 4) >> 3 saturated to 16 bits. A stage that only delays the block neither scales nor saturates, so the total scaling is 2^-S(N) with S(2048) = 6 and S(1024) = S(512) = 5, as doc/datapath.rst requires.

Sine table
~~~~~~~~~~

Angles are counted in units of 2 pi / 4096. The table holds, for i = 0 to 512, c(i) = floor(2^14 cos(2 pi i / 4096) + 1/2) and s(i) = floor(2^14 sin(2 pi i / 4096) + 1/2). For an angle alpha, taken mod 4096, let q = alpha >> 10 and beta = alpha mod 1024. If beta <= 512, (c0, s0) = (c(beta), s(beta)), and otherwise (c0, s0) = (s(1024 - beta), c(1024 - beta)). Then (C, S) is (c0, s0), (-s0, c0), (-c0, -s0) or (s0, -c0) for q = 0, 1, 2 or 3. ``rtl/front/gen_sincos.py`` writes the table module from this rule.

FFT accuracy
~~~~~~~~~~~~

For a block whose exact outputs all lie inside the 16-bit range, every output component is within 1.5 LSB of the exact DFT scaled by 2^-S(N). On full-band random inputs the error is 0.5 LSB rms. Outputs that saturate carry no bound.

Outputs
~~~~~~~

Output position p of a block holds bin b = bitreverse(p). The bins that carry a logical subcarrier k (doc/datapath.rst, "Frame and symbol timing") are kept, and DC and the guard bins are dropped.

For a data symbol, each kept bin is written to the data-symbol ring on ``o_store_valid``, ``o_store_slot``, ``o_store_antenna``, ``o_store_sc`` = k and ``o_store_data``. The writes of one antenna come in FFT output order, not in k order. Every data symbol takes the next ring slot, 0 to 15 and then 0 again (0 after reset), whatever its frame. Its sequence number counts the data symbols from 0 after reset (16 bits, wrapping), so the slot is the number modulo 16. The ingress keeps one mark per slot (``o_slot_marks``): the sequence number of the symbol that the slot holds and a ``writing`` bit. Both are set when the FFT's first output of the symbol's antenna-0 block is taken, at least two cycles before the first write of the symbol, and ``writing`` is cleared with its EVENT_SYMBOL_DONE. Reset clears the marks and the counter. The detector uses the marks for its data-slot guard.

For the pilot, each antenna's spectrum passes through one of two reorder buffers and leaves in k order. ``o_pilot_valid`` is high on K consecutive cycles with ``o_pilot_sc`` = 0 to K-1 and ``o_pilot_last`` on k = K-1. ``o_pilot_antenna`` and ``o_pilot_cfg`` (the frame configuration) are held for the whole antenna. The antennas follow in order 0 to 3, and each starts at least N cycles, the N of the previous antenna, after the previous one started.

Events
~~~~~~

``o_event`` is valid for one cycle per event. Fields that the table does not list are zero.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Kind
     - Emitted
     - Fields
   * - FRAME_START
     - at a frame start that takes an armed configuration
     - cfg, symbol = 0
   * - FRAME_DROP
     - at a frame start with nothing armed
     - none
   * - FRAME_REFUSED
     - at a frame start with a configuration armed and ``i_start_room`` low
     - cfg of the refused frame, symbol = 0
   * - FRAME_CUT
     - at a frame start while a frame runs, ahead of that start's FRAME_START, FRAME_DROP or FRAME_REFUSED; also when the symbol queue is full (below)
     - cfg of the cut frame, symbol = symbols queued for the FFT, pilot included (0 when the pilot was not queued)
   * - PILOT_DONE
     - after ``o_pilot_last`` of antenna 3
     - cfg, symbol = 0, overflow, overflow_count
   * - SYMBOL_DONE
     - after the last ring write of antenna 3 of data symbol j
     - cfg, symbol = j (1 to D), slot, overflow, overflow_count
   * - FRAME_END
     - after the SYMBOL_DONE of data symbol D of a frame that was not cut
     - cfg, symbol = D

``overflow_count`` is the number of dropped samples of the symbol over the four antennas, saturating at 65535, and ``overflow`` is set when it is not zero. Events wait in priority order CUT, START or DROP or REFUSED, PILOT_DONE, SYMBOL_DONE, FRAME_END and are delayed by at most four cycles. A symbol read in a cycle in which or after its SYMBOL_DONE is on ``o_event`` returns the new data. A cut frame still gets the PILOT_DONE and SYMBOL_DONE events of the symbols it had queued, after its FRAME_CUT.

Error cases
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - stored sample with the buffer full
     - dropped, counted in its symbol's ``overflow_count``, the symbol processed as usual
   * - frame start while a frame runs (design-review case DR-4)
     - FRAME_CUT, then the new frame starts with the armed configuration; symbols already queued are processed, the symbol in progress and the rest of the old frame produce nothing
   * - frame start with nothing armed
     - FRAME_DROP, the frame's samples are ignored
   * - frame start with a configuration armed and ``i_start_room`` low
     - FRAME_REFUSED with the configuration, which is taken, and the frame's samples are ignored
   * - a symbol completes while eight symbols are queued
     - FRAME_CUT, and the symbol that completed is not queued
   * - ``i_enable`` low
     - frame starts are ignored, a running frame keeps its timing and its stored samples are dropped and counted
   * - an antenna without TUSER within 16 cycles of the frame start
     - it is aligned at its next sample, without a report

Reset
~~~~~

The ingress registers its reset, so it enters and leaves reset one cycle after ``i_rst_n``. Reset clears the frame state, the buffer pointers, the symbol queue, the slot counter, the pipeline tags and the pending events. ``o_ant_tready`` is low from the first cycle in which ``i_rst_n`` is low to the first cycle after reset, in which the registered ``i_enable`` is still low. A sample in the first cycle after reset is taken by the normal rules.

Timing
~~~~~~

The FFT latency is 2083 cycles for every N, from a sample entering to its output position leaving. A data bin is written 2 cycles after it leaves the FFT. The pilot of an antenna starts to leave the reorder buffer 5 cycles after its last FFT output. From the last sample of a pilot on the last antenna to ``o_pilot_last`` of antenna 3 takes about 4N + K + 2092 cycles (11,884 at N = 2048, K = 1600, 1.41 T at the minimum cyclic prefix).

Data-symbol ring
----------------

``bnc_symbol_store`` holds 16 slots, each with one single-port RAM of 1600 x 32 bits per antenna. A write stores one entry and reaches its RAM one cycle after it is presented. A read returns the four antennas of one slot and subcarrier SYMBOL_RD_LATENCY = 4 cycles after ``i_rd_valid``, and a read can be presented in every cycle. ``o_rd_data`` changes only in the cycle in which a read returns and holds until the next read returns.

Reads and writes pass the same one-cycle request stage in front of the RAMs (see Macro placement in the synthesis document), so a read returns exactly the writes presented before its own cycle:

.. list-table::
   :header-rows: 1

   * - Case (same slot, subcarrier and antenna)
     - Data returned by the read
   * - Write in cycle t, read in cycle t + 1 or later
     - the written entry
   * - Read in cycle t, write in cycle t + 1 or later, also while the read is still in flight (t + 1 to t + 3)
     - the entry before the write
   * - Read and write of the same slot in cycle t
     - not allowed, and an assertion checks it. The write is stored and the read returns undefined data

The store registers ``i_rst_n`` once, so it enters and leaves reset one cycle after ``i_rst_n`` falls and rises, and a request presented in reset is ignored. A write presented in the last cycle before reset is still stored, in the first reset cycle, and a read presented in any of the last three cycles before reset returns nothing, so ``o_rd_data`` keeps its value. Reset does not clear the contents. The ring never holds pilots.

Channel estimator
-----------------

The estimator follows the frequency-domain least-squares method with time-domain truncation of the "Hardware implementation of MIMO transceiver" dissertation (Paper I, section 4.1, "Channel estimator"), with one Zadoff-Chu sequence for all layers and one cyclic shift per layer. It estimates each interval of the band separately. An interval is a run of allocated subcarriers between two consecutive allocation boundaries, taken over all layers together, and the band edges and DC count as boundaries. Every estimate therefore depends only on the pilot values of its own interval, and a user's estimate never changes when the channel of a user on other subcarriers changes. Users that share subcarriers on different layers share their pilots, so their estimates depend on each other through the residual leakage between layer windows.

Each interval is placed at the start of a power-of-two block. The rest of the block holds a smooth bridge from the interval's end back to its start, so the periodic block has no jump for the inverse transform to spread. The block then passes through an inverse FFT, one tap window per layer and the layer transforms. Each interval also gets its own noise variance, from the taps of its block that lie outside every window, and the value is stored with the interval's channel-ring entries.

Pilot input
~~~~~~~~~~~

The estimator takes the pilot spectra of the four antennas of a frame in order 0 to 3. Each antenna's K values must arrive on consecutive cycles with k = 0 to K-1, and an antenna may start no earlier than N cycles after the previous one started. ``i_pilot_last`` must be high exactly on k = K-1. The configuration of antenna 0 decides the frame. The estimator has no ready, and the ingress meets these rules by construction. The estimator registers ``i_rst_n`` once, so it enters and leaves reset one cycle after ``i_rst_n`` falls and rises.

Despreading
~~~~~~~~~~~

For each antenna the Zadoff-Chu sequence is generated from k = 0. With m = k mod Nzc and phi = (u m (m + 1) / 2) mod Nzc, its angle is

   alpha(k) = floor((4096 phi + floor(Nzc / 2)) / Nzc) mod 4096

so z(k) = C(alpha) - j S(alpha) stands for exp(-j pi u m (m + 1) / Nzc). The despread value is D(k) = Y(k) conj(z(k)) with 4 fraction bits: D_re = (Y_re C - Y_im S + 2^9) >> 10 and D_im = (Y_im C + Y_re S + 2^9) >> 10, saturated to 21 bits. The hardware forms alpha with additions only, after one 12-step division of 4096 u by Nzc per antenna.

Intervals
~~~~~~~~~

The boundaries of a frame are k = 0, K/2 and K, and FIRST and LAST + 1 of every active range of every job in ``i_jobs`` whose ``valid`` is set and whose ``frame_id`` is the frame's, whatever its other state. A subcarrier is allocated when one of those ranges contains it. The intervals are the runs between consecutive boundaries whose subcarriers are all allocated, in increasing k. Unallocated subcarriers are not estimated, and their channel-ring entries are written with zero.

Admission for a frame closes at its frame start, so the job set is fixed before the pilot arrives. As each antenna of the pilot streams in, the estimator compares every subcarrier k with the 256 range ends of ``i_jobs`` to find the boundary after k and whether a range covers k, and so follows the runs between boundaries. The runs give each antenna's end-value slots, and antenna 0 writes the interval table. The jobs of the frame must stay in ``i_jobs`` until the frame is reported on ``o_chan_frame``.

The estimator relies on two rules that the host enforces (interface specification, frame configuration and job validation) and does not check them itself:

- every active range has FIRST and LAST + 1 on a multiple of 32 (job reason GRID);
- K is a multiple of 64, so DC at K/2 lies on the same grid.

The host also limits TAP_WINDOW to 7N/32 (448, 224 and 112 at N = 2048, 1024 and 512). The estimator does not need that limit, because every block's window is capped at 7P/32 taps on its own (Windows and noise). The limit keeps the cap from narrowing a window below the TAP_WINDOW that was programmed.

Every interval of a valid frame is then a multiple of 32 subcarriers long, at least 32, so the bridge finds six values of each residue class at both ends. A frame has at most K/32 = 50 intervals, the size of the interval table. The rules concern each range alone, so no check across the jobs of a frame is needed. The estimator accepts any allocation and estimates intervals off the grid by the same rules, but the limits and the accuracy figures below hold for valid frames only. Intervals after the 50th, which only a frame that the host refuses can have, are not estimated and their entries are written with zero. An allocation that starts at k = 0 or ends at k = K-1 needs no rule of its own, because the band edge is an interval end like any other.

Blocks
~~~~~~

An interval of L subcarriers starting at k0 is estimated in a block of P points, the smallest power of two of at least 64 with P >= L + max(16, ceil(L / 8)). This rule is the only definition. The table lists the grid lengths.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Interval length L
     - Block size P
   * - 32
     - 64
   * - 64 and 96
     - 128
   * - 128 to 224
     - 256
   * - 256 to 448
     - 512
   * - 480 to 800
     - 1024

Intervals never cross DC, so L <= K/2 <= 800 and P <= 1024. P is at most 2L for every grid length except 480, which takes 1024 = 2L + 64. A half of the band holds at most one interval of 480, and such an interval needs K >= 960, which only N = 2048 allows. The block sizes of a frame therefore add up to at most 2K at N = 512 and 1024 (896 and 1792) and to at most 2K + 128 = 3328 at N = 2048, which is below 2N at every FFT size.

The block input is u(m) = D(k0 + m) for m < L, followed by the bridge at m = L to P - 1. Within an interval the FFT bins are consecutive, so D(k0 + m) = sum over layers l of H_l (-j)^(l (b0 + m)) plus noise, where b0 is the bin of k0 (N - K/2 + k0 for k0 < K/2, k0 - K/2 + 1 otherwise). Each residue class c = m mod 4 is therefore a fixed mixture of the four layers' smooth channels, and the bridge is built for each class from its own values. Real and imaginary parts are bridged alike and separately.

Bridge
~~~~~~

Class c has its last interval position at e = c + 4 floor((L - 1 - c) / 4) and reaches its first position again, c + P, after S = (c + P - e) / 4 steps of 4. The bridge fills u(e + 4j) for j = 1 to S - 1 with a quintic whose value, slope and curvature continue the class at both ends. With y_i = u(e - 4i) and z_i = u(c + 4i) for i = 0 to 5:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Rule
   * - end terms
     - P0 = y0, G0 = 3 y0 - 4 y1 + y2, C0 = 5 y0 - y1 - 4 y2 - 4 y3 - y4 + 5 y5
   * - start terms
     - P1 = z0, G1 = -(3 z0 - 4 z1 + z2), C1 = 5 z0 - z1 - 4 z2 - 4 z3 - z4 + 5 z5
   * - scaled terms
     - V0 = G0 S, V1 = G1 S, A0 = C0 S^2, A1 = C1 S^2, delta = P1 - P0
   * - coefficients
     - b0 = 56 P0, b1 = 28 V0, b2 = A0, b3 = 560 delta - 168 V0 - 112 V1 - 3 A0 + A1, b4 = -840 delta + 224 V0 + 196 V1 + 3 A0 - 2 A1, b5 = 336 delta - 84 (V0 + V1) - A0 + A1
   * - step fraction
     - R = floor(2^20 / S), t = j R
   * - evaluation
     - a = b5, then a = b_i + ((a t + 2^19) >> 20) for i = 4, 3, 2, 1, 0
   * - fill
     - u(e + 4j) = (a 299593 + 2^23) >> 24, saturated to 21 bits

G/2 and C/28 are the slope and curvature of the least-squares quadratics through three and six values of the class, and 299593 / 2^24 stands for 1/56. S is at most 143, the coefficients and the running value a fit in 45 bits, and a class that is constant is bridged exactly.

The curvature terms keep the bridge's residual out of the windows' surroundings. A cubic bridge that continues only value and slope leaves two estimates of the users-on-every-layer case in the accuracy table worse than -25 dB (worst -23.0 dB) and reads noise_var up to +0.87 dB high at N = 512 and 40 dB SNR. The curvature is taken over six values rather than three because each extra value lowers the noise that the bridge carries into the estimates next to an interval end.

Inverse transform
~~~~~~~~~~~~~~~~~

Each antenna's block goes through the FFT above with re and im swapped at its input and output, 21-bit values and mode S at every stage. Only the stages whose delay is below P act, so the taps are t(n) = (1/P) sum over m of u(m) exp(+j 2 pi m n / P), with 4 fraction bits. Output position p holds tap n = bitreverse(p) over log2(P) bits.

Windows and noise
~~~~~~~~~~~~~~~~~

A block has quarters of Q = P/4 taps, layer l's response starts at tap l Q, and the window keeps W_P = min(ceil(W P / N) + 16, 7P/32) taps per layer, where W = tap_window. The window is centred on the start of the response, with lead = floor(W_P / 2) taps ahead of it, because the bridge leaves its residual energy on both sides of each response. Tap n belongs to layer l < L (L = num_layers) when r = (n + lead) mod P has floor(r / Q) = l and r mod Q < W_P. With the lead at half the window, a response is kept for W/2 samples of delay after its start and W/2 before it, and the margin W_P - ceil(W P / N) is shared between the two sides.

The margin is the full 16 taps, 8 on each side, only while ceil(W P / N) <= 7P/32 - 16, which holds for W up to 3N/32 in blocks of 128 points, 5N/32 in blocks of 256, 3N/16 in blocks of 512 and 13N/64 in blocks of 1024. Above that the 7P/32 limit takes part of it. Blocks of 64 points have W_P = 14 for every W. At N = 2048 and W = 256 they keep 3 taps on each side beyond the scaled window and blocks of 128 keep 6, and at W = 7N/32 no block has any margin.

TAP_WINDOW is the span of delays, in samples, that each layer's window passes, half of it after the start of the response. It must be at least twice the delay spread of every channel of the frame. It does not set how well a response inside the window is estimated. A path d samples after the first turns each residue class by 8 pi d / N per step of four subcarriers, and the bridge, a quintic fitted to six values at each end of the class, follows such a turn closely only up to about pi/4 per step. The estimate error therefore grows with d/N and with shorter intervals, and hardly depends on W. The delay spread that the estimator supports is given under Accuracy, and it does not grow with CP_LEN or TAP_WINDOW.

The scaled part ceil(W P / N) follows the delay spread, which takes P/N as many taps in a block as in the N-point symbol. The 16 added taps hold what does not shrink with the block: a delay that falls between taps, and the bridge's residual, spread each response over several taps on both sides whatever P is. Without them a block of 256 points at N = 2048 and W = 64 keeps 8 taps, and at 40 dB SNR the estimates of eight users of 192 and 224 subcarriers on four layers lie only 27 to 36 dB below the channel. The price is noise. An estimate inside the interval carries about W_P / P of the pilot's noise variance per subcarrier, 10.3 dB below it for 24 taps of 256 instead of 15 dB for 8, and the bridge adds to that near the interval ends (Accuracy). The limit of 7P/32 leaves a gap of at least P/32 taps between windows for the noise taps, whatever TAP_WINDOW is.

Tap n is a noise tap when o = r mod Q lies in the middle third of the gap between windows, W_P + floor(G/3) <= o < W_P + floor(2G/3) with G = Q - W_P, in all four quarters whatever L is. A block has M = 4 (floor(2G/3) - floor(G/3)) noise taps per antenna, and W_P is at most 7P/32, so G >= 2 and M >= 4 in every block. With E the sum of t_re^2 + t_im^2 over the noise taps of the block's four antennas, in units of 2^-8 LSB^2, interval i of L subcarriers in a block of P points has

   E_i = P^2 E, weight_i = max(16 M L - F(P, W_P), 0)

and the noise variance

   noise_var_i = min(floor(16 E_i / (4 weight_i)), 2^32 - 1)

which is the per-antenna, per-subcarrier noise variance of the pilot spectrum over that interval, in FFT-output LSB^2 with 8 fraction bits. E_i needs 72 bits and weight_i 22 bits. Every block has M >= 4 noise taps, and weight_i is positive for every interval of a valid frame (the smallest is 1106), so noise_var_i is always defined. Only an interval off the 32-subcarrier grid, which the host refuses, can have weight_i = 0, and its noise_var_i is then 0. The value saturates at 2^32 - 1 (2^24 LSB^2). Honest noise stays far below it, but the signal energy of a wrong pilot sequence at 30 and 40 dB SNR reaches it with the 12 dB back-off of the test stimulus (``top_iso_pilot_root``). It has no floor of its own and is 0 when the noise taps carry no energy. The Gram unit applies NOISE_FLOOR to it (channel inversion specification, Normalization).

The frame's noise_var, reported on ``o_chan_frame``, is the value pooled over the frame's intervals, as in the previous revision:

   noise_var = min(floor(16 (sum over i of E_i) / (4 (sum over i of weight_i))), 2^32 - 1)

and 0 when the weights add up to 0. The sums need 80 and 28 bits. The pooled value is status only. No unit uses it, and the host shows it in NOISE_VAR (interface specification, Noise variance).

An interval's four antenna blocks pass through the two lanes at different times, and they leave the inverse FFT in any order. Each block adds its energy to the interval's sums as its taps leave the inverse FFT, and antenna 0's block adds the weight. When the fourth block has been added, a bit-serial long division (no divide operator) forms noise_var_i in 34 cycles. Each antenna's blocks enter the inverse FFT at least P cycles apart, so interval i + 1 is complete at least P_(i+1) cycles after interval i. At the shortest interval (L = 32, P = 64) one division is needed at most every 64 cycles, and one divider keeps up.

The value is then written to the noise bank of the channel ring (Channel ring) at the entries of the interval's L subcarriers, one per cycle, which also takes less than the P cycles before the next interval can be complete. The noise-bank entries of unallocated subcarriers and of intervals past the 50th are written with 0, together with antenna 0's zero writes. Every noise-bank write of a frame is made before the frame is reported on ``o_chan_frame``, and the Gram unit reads a frame only after its report, so it never reads a noise variance before the value is in. Assertions check that a frame is reported only when none of its intervals waits for its value or its writes, and that no noise write belongs to a frame that has been reported.

Without the bridge a noise tap would carry L / P^2 of the white-noise variance. The bridge is built from the interval's own noisy end values, so its noise is correlated with the interval's and removes part of the noise-tap energy, about 14 subcarriers' worth per noise tap whatever L is. Left uncorrected, this reads 2.1 to 2.9 dB low for intervals of 32 and 1.0 to 1.2 dB low for 64. F(P, W_P) is a constant table of that loss for each block size and window width (496 entries of 17 bits, with 4 fraction bits). An entry is 16 (M L_ref - P^2 g) rounded, where g is the sum over the block's noise taps of the squared magnitudes of the linear map from the interval's values to the taps (the bridge with its quantized step fraction, then the inverse transform) and L_ref is the shortest grid length of the block size (32, 64, 128, 256 and 480 for P = 64 to 1024). The weight then matches P^2 g within 0.01 dB for every grid length and every W_P. The table is generated by ``chest_interval.noise_deficit`` in the model.

Because every interval has its own noise variance, a pilot fault reaches only the intervals that the faulty user's subcarriers occupy. A user that sends a wrong pilot sequence, or no pilot, or whose channel has a longer delay spread than the estimator supports (Accuracy), changes the estimates and noise_var_i of those intervals, and every channel-ring entry of the other intervals stays bit-identical, given the same pilot values on their subcarriers. Seen from the antennas, the faulty signal also changes the rounding of the ingress FFT on every bin by up to 2 LSB, which moves the other intervals' noise_var_i by up to about 0.05 dB, so the top-level pilot-fault tests compare the other users' decoded data and completions rather than their sigma^2. A wrong sequence puts the user's signal energy into the noise taps of its intervals and raises their noise_var_i. With a wrong root at N = 2048 and 40 dB SNR it raised the pooled value of the previous revision by 37 dB, and its own intervals by more. The users on other layers of the same subcarriers share those intervals and their pilot, so their estimates and sigma^2 are not isolated from the fault. This is a limit of isolation: a pilot fault is confined to its intervals, and only users on other subcarriers are protected from it. The frame's pooled noise_var, which the host shows, still includes the faulty intervals, but no unit uses it.

Each noise_var_i rests on the noise taps of its own block alone, 4M complex values. An interval of 32 in a block of 64 points has M = 4, 16 values, so its noise_var_i scatters by about 1/4 of its value (about 1 dB) from draw to draw, against about 0.2 dB for a whole-band interval of 800 at W = 256. This follows from the count of noise taps, and ``front_chest_noise`` measures the scatter (Measured results).

Layer transforms
~~~~~~~~~~~~~~~~

The window of layer l, v_l(q) = t((l Q - lead + q) mod P) for q < W_P and 0 for W_P <= q < Q, becomes P frequency points through four Q-point transforms. Sub-block c (c = 0 to 3) feeds x_c(q) = v_l(q) W_P^(q c), a twiddle multiplication with angle q c 4096 / P saturated to 24 bits, into the FFT above restricted to its stages with delay below Q, in mode T with 24-bit values. The output at in-block position r of sub-block c is V_l(m) for m = c + 4 bitreverse(r), bitreverse over log2(Q) bits. Layers at or above L are fed zeros.

The estimate is H_l(k0 + m) = V_l(m) W_P^(-m lead) j^(l b0) for m < L. It is formed as one twiddle multiplication with angle ((-m lead) mod P) 4096 / P kept at full width, then (-l b0) mod 4 turns of (re, im) to (im, -re), then (v + 2^17) >> 18 saturated to 16 bits. H_l has the LSB of an FFT output sample, so that Y(k) = sum over l of H_l(k) p_l(k) plus noise. Positions m >= L are dropped.

Lanes and sequencing
~~~~~~~~~~~~~~~~~~~~

The estimator has two lanes. Lane 0 takes antennas 0 and 2 and lane 1 antennas 1 and 3, so the lanes write disjoint banks of the channel ring. Each lane has its own block reader, bridge unit, inverse FFT of up to 1024 points, window store and four layer pipelines, one per layer, each an FFT of up to 256 points. A lane takes one point per cycle, so a block occupies its inverse FFT for P cycles and its four layer pipelines for P cycles, which is four estimate points per cycle per lane.

Despread values go to one buffer per antenna. As they arrive, the values of every run between boundaries are also written to the antenna's end-value store, in the slot of the run's table index: the first 24 to positions 0 to 23 of the slot and every later value o of the run to position 24 + (o mod 32). The last 24 values of an interval are then the latest ones at their positions, and the first 24 are never overwritten, so every interval keeps its end values until its block has been bridged, however many intervals wait. A run that turns out not to be an interval leaves its values in the slot of the next interval, which overwrites every position it reads. Runs past the 50th interval are not stored.

An interval has arrived 26 cycles after its last pilot value. Blocks of an antenna are taken in interval order, and the antennas of a lane in order. The bridge unit prepares the coefficients of a block from the store in 54 cycles, 48 of them reading the 48 end values. It holds two coefficient sets, so the preparation of block i starts at the first cycle at which

- its interval has arrived;
- the preparation of block i - 1 is over;
- block i - 1 has entered the inverse FFT (a cycle after its first point), so the set of block i - 2 is free.

Block i enters the bridge and the inverse FFT at the first cycle s_i at which

- its coefficients are ready (s_i >= start of its preparation + 54);
- the previous block has entered (s_i >= s_(i-1) + P_(i-1));
- every layer's window store has room for its W_P taps, counting the taps of every block that has entered and whose layer transforms are not over.

Each layer pipeline has a window store of 1024 taps per lane, used as a circular buffer. A block's window taps are written as they leave the inverse FFT, 18 cycles of bridge latency and 1053 cycles of inverse FFT latency after the block enters. Its windows are complete at w_i = s_i + 1075 + P_i. Its layer transforms start at lambda_i = max(w_i, lambda_(i-1) + P_(i-1) + 1), and its taps are freed at lambda_i + P_i. The room rule makes the inverse FFT wait rather than overwrite the windows of a large block that is still being transformed when several small blocks follow it. With W_P at most 7P/32 the store holds the windows of four 1024-point blocks, and the room rule was never found to delay a block of a valid frame (schedule below).

Each lane writes the estimates of a block in the order of the layer transform outputs, the last one at lambda_i + P_i + 293. It writes zero to the channel-ring entries of the unallocated subcarriers of its two antennas, and of the intervals past the 50th, once antenna 0 of the frame has fully arrived (the interval table is then complete), in cycles in which it writes no estimate. A lane writes 2K entries per frame, at most 1.75N, and antenna 3 ends 3N after antenna 0, so the zero writes end before antenna 3's last pilot value and never delay an estimate.

The estimator holds two frames: two interval tables, two frame records, two pooled noise sums and two sets of 50 interval noise sums. A lane starts the blocks of a frame only after the last write of the previous frame, so a frame whose pilot follows the previous pilot closely (a frame cut after its pilot) waits for the lane rather than mixing with it.

Buffers
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Buffer
     - Organization
     - Size
   * - despread buffer
     - one per antenna, 1600 x 42 bits, one-read-one-write
     - 269 kbit
   * - interval table
     - two frames of 50 entries of 26 bits (first subcarrier, length, log2 of the block size)
     - 2.6 kbit
   * - end-value store
     - one per antenna, 50 slots of 56 values, 2800 x 42 bits, one-read-one-write
     - 470 kbit
   * - bridge coefficients
     - per lane, two sets of 4 classes x 2 components x 6 coefficients x 48 bits, and the step fractions
     - 9.5 kbit for both lanes
   * - window store
     - per lane and layer, 1024 taps x 42 bits, one-read-one-write
     - 344 kbit for both lanes
   * - inverse FFT delays
     - per lane, 1023 words of 42 bits
     - 86 kbit for both lanes
   * - layer FFT delays
     - per lane, four pipelines of 255 words of 48 bits
     - 98 kbit for both lanes
   * - noise deficit table
     - constant, 496 entries of 17 bits
     - 8.4 kbit
   * - interval noise sums
     - two frames of 64 entries of 80 + 28 bits (energy and weight), one-read-one-write, and a 2-bit count of blocks per entry in registers
     - 13.8 kbit

Each antenna has its own despread buffer and end-value store, so both are overwritten only by the same antenna of the next frame, at least two symbol periods later.

Cycle budget
~~~~~~~~~~~~

A lane spends the sum of P over the frame's intervals on each of its antennas, at most 2K + 128 (above), and receives an antenna every 2N cycles. It therefore keeps pace with the pilot at every FFT size. The time from the last pilot value of antenna 3 (``o_pilot_last``) to the last channel entry follows from the sequencing rules above. The table gives it at N = 2048, K = 1600 and T = 8448 cycles, with antennas N cycles apart, as measured on the RTL by the estimator tests named. A cycle schedule of the sequencing rules (``chest_interval.schedule`` in the model) gives the same figures to the cycle. The worst case is a search of that schedule over the listed shapes and 6000 random grid allocations at each of TAP_WINDOW = N/8 and 7N/32 (``make chest-compare``), not a proof.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 10 26

   * - Case at N = 2048, K = 1600
     - sum of P
     - cycles
     - T
     - measured by
   * - one user over the whole band (two intervals of 800)
     - 2048
     - 3721
     - 0.44
     - ``make unit-front_chest``
   * - 50 intervals of 32
     - 3200
     - 3193
     - 0.38
     - ``make unit-front_chest``
   * - worst found: per half 480, 32, 32 and 256
     - 3328
     - 4687
     - 0.55
     - ``make unit-front_chest_sizes``

At N = 1024 and K = 896 the schedule gives 2537 cycles for the whole band and 3087 for the worst found, and at N = 512 and K = 448 1993 (measured by ``make unit-front_chest_sizes``) and 2290. The whole-band estimator of the previous revision took 5170 cycles (0.61 T).

Size changes
~~~~~~~~~~~~

Every block carries its frame's configuration. The block size depends only on the interval length, and W_P, the angles and the noise scaling follow each block's own N, so blocks of frames with different N follow each other in a lane without a flush. ``front_chest_sizes`` runs 2048, 512 and 1024-point frames back to back, and a 512-point frame whose pilot follows a 2048-point pilot as closely as a frame cut after its pilot allows. An assertion checks that a lane has issued every block of an antenna before that antenna's next pilot arrives.

Channel ring regions
~~~~~~~~~~~~~~~~~~~~

A frame takes K consecutive entries from where the previous frame ended (entry 0 after reset), wrapping from 3199 to 0, so subcarrier k is at entry (base + k) mod 3200. The region is allocated when antenna 0's first despread value reaches the interval table, 24 cycles after antenna 0's first pilot value, so that the region is known before the first estimate of a short first interval. If fewer than K entries are free, or eight frames are already held, the frame is lost (design-review case DR-3): none of its entries is written, and ``o_chan_frame`` reports it with ``lost`` = 1. Each ``i_chan_release`` pulse frees the oldest frame still held. A lost frame holds nothing and must not be released, and a release with nothing held is an error that an assertion reports.

Outputs
~~~~~~~

``o_chan_wr_*`` has one write port per lane. Each writes the four layers of one antenna and one entry. Port 0 writes antennas 0 and 2 and port 1 antennas 1 and 3, so the two ports can write in the same cycle, and each lane writes its blocks in the order of the layer transform outputs. ``o_noise_wr_*`` writes the noise bank, one entry per cycle (Windows and noise). ``o_chan_frame`` is valid for one cycle, after the last write of both lanes, the last noise-bank write and the division of the pooled value, with the frame's cfg, base, pooled noise_var and lost. Frames are reported in order, exactly once for every frame whose antenna 0 reached the estimator, and an assertion checks it.

Accuracy
~~~~~~~~

The figures come from the bit-exact model (``make chest-compare``, candidate quintic, and the model tests named). Its delay-spread and cost figures can be run alone with ``dv/model/chest_compare.py --parts delay cost``. The test channels are Kronecker channels with exponential correlation 0.5 at the receiver and 0.3 at the transmitter and taps at 0, 3, 7 and 12 samples, and noise_var is compared with the noise actually present in the pilot spectrum, over draws that do not clip. "Short" allocations split the band into intervals of 32 and 64 subcarriers. In the two-path cases, the user on layer 0 has two equal paths d samples apart and users on layers 1 to 3 of the same subcarriers have flat channels, and the error of the other users is the worst of the three.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Result
   * - three users on one layer, flat channels +1, -1 and 0.7 + 0.7j (the ``front_chest_boundary`` stimulus), noise-free
     - every estimate below -56.9 dB of its own user's channel
   * - different users on every layer, 13 users with their own channels, N = 2048, W = 256, noise-free
     - every estimate below -25.6 dB of its own user's channel
   * - one user's channel changed
     - estimates on every other subcarrier bit-identical, up to 2.24 LSB change on subcarriers shared on other layers
   * - eight users of 192 and 224 subcarriers on four layers, one channel, N = 2048, K = 1600, W = 64, 40 dB, the two frames of ``top_load_short``
     - -48.1 to -51.3 dB per user, -43.9 to -47.6 dB on the 8 subcarriers at each interval end
   * - pooled noise_var, N = 2048 and 1024, K = 1600 and 896, whole band and short, W = N/8, 10 to 40 dB SNR
     - within -0.54 to +0.57 dB
   * - pooled noise_var, N = 512, K = 448, whole band and short, 10 to 30 dB SNR
     - within -0.53 to +0.70 dB
   * - pooled noise_var, N = 512, K = 448, 40 dB SNR
     - +0.12 to +0.76 dB whole band, +0.26 to +0.62 dB short
   * - allocations at both band edges, N = 512, K = 448, 40 dB, 16 outermost subcarriers
     - -42.8 dB
   * - full-size single-user case of ``top_full`` at 40 dB, four seeds
     - 32 of 32 codewords pass in each, as with the true channel
   * - two paths, N = 2048, W = 448, intervals of 800, noise-free
     - -27.2 dB for the two-path user and -29.6 dB for the others at d = 160, -22.4 and -25.2 dB at d = 200
   * - two paths, N = 512, W = 64, intervals of 224, d = 24, noise-free
     - -31.2 dB for the two-path user, -34.2 dB for the others
   * - two paths, N = 512, W = 112, intervals of 32, d = 40, noise-free
     - -13.3 dB for the two-path user, -15.5 dB for the others
   * - pooled noise_var, two paths, N = 2048, W = 448, intervals of 800, the two-path user on one half, noise 40 dB below each layer, two draws
     - +8.9 to +9.0 dB at d = 160, +16.3 to +16.4 dB at d = 200 (+19.2 to +19.3 dB with the two-path user on both halves)
   * - pooled noise_var, two paths, N = 512, W = 112, intervals of 32, d = 40, 40 dB, two draws
     - +21.7 to +21.8 dB with the two-path user on one interval of 14, +33.1 dB on all 14
   * - pooled noise_var, two paths at the supported delay spread, 40 dB, two draws
     - +0.3 to +0.5 dB at N = 2048, W = 256, intervals of 800, d = 64, and +0.2 to +0.6 dB at N = 512, W = 112, intervals of 32, d = 8

The estimate of a channel is accurate only while its delay spread stays within the bound below, which is set by the bridge and not by the window (Windows and noise). The table (``make chest-compare``) gives, for each interval length, the largest d on a grid of N/256 up to which every two-path delay keeps the estimates of all four users at or below -40 dB of their channels, at both TAP_WINDOW = N/8 and 7N/32.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Interval length
     - N = 2048
     - N = 1024
     - N = 512
   * - 32
     - 40
     - 16
     - 10
   * - 64
     - 40
     - 24
     - 12
   * - 96 and 128
     - 48
     - 24
     - 12
   * - 160 to 352
     - 56
     - 28
     - 14
   * - 384 to 448
     - 64
     - 32
     - no such interval
   * - 480
     - 56
     - no such interval
     - no such interval
   * - 512 to 768
     - 64
     - no such interval
     - no such interval
   * - 800
     - 72
     - no such interval
     - no such interval

The supported delay spread is therefore N/64 samples for every valid allocation (32, 16 and 8 at N = 2048, 1024 and 512), and up to N/32, the shortest cyclic prefix, only in intervals of 384 subcarriers and more. On the RTL, ``make unit-front_chest_spread_n64`` runs two paths N/64 apart in 68 intervals of 32 to 800 subcarriers at every N and both window widths, and every layer stays at or below -48.0 dB. ``make unit-front_chest_spread`` runs the same intervals at the d of the table, and 3 of them, at N = 1024 (64 subcarriers at d = 24 and 160 at d = 28), read up to -39.1 dB, because the table was measured on one interval position and one set of channel phases. It is a listed known failure. A user whose delay spread exceeds the bound of its intervals degrades its own estimate and noise_var_i and those of the users that share its subcarriers on other layers, even when TAP_WINDOW covers the delay. The pooled noise_var rows of the accuracy table above show how far such a user raises the noise taps of its intervals. The 12-sample test channel is beyond the bound of intervals of 32 at N = 512 and at the bound of intervals of 64 to 128.

The noise figures rest on four draws per point, and at N = 512 single draws scatter more than four show. Over ten draws per point N = 512 reads +0.37 dB (whole band) and +0.51 dB (short) high on average at 40 dB SNR, with standard deviations of 0.26 and 0.18 dB, and +0.02 and -0.02 dB with 0.38 dB at 10 dB SNR. The scatter comes from the few noise-only degrees of freedom of short blocks, where the windows take up to 7/8 of the taps. The bias at 40 dB is the signal's own leakage into the noise taps, which lies 51 to 56 dB below the pilot power at N = 512 without noise, against 66 dB at N = 1024 and 2048. At N = 512 the 12-sample delay of the test channel turns each residue class by 0.59 rad per step of 4 subcarriers, which a quintic bridge of 8 steps (an interval of 224 in a block of 256) follows less closely than at the larger sizes.

An estimate carries about W_P / P of the pilot noise, so its cost against the true channel depends mostly on the block size, and blocks of 64 points keep 14 taps at every W. The table gives the cost with four layers at 40 dB SNR on the test channel, over four draws per row. The estimate noise is the difference between the estimates of the noisy pilot and of the same pilot without noise, and the error is the difference from the true channel, both per antenna and layer against the noise present in the pilot spectrum. The SINR loss compares the post-MMSE SINR of every subcarrier and layer with the filter and the detector bias computed from the true channel against those computed from the estimate, both with the true noise variance, and is averaged in dB.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Case
     - Estimate noise (dB)
     - Error (dB)
     - SINR loss (dB)
   * - N = 2048, whole band, W = 64
     - -12.7 to -11.8
     - -12.6 to -11.7
     - 0.74 to 0.91
   * - N = 2048, whole band, W = 256
     - -8.5 to -8.4
     - -8.5 to -8.3
     - 1.82 to 1.92
   * - N = 2048, intervals of 32, W = 64 or 256
     - -5.6
     - -5.6 to -5.5
     - 2.90 to 2.95
   * - N = 1024, whole band, W = 64
     - -10.1 to -9.8
     - -10.0 to -9.6
     - 1.38 to 1.47
   * - N = 1024, whole band, W = 128
     - -8.0 to -7.8
     - -7.9 to -7.8
     - 2.03 to 2.16
   * - N = 1024, intervals of 32, W = 64 or 128
     - -5.7 to -5.6
     - -5.6 to -5.4
     - 2.93 to 2.98
   * - N = 512, whole band, W = 64
     - -7.2 to -7.0
     - -6.1 to -5.3
     - 2.47 to 2.64
   * - N = 512, intervals of 32, W = 64
     - -5.8 to -5.6
     - -2.0 to -1.1
     - 3.45 to 3.74

At N = 512 the error lies well above the estimate noise, because the 12-sample test channel is at or beyond the supported delay spread there. With the previous window rule, ceil(W P / N) taps without the margin, the estimate noise at W = N/8 is 0.4 to 1.6 dB lower and the SINR loss up to 0.6 dB lower. At W = 64, however, intervals of 32 then lose 22.8 to 25.0 dB at N = 2048 and 13.9 to 16.1 dB at N = 1024, because a window of two taps of 64 cannot hold the response.

Decoding with the estimate is compared with decoding with the true channel, both with the estimate's noise_var, in the model test ``test_chest_users`` at N = 2048, K = 1600, four layers, 256-QAM, the rate-5/6 code of the load tests, W = 64 and 40 dB SNR.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case, seeds 1 to 3
     - Codewords that pass with the estimate of those that pass with the true channel
   * - one user over the whole band, two data symbols, 32 codewords per seed
     - every one
   * - eight users of 192 and 224 subcarriers, one data symbol, two codewords per user, each user with its own channel
     - 48 of 48
   * - the same with one channel for all users
     - 44 of 45, the one lost in seed 1 (an expected failure of the test)

The estimate's own noise is 10.3 dB below the pilot noise in the blocks of 256 points of the eight-user case, and the errors of the four layers add in every antenna, so the channel error comes to about 4 dB below the noise and lowers the detector SINR by about 1.5 dB against the true channel. A codeword closer than that to its threshold can fail with the estimate alone. Allocations of 32 subcarriers cost about 3 dB (table above), and no decoding comparison has been run for them.

Channel ring
------------

``bnc_channel_ring`` holds 3200 entries in sixteen one-read-one-write RAMs, one per antenna and layer, and a seventeenth, the noise bank, of 3200 x 32 bits. An entry holds the sixteen channel values of one subcarrier and the noise variance of its interval (0 for an unallocated subcarrier). The channel banks have two write ports, port a mod 2 writing antenna a, and a write stores the four layers of one antenna. The noise bank has a write port of its own. A read returns the sixteen values and the noise variance of one entry CHAN_RD_LATENCY = 2 cycles after ``i_rd_valid``. A write and a read may meet in one cycle, and a read of the entry being written returns the old value.

Measured results
----------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - FFT throughput
     - 4N cycles per symbol sustained (8192 at N = 2048)
   * - FFT error, random full-band inputs
     - 0.5 LSB rms, below 0.9 LSB worst component
   * - FFT latency
     - 2083 cycles, every N
   * - estimator inverse FFT (stages 1 to 10) and layer FFT (stages 3 to 10) latency, ``make unit-front_fft``
     - 1053 and 278 cycles, bit-exact to the full structure
   * - last pilot sample in to ``o_pilot_last`` of antenna 3, N = 2048, K = 1600, Ncp = 64
     - 11,884 cycles (1.41 T)
   * - estimator, last pilot value to last channel or noise entry, N = 2048, K = 1600, longest schedule shape, ``make unit-front_chest_sizes``
     - 4687 cycles (0.55 T), the same as before the noise bank
   * - estimator against the interval model, 9 frames of N = 512 to 2048 with 1 to 50 intervals, ``make unit-front_chest``
     - 123,904 estimates, every noise-bank entry and every pooled noise_var bit-exact
   * - noise_var_i against the noise present, whole band, N = 512 to 2048, 10 to 40 dB SNR, 24 intervals, ``make unit-front_chest_noise``
     - within 0.74 dB (pooled value within 0.40 dB)
   * - noise_var_i against the noise present, 158 intervals of 32 to 96 at N = 512 to 2048, 10 and 40 dB SNR, delays within N/64, ``make unit-front_chest_noise``
     - worst 3.21 dB off, rms 1.05 dB over all 182 intervals of the test (pooled value within 0.29 dB)
   * - a wrong Zadoff-Chu root on one user of four layers, N = 2048, 40 dB SNR, ``make unit-front_chest_isolation``
     - every estimate and noise_var outside its intervals bit-identical, its intervals' noise_var 11.3 to 41.7 dB higher
   * - full-size single-user case at 40 dB on the RTL, ``dv/run_top.sh top_full`` in ``make test``
     - 32 of 32 codewords pass CRC, as with the true channel

Known issues
------------

- Frames of 512 and 1024 points take the latency of the 2048-point ingress FFT.
- The estimator supports a delay spread of N/64 samples in every valid allocation and up to about N/32 only in intervals of 384 subcarriers and more (Accuracy). A user whose delay spread exceeds that bound degrades its own estimate and noise variance and those of the users that share its subcarriers on other layers, even when the delay lies well inside TAP_WINDOW. At N = 2048, W = 448 and d = 200 its own estimate is at -22.4 dB and the others at -25.2 dB.
- The delay-spread table is up to 0.9 dB optimistic at some interval positions and phases (``front_chest_spread``, a known failure). The N/64 bound holds in every interval tested.
- A pilot fault (wrong sequence, no pilot, excess delay spread) is not isolated from the users on other layers of the same subcarriers, because they share the pilot of those intervals (Windows and noise).
- The noise variance of a short interval rests on few noise taps and misses the 1 dB target in single draws, by up to 3.21 dB in ``front_chest_noise`` (Measured results). The accuracy figures of noise_var under Accuracy are of the frame's pooled value. Each interval's value is measured against the noise present on its own subcarriers by ``chest_compare.py --parts intervals``, outside CI: the mean over a frame's intervals stays within 1 dB at every N from 10 to 40 dB SNR except N = 512 at 40 dB, where it reads +0.69 dB on average and misses in 6 of 20 frames.
- At N = 512, single draws of the pooled noise_var can miss the 1 dB target (+1.48 and +1.62 dB in the model tests at 40 dB SNR, marked as expected failures), because of the scatter and the leakage bias described under Accuracy. ``front_chest_noise`` runs N = 512 at K = 400, where it stays within 0.40 dB.
- Against the true channel the estimate costs 0.7 to 3.7 dB of detector SINR with four layers at 40 dB SNR, about 1.5 dB in blocks of 256 points and about 3 dB in blocks of 64, and one codeword of the shared-channel eight-user case fails with the estimate alone (Accuracy).
- The window-store room rule counts a block's taps from its entry into the inverse FFT, 1071 cycles before they are written, which is stricter than necessary. It never delayed a block in the cases searched.
- The bridge has been synthesized alone at the slow corner (+338 ps after buffering, ``make synth``, ``doc/synthesis.rst``), but the per-interval noise sums and their division (``bnc_chest_interval_noise``) have not been through synthesis.
