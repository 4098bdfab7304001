Front end
=========

The front end turns the four antenna streams into frequency-domain symbols and one channel estimate per frame. The ingress (``bnc_ingress``) aligns each antenna to the frame, removes the cyclic prefix, buffers the time samples and runs one 1-sample-per-cycle FFT that the four antennas share. Data symbols go to the data-symbol ring (``bnc_symbol_store``). The pilot spectrum goes to the channel estimator (``bnc_chest``), which writes the channel ring (``bnc_channel_ring``).

The sine table, the FFT, the Zadoff-Chu generator and the estimator arithmetic are bit-exact, and every rule a model needs to reproduce them is given here. The FFT is also held to the error bound in `FFT accuracy`_.

Ingress
-------

Frame alignment
~~~~~~~~~~~~~~~

A sample is taken from antenna a in every cycle in which ``i_ant_tvalid[a]`` is high, whatever ``o_ant_tready[a]`` shows, because the source cannot be held.

A frame start is a sample with ``i_ant_tuser[a]`` set, on any antenna, while ``i_enable`` is high and no frame start was recognised in the previous 15 cycles. In that cycle the ingress takes the armed configuration. If ``i_armed_valid`` is high, ``o_armed_take`` is high for that one cycle and the frame runs with ``i_armed_cfg``. Otherwise the frame is dropped, and every sample is ignored until the next frame start. A TUSER sample within 15 cycles after a frame start belongs to that frame: it aligns its antenna if that antenna is not aligned yet, and is an ordinary sample otherwise.

Each antenna counts its own samples from its own TUSER sample, which is sample 0 of the pilot cyclic prefix. An antenna that has shown no TUSER sample 16 cycles after the frame start takes its next sample as sample 0. Symbol j of the frame (j = 0 for the pilot, 1 to D for data) occupies samples j (Ncp + N) to (j + 1)(Ncp + N) - 1 of the antenna. The first Ncp samples of each symbol are discarded and the remaining N are stored. Samples after the last data symbol, and every sample while no frame runs, are ignored.

A symbol is complete when all four antennas have received its last sample, and complete symbols are queued for the FFT in order. The frame ends when its last symbol is queued.

Time buffer and overflow
~~~~~~~~~~~~~~~~~~~~~~~~

Each antenna has a circular buffer of 4096 samples, held as 1024 words of four samples in a single-port RAM. The stored samples of consecutive symbols follow each other in the buffer, and the space of an abandoned symbol is reused by the next frame. The FFT frees a word when it reads it.

A stored sample belongs to word w of its antenna. If w is 1024 or more words ahead of the antenna's oldest unread word, the buffer is full and the sample is dropped. The drop is counted for its symbol, and the symbol is still processed, with whatever the dropped positions held. ``o_ant_tready[a]`` is high while the word that antenna a writes next has room, ``i_enable`` is high and ``i_rst_n`` is high, so a stored sample is dropped exactly when it arrives with ``o_ant_tready`` low. Cyclic-prefix samples are never stored and never counted, even when they arrive with ``o_ant_tready`` low.

The positions of a symbol advance whether its samples are stored or dropped. A stream that stays faster than the FFT therefore keeps the buffer full, and every later stored sample of that frame is dropped and counted.

FFT sequencing
~~~~~~~~~~~~~~

The FFT takes the queued symbols in order, and the four antennas of each symbol in order 0 to 3. Each antenna is a block of N samples on consecutive cycles. The next antenna, and the next queued symbol, follow without a gap, so a symbol takes 4N cycles. Every block carries its own N and frame, and each stage of the FFT follows the block that reaches it, so back-to-back frames of different sizes need no flush.

One exception keeps the pilot path simple: a pilot that is queued straight after another pilot (a frame cut after its pilot, then the next frame) starts only N cycles after the previous block ends, where N is that of the previous block.

FFT arithmetic
~~~~~~~~~~~~~~

The FFT is a radix-2^2 single-path delay feedback pipeline with decimation in frequency. It has eleven butterfly stages s = 0 to 10 with delays d = 2^(10-s), held in single-port RAM for d of 64 and more. A block enters with positions p = 0 to N-1 and leaves in the same position order, and output position p holds bin bitreverse(p) over log2(N) bits. A stage whose delay is N or more never sees a position with its delay bit set and only delays the data, which is how the 1024- and 512-point transforms use the same stages.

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

For a data symbol, each kept bin is written to the data-symbol ring on ``o_store_valid``, ``o_store_slot``, ``o_store_antenna``, ``o_store_sc`` = k and ``o_store_data``. The writes of one antenna come in FFT output order, not in k order. Every data symbol takes the next ring slot, 0 to 15 and then 0 again (0 after reset), whatever its frame.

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
   * - FRAME_CUT
     - at a frame start while a frame runs, ahead of that start's FRAME_START or FRAME_DROP; also when the symbol queue is full (below)
     - cfg of the cut frame, symbol = symbols queued, pilot included
   * - PILOT_DONE
     - after ``o_pilot_last`` of antenna 3
     - cfg, symbol = 0, overflow, overflow_count
   * - SYMBOL_DONE
     - after the last ring write of antenna 3 of data symbol j
     - cfg, symbol = j (1 to D), slot, overflow, overflow_count
   * - FRAME_END
     - after the SYMBOL_DONE of data symbol D of a frame that was not cut
     - cfg, symbol = D

``overflow_count`` is the number of dropped samples of the symbol over the four antennas, saturating at 65535, and ``overflow`` is set when it is not zero. Events wait in priority order CUT, START or DROP, PILOT_DONE, SYMBOL_DONE, FRAME_END and are delayed by at most four cycles. A symbol read in a cycle in which or after its SYMBOL_DONE is on ``o_event`` returns the new data. A cut frame still gets the PILOT_DONE and SYMBOL_DONE events of the symbols it had queued, after its FRAME_CUT.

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
   * - a symbol completes while eight symbols are queued
     - the frame is cut there (FRAME_CUT with the symbols queued so far)
   * - ``i_enable`` low
     - frame starts are ignored, a running frame keeps its timing and its stored samples are dropped and counted
   * - an antenna without TUSER within 16 cycles of the frame start
     - it is aligned at its next sample, without a report

Reset
~~~~~

Reset clears the frame state, the buffer pointers, the symbol queue, the slot counter, the pipeline tags and the pending events, and ``o_ant_tready`` is low during reset. A sample in the first cycle after reset is taken by the normal rules.

Timing
~~~~~~

The FFT latency is 2083 cycles for every N, from a sample entering to its output position leaving. A data bin is written 2 cycles after it leaves the FFT. The pilot of an antenna starts to leave the reorder buffer 5 cycles after its last FFT output. From the last sample of a pilot on the last antenna to ``o_pilot_last`` of antenna 3 takes about 4N + K + 2092 cycles (11,884 at N = 2048, K = 1600, 1.41 T at the minimum cyclic prefix).

Data-symbol ring
----------------

``bnc_symbol_store`` holds 16 slots, each with one single-port RAM of 1600 x 32 bits per antenna. A write stores one entry. A read returns the four antennas of one slot and subcarrier SYMBOL_RD_LATENCY = 2 cycles after ``i_rd_valid``. A read and a write of the same slot in one cycle are not allowed, and an assertion checks it. The ring never holds pilots.

Channel estimator
-----------------

The estimator follows the frequency-domain least-squares method with time-domain truncation of the "Hardware implementation of MIMO transceiver" dissertation (Paper I, section 4.1, "Channel estimator"), with one Zadoff-Chu sequence for all layers and one cyclic shift per layer.

Pilot input
~~~~~~~~~~~

The estimator takes the pilot spectra of the four antennas of a frame in order 0 to 3. Each antenna's K values must arrive on consecutive cycles with k = 0 to K-1, and an antenna may start no earlier than N cycles after the previous one started. ``i_pilot_last`` must be high exactly on k = K-1. The configuration of antenna 0 decides the frame. The estimator has no ready, and the ingress meets these rules by construction.

Despreading
~~~~~~~~~~~

For each antenna the Zadoff-Chu sequence is generated from k = 0. With m = k mod Nzc and phi = (u m (m + 1) / 2) mod Nzc, its angle is

   alpha(k) = floor((4096 phi + floor(Nzc / 2)) / Nzc) mod 4096

so z(k) = C(alpha) - j S(alpha) stands for exp(-j pi u m (m + 1) / Nzc). The despread value is D(k) = Y(k) conj(z(k)) with 4 fraction bits: D_re = (Y_re C - Y_im S + 2^9) >> 10 and D_im = (Y_im C + Y_re S + 2^9) >> 10, saturated to 21 bits. The hardware forms alpha with additions only, after one 12-step division of 4096 u by Nzc per antenna.

Inverse transform
~~~~~~~~~~~~~~~~~

The inverse FFT input u(m), m = 0 to N-1, is D(0) to D(K/2 - 1), then the DC fill, then D(K/2) to D(K - 1), then the guard fill (below). This is the used band rotated down by N - K/2 bins, with DC at m = K/2 and the guard bins at m = K + 1 to N - 1. The transform is the FFT above with re and im swapped at its input and output, 21-bit values and mode S at every stage, so the taps are t(n) = (1/N) sum over m of u(m) exp(+j 2 pi m n / N), with 4 fraction bits. Output position p holds tap n = bitreverse(p).

Band-edge and DC fill
~~~~~~~~~~~~~~~~~~~~~

An empty DC bin and empty guard bins would make the spectrum step to zero, and the inverse transform would spread channel energy over every tap. The estimator fills them with a smooth continuation of the despread spectrum instead. D(k) = sum over l of H_l(b) (-j)^(l b) is smooth in b only within one residue class, so each class c = m mod 4 is filled from its own values. Real and imaginary parts are filled alike and separately. For K < 16 there is no fill, and the DC position and the guard are zero.

The DC position takes the rounded mean of its class neighbours:

   u(K/2) = (u(K/2 - 4) + u(K/2 + 4) + 1) >> 1

The guard of class c runs cyclically from its last used position e_c = K - ((K - c) mod 4) to its first used position c + N. It has S_c steps, S_c = N/4 - floor(K/4) for c <= (K mod 4) and N/4 - floor(K/4) + 1 otherwise, and positions e_c + 4j for j = 1 to S_c - 1 are filled. The fill is the cubic Hermite curve from p0 = u(e_c) to p1 = u(c) whose end slopes continue the neighbouring steps of the class. With F = 20 fraction bits:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Rule
   * - end slopes
     - m0 = (u(e_c) - u(e_c - 4)) S_c, m1 = (u(c + 4) - u(c)) S_c
   * - step fraction
     - R_c = floor(2^20 / S_c), t = j R_c
   * - powers
     - t2 = (t t + 2^19) >> 20, t3 = (t2 t + 2^19) >> 20
   * - basis
     - h01 = 3 t2 - 2 t3, h10 = t - 2 t2 + t3, h11 = t3 - t2
   * - fill
     - u(e_c + 4j) = p0 + ((h01 (p1 - p0) + h10 m0 + h11 m1 + 2^19) >> 20), saturated to 21 bits

Every value on the right-hand side is a despread value D(k), because K >= 16 keeps positions 0 to 7 and e_c - 4 inside the used band and away from DC. The hardware forms both R_c values with a 21-step division at the start of each antenna and accumulates t per class.

Windows and noise
~~~~~~~~~~~~~~~~~

Each layer l < L (L = num_layers) has a window of W = tap_window taps that starts lead = floor(W / 8) taps before l N / 4. Tap n belongs to layer l when r = (n + lead) mod N has floor(r / (N/4)) = l and r mod (N/4) < W. The lead keeps the part of a layer's response that a small negative timing offset moves ahead of its nominal start.

Tap n is a noise tap when o = r mod (N/4) satisfies W <= o < floor((N/4 + W) / 2), in each of the four quarters whatever L is. These are the first halves of the gaps after each window position. The second half of a gap is skipped because it holds the leading edge of the next response, where the residual leakage of the fill is largest. Unused quarters follow the same rule because the fill errors, which differ between classes, leave aliases of the used layers at the start of every quarter.

The noise energy of an antenna is E_a, the sum over its noise taps of t_re^2 + t_im^2, in units of 2^-8 LSB^2. With M = 4 floor((N/4 - W) / 2) noise taps per antenna (0 when W >= N/4),

   noise_var = min(floor(N^2 (E_0 + E_1 + E_2 + E_3) / (4 M K)), 2^32 - 1)

which is the per-antenna, per-subcarrier noise variance of the pilot spectrum in FFT-output LSB^2 with 8 fraction bits, for white noise. noise_var is 0 when M = 0. The fill adds no independent noise, and the noise that it carries over from the edge values is smooth in frequency and lands in the windows, so every noise tap keeps the white-noise variance K / N^2 of the K used bins and the scaling needs no further term.

Layer transforms
~~~~~~~~~~~~~~~~

The window of layer l, v_l(q) = t((l N/4 - lead + q) mod N) for q < W and 0 for W <= q < N/4, becomes N frequency points through four N/4-point transforms. Block c (c = 0 to 3) feeds x_c(q) = v_l(q) W_N^(q c), a twiddle multiplication saturated to 24 bits, for q = 0 to N/4 - 1 into an N/4-point FFT of the structure above with nine stages (delays 256 to 1), mode T and 24-bit values. The output at in-block position r of block c is V_l(m) for m = c + 4 bitreverse(r), bitreverse over log2(N/4) bits. Layers at or above L are fed zeros.

The estimate is H_l = V_l(m) W_N^(-m lead) (-j)^(l K/2 mod 4), formed as one twiddle multiplication with angle alpha = ((-m lead) mod N) 4096 / N + 1024 ((l K/2) mod 4), rounded as (v + 2^17) >> 18 and saturated to 16 bits. Position m = k holds subcarrier k for k < K/2, and position m = k + 1 holds it for k >= K/2. H_l has the LSB of an FFT output sample, so that Y(k) = sum over l of H_l(k) p_l(k) plus noise.

Channel ring regions
~~~~~~~~~~~~~~~~~~~~

A frame takes K consecutive entries from where the previous frame ended (entry 0 after reset), wrapping from 3199 to 0, so subcarrier k is at entry (base + k) mod 3200. The region is allocated N - K + 2120 cycles after the last pilot sample of antenna 0, when the layer transforms of antenna 0 start. If fewer than K entries are free, or eight frames are already held, the frame is lost (design-review case DR-3): none of its entries is written, and ``o_chan_frame`` reports it with ``lost`` = 1. Each ``i_chan_release`` pulse frees the oldest frame still held. A lost frame holds nothing and must not be released, and a release with nothing held is an error that an assertion reports.

Outputs and timing
~~~~~~~~~~~~~~~~~~

``o_chan_wr_*`` writes the four layers of one antenna and one entry in a cycle, in the order of the layer transform outputs. ``o_chan_frame`` is valid for one cycle, the cycle after the last write of antenna 3, with the frame's cfg, base, noise_var and lost. Frames are reported in order.

The last ring write of antenna 3 comes 2N - K + 2674 cycles after its last pilot sample: 5170 cycles at N = 2048, K = 1600 (0.61 T at the minimum cyclic prefix), 3826 at N = 1024, K = 896, and 3250 at N = 512, K = 448. Because the transforms keep the delays of the largest size, small frames take longer in units of T.

Allocation boundaries
~~~~~~~~~~~~~~~~~~~~~

The estimator transforms the whole band and keeps one window per layer, so each estimate is the despread spectrum smoothed over about N / W subcarriers. It does not use the job allocations. The fill removes the jumps at the band edges and at DC, but where two users with different channels meet on one layer the spectrum still jumps, and the estimate passes smoothly from one channel to the other and is near their mean at the boundary.

For flat channels on either side of such a jump, with N = 2048 and W = 256, the error relative to the true channel is about 0 dB at the jump, -10 dB at 4 subcarriers, -14 dB at 16, -19 dB at 32, -24 dB at 64 and -30 dB at 128 subcarriers from it. W = 512 gains about 5 dB at each distance. A model of this algorithm agrees with the hardware bit for bit, so tests in which every user has the same channel do not show the error.

Noise estimate
~~~~~~~~~~~~~~

The fill is continuous in value and slope but not beyond, so some signal still leaks into the noise taps, and the leak grows with SNR and with the channel's delay spread relative to N. The table gives noise_var against the noise variance of the stimulus for the test channels (Kronecker, taps at 0, 3, 7 and 12 samples), with four layers and W = N/8 (K = 1600, 800 and 400). The estimates come from the hardware and agree with the model bit for bit.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - N
     - 10 dB
     - 20 dB
     - 30 dB
     - 40 dB
   * - 2048
     - -0.23 dB
     - -0.15 dB
     - +0.08 dB
     - +0.23 dB
   * - 1024
     - +0.13 dB
     - -0.15 dB
     - -0.21 dB
     - +0.03 dB
   * - 512
     - +0.00 dB
     - -0.45 dB
     - +0.15 dB
     - +1.56 dB

Narrow gaps leave few noise taps close to the windows. At 40 dB SNR, N = 512, K = 400 and W = 100 (a gap of 14 noise taps per quarter) read +3.3 dB, and N = 1024, W = 200 read +0.1 dB.

Channel ring
------------

``bnc_channel_ring`` holds 3200 entries in sixteen one-read-one-write RAMs, one per antenna and layer. A write stores the four layers of one antenna. A read returns all sixteen values of one entry CHAN_RD_LATENCY = 2 cycles after ``i_rd_valid``. A write and a read may meet in one cycle, and a read of the entry being written returns the old value.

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
   * - last pilot sample in to ``o_pilot_last`` of antenna 3, N = 2048, K = 1600, Ncp = 64
     - 11,884 cycles (1.41 T)
   * - ``o_pilot_last`` of antenna 3 to last channel entry stored, same frame
     - 5170 cycles (0.61 T)
   * - last pilot sample in to last channel entry stored, same frame
     - 17,054 cycles (2.02 T)
   * - estimate error against the true channel, Kronecker channels (exponential correlation 0.5 receive, 0.3 transmit), 40 dB SNR, 48 subcarriers or more from the band edges and DC
     - -39 to -48 dB
   * - same, within 16 subcarriers of the band edges and DC
     - -30 to -48 dB (-30 at N = 512)
   * - same, on 100-subcarrier allocations at a band edge
     - -47 dB
   * - two users meeting on one layer, flat +1 and -1, error at the boundary
     - 0.6 dB

Known issues
------------

- Allocation boundaries between users with different channels are smoothed over, as described above. The directed test ``front_chest_boundary`` checks every estimate against its own user's true channel and fails (217 of 6400 estimates are worse than -25 dB). A fix would estimate each interval between allocation boundaries separately, with a fill at its ends.
- noise_var still reads high at high SNR when N is small or the gaps between windows are narrow. The test ``front_chest_noise`` holds noise_var within 1 dB of the stimulus and fails at N = 512, 40 dB SNR (+1.56 dB).
- From the last pilot sample to the last stored channel entry takes 2.02 T at N = 2048, against about 1.7 T in the budget, because of the FFT latency, the pilot reorder and the 0.61 T of the estimator.
- Frames of 512 and 1024 points take the latency of the 2048-point pipelines (1.5 T for the estimator at N = 512).
