Architecture
============

Bancroft-IDD receives one uplink frame at a time from four antennas, estimates the 4 x 4 channel once per frame from its pilot symbol, turns the estimate into MMSE filters, and then runs detect-demap-decode passes over codewords. The first pass of every codeword comes from a sweep that detects each data symbol once, for all users together. Later passes work on one codeword each, cancel interference with the soft symbols that the decoders have published, and are shared among users by the scheduler. Everything runs on one 384 MHz clock with one synchronous active-low reset.

.. code-block:: text

   antennas x4 --> ingress --> FFT --+--> data-symbol ring ----------------+
   (AXI4-Stream)                     |                                     |
                                     +--> channel estimator --> channel    |
                                                                ring       |
                                                                 |         v
                                        Gram --> CORDIC QR --> back   --> weight ring
                                                               substitution   |
                                                                              v
             owner map, soft store <--> MMSE-IC detector <-- job table <-- scheduler
                                             |                                ^
                                             v                                |
                                       demapper --> rate recovery --> LDPC engines x2
                                                    (LLR memory)          |     |
                                                         ^                |     v
                                         remapper <------+----------------+   DMA --> AXI4
                                                                                 ^
                                              host unit (AXI4-Lite, rings, irq) -+

Units
-----

=================== ========================================================================= ===========================================
Unit                Function                                                                  Rate
=================== ========================================================================= ===========================================
Ingress             Frame alignment and CP removal per antenna, a circular time buffer of     4N cycles per symbol
                    2 x 2048 samples per antenna, one shared FFT that takes the four
                    antennas of a symbol in turn, the data-symbol ring, and the pilot
                    spectrum to the channel estimator
Channel estimator   Least-squares despreading by the conjugate Zadoff-Chu sequence, then per  two lanes, each one block point and
                    interval between allocation boundaries (DC and band edges included) a     four estimate points per cycle
                    power-of-two block with a smooth bridge, IFFT, one tap window per layer
                    and four FFTs, each interval's noise variance from the taps between
                    its windows, writes the channel ring and its noise bank
Gram                A = H^H H + sigma^2 I with the floored sigma^2 of the subcarrier's        8 cycles per subcarrier
                    interval, a per-subcarrier power of two normalization, H passed on
                    for G
CORDIC QR           The four-CORDIC Givens scheme with seven complex row multipliers that     8 cycles per matrix
                    rotate the rows of A and H^H, about 64 matrices in flight
Back substitution   2-D systolic array, W = R^-1 Z, G = W H, noise gains                      8 cycles per subcarrier
                    sigma^2 ``||w_n||^2``, writes the weight ring
MMSE-IC detector    Pass-1 sweep (s = W y) and per-codeword passes with cancellation, bias    one 4-layer subcarrier every 2 cycles
                    and effective noise per layer
Demapper            Max-log LLRs for QPSK to 256-QAM                                          16 LLRs per cycle
Remapper            Soft symbols and variances from decoder LLRs, soft-store writes and       one soft symbol per cycle
                    version flip
Rate recovery       Deinterleaving through write-combining buffers, LLR memory with quotas,   matches the detector
                    de-puncturing with the redundancy-version offset, HARQ combining,
                    decoder loading, HARQ write-back
LDPC engines (2)    Layered normalized min-sum, 128 lanes, one circulant per cycle, two       1.1 cycles per circulant
                    codewords interleaved, syndrome early stop, CRC-24
Scheduler           Job and codeword tables, first-pass EDF, extra-pass deficit round robin,  one grant decision per cycle
                    watchdog, abort, completions
Host unit           Registers, shadowed frame configuration, descriptor validation, job and
                    completion rings, interrupts
DMA                 AXI4 128-bit master for decoded data and HARQ buffers, window checks
=================== ========================================================================= ===========================================

The channel estimator works on intervals, the runs of allocated subcarriers between consecutive allocation boundaries of the frame's jobs, taken over all layers, with DC and the band edges as boundaries too. Each interval is estimated from its own pilot values only, in a block of 64 to 1024 points whose padding bridges the interval's end back to its start, so one user's estimate never depends on the pilots of users on other subcarriers. The host admits only ranges whose ends lie on a grid of 32 subcarriers and frames whose K is a multiple of 64, so every interval is a multiple of 32 long, a frame has at most 50 intervals and its blocks add up to less than 2N points, without any check across the jobs of a frame. Each interval also has its own noise variance, from its own block's taps outside every window, stored with its channel-ring entries, so a faulty pilot disturbs only the intervals it occupies. Users on other layers of those subcarriers share the pilot and are not isolated from it. The estimator section of the front-end specification gives the arithmetic, the sequencing and the budget.

Shared definitions (formats, descriptor and completion layouts, enumerations and the structures passed between units) are in the package ``bnc_pkg``, with one package per unit group for the structures that stay inside it. RAMs sit behind two wrappers, a one-port RAM and a one-read-one-write RAM, so that the layout flow can map them to the ASAP7 macros. The library also holds a complex multiplier (``bnc_cmul``) that ``rtl/bnc_top.f`` delivers and no unit instantiates. It outputs a x b, or a x conj(b) when ``i_conj_b`` is 1, plus half an output step, shifted right by SHIFT and saturated to OUT_WIDTH, two cycles after ``i_valid``. The platform macros are one-port with no write mask, so any storage that must read and write in the same cycle is banked or time-shared.

Timing between units
--------------------

Every unit is synthesized, timed and laid out on its own, so the paths between units are timed through port budgets that every unit meets. No unit has a combinational path from an input to an output, except from its reset input, so a path between units starts at a register of one unit and ends at a register of the next. A unit's outputs settle within 400 ps of the clock edge at the slow corner, and a unit takes its inputs to arrive 800 ps after the edge, which leaves 350 ps for the wiring between units and 50 ps for the skew between their clock trees. For hold, outputs change no earlier than 70 ps after the edge, and inputs are taken to change no earlier than 20 ps after it. Each unit registers the reset once (``bnc_reset_stage``), so every unit enters and leaves reset in the same cycle, one after ``i_rst_n``, and the reset stage sits on the unit's own clock tree. The handshakes of the block's ports also follow ``i_rst_n`` directly, so they are low from the first cycle of a reset. A handshake output that must be low during reset is not gated by the unit's reset stage, whose net reaches every register through a buffer tree too slow for the output budget. It either leaves a register of its own that also takes ``i_rst_n`` into its next state, or is gated by a second copy of the reset stage (``u_port_reset_stage``) that drives only such gates. Both hold the output low in exactly the cycles of the unit's reset, and the register leaves the output's path without a gate, which the margin of +200 ps needs in most units. In the host and the DMA those registers take ``i_rst_n`` through a kept buffer (``bnc_reset_copy``), so that the reset input itself drives only the gates of the block's port handshakes and the reset stages. The block's own ports meet the same budgets except ``o_ant_tready`` (interface specification, Port timing), which are in ``syn/asap7.sdc``.

Buffers
-------

=================== ==================================================================== ==========
Buffer              Organization                                                         Size
=================== ==================================================================== ==========
Data-symbol ring    16 slots of K x 4 antennas x 32 bits, one bank per antenna and slot   3.3 Mbit
Owner map           codeword index per ring slot, subcarrier and layer                   0.9 Mbit
Soft store          two versions of (soft symbol, variance) per slot, subcarrier, layer  4.1 Mbit
Channel ring        3200 subcarrier entries of 16 channel values and the noise           1.7 Mbit
                    variance of the entry's interval
Weight ring         3200 subcarrier entries of W, G, four noise gains and an exponent    2.9 Mbit
LLR memory          512 pages of 512 six-bit LLRs, written in whole words                1.5 Mbit
Decoder memories    per engine, four APP banks and check-node state for two codewords    0.9 Mbit
=================== ==================================================================== ==========

Pilots never enter the data-symbol ring. A data symbol takes the next slot whatever frame it belongs to, so short frames use few slots, and the ring is written unconditionally because the antennas cannot be held. The channel and weight rings are allocated per frame (K contiguous entries, wrapping) and reclaimed in order. The channel estimator never writes a region that the Gram unit has not released, and a frame that finds no room is lost and its jobs complete with an input error. Back substitution waits for weight-ring room, which appears when the oldest frame releases its region.

A frame is released when all its jobs have completed, or when a later frame needs its weight region or one of its data slots. From the moment release is due, no new pass of that frame is admitted, and its region or slot is reused only after every detection read of the frame has drained. Because the data-symbol ring cannot wait, the scheduler knows each slot's reuse time in advance and admits no pass whose detection cannot finish before it.

A size change between back-to-back frames (for example 2048 to 512) is carried by a configuration tag that travels with each symbol through the ingress FFT and the channel estimator, so each stage switches when the first sample of the new frame reaches it. The per-antenna time buffer absorbs the backlog while the FFT finishes the last large symbol, and the two rings absorb the backlog of small frames behind the large frame's Gram (1600 + 3 x 448 entries in the worst 2048-to-512 case).

Budgets at full load
--------------------

Full load is N = 2048, Ncp = 64, K = 1600, four layers, 256-QAM and the rate-5/6 target code (base matrix 4 x 24, Z = 128, 3072 coded and 2560 information bits, at most 88 nonzero circulants). The symbol period is T = 4(N + Ncp) = 8448 cycles, and one data symbol carries 51,200 coded bits, which is 16.7 codewords.

================================================ ====================== =====
Resource                                         Per symbol period      Load
================================================ ====================== =====
Ingress FFT                                      8192 cycles            97%
Pass-1 sweep                                     3200 cycles            38%
LDPC first passes (8 iterations, 1.1 cycles per  16.7 x 815 / 2 = 6800   80%
circulant, 40 cycles per codeword)
AXI4 writes (HARQ write-back of every failed     about 4200 beats       50%
pass plus decoded data)
================================================ ====================== =====

Per frame, the channel estimator spends less than 2N cycles per antenna in each of its two lanes (at most 2K + 128 block points), which the allocation grid guarantees, so it keeps pace with the pilot at every FFT size. Gram, QR and back substitution take 12,800 cycles plus about 1000 of latency (1.6 T). Each fits the shortest frame (2 T), and they overlap on different frames through the channel ring.

Latency is counted from the end of the last data symbol. With D = 13 the last symbol's FFT ends after about 1.2 T, its sweep after 1.6 T, and the EDF backlog of 16.7 codewords is decoded by about 2.4 T, against a 4 T target. With D = 1 the weights are the critical path: the last pilot spectrum leaves the FFT 1.41 T after the pilot ends and the estimate is stored at most 0.55 T later in the cases searched (0.44 T for one user over the whole band), which is 0.96 T after the data symbol ends. Gram, QR and back substitution take 1.6 T, and decoding ends at about 3.2 T. The decoders must meet 1.1 cycles per circulant and the QR its 8 cycles per matrix, or the D = 1 latency fails. The four-row target code shares most columns between consecutive layers, so an engine that decoded one codeword at a time would stall at every layer boundary. Interleaving the layers of two codewords hides the pipeline depth.

Codewords, jobs and passes
--------------------------

A job is one user's work in one frame, and its descriptor names the frame (frame_id). Admission for a frame closes at that frame's start, so every job of a frame is known before its pilot arrives. The descriptor gives the user, the allocation (up to four subcarrier ranges, strictly ascending and disjoint, and a layer set), the modulation, the code table entry, the redundancy version, the number of codewords C and their rate-matched length E, the HARQ input and output buffer addresses and new-data flag, the output buffer address, the pass weight and the maximum passes. Validation rules and their reason codes are given in the interface specification.

The pass-1 sweep detects each data symbol once, over all allocated subcarriers in increasing order, as soon as the symbol is in the ring and the frame's weights for those subcarriers are written. It keeps one running position counter per job, so it routes every LLR to its codeword and offset without division, records each codeword's start position for later passes, and writes the owner map. Extra passes walk one codeword's resource elements from its recorded start. The detector gives the sweep priority over extra passes (detection specification, Sharing the datapath).

A codeword becomes final by the rules of the interface specification (Job lifetime, abort and watchdog), but never while one of its passes is in flight. A job completes when all its codewords are final and every write of the job has its response, and every admitted job yields exactly one completion.

Scheduling
----------

First passes are guaranteed and decoded in earliest-deadline order, where a job's deadline is the end of its frame's last data symbol plus the latency budget in the LATENCY register. Extra passes use what is left and are shared by deficit round robin over users on their 4-bit pass weights. A pass is granted only to an eligible codeword, when an engine has room for it, when its detection can finish before its frame's data slot is written again, and when the user's quota still leaves room for the pages its sweep needs next. The interface specification (Pass scheduling) gives these rules exactly. Grants are made from masks and comparators over register state, never by scanning a RAM.

Charging a fixed cost per pass against a deficit that grows by the weight at each visit keeps every saturated user's share proportional to its weight. Charging one per visit would give every user the same share whatever its weight, and letting a round run until the deficits are spent would give all of the round's tail to the heavy users.

A per-job cycle watchdog (limit in a register, counted from admission) and a host abort end a job with an error completion. Its pass in flight is dropped at the decoder, its remap is not published, its codewords become aborted, and from then on its layers enter cancellation as zero prior (soft symbol 0, variance 1). When an abort meets a normal completion, the first event wins and the other is discarded. Decoded data is written after every pass that produces a result, so the first-pass data meets the latency target.

Soft-symbol versions
--------------------

Each soft-store entry holds two versions. Each codeword has a published-version bit and a state (none, published, aborted) in registers. The remapper writes a pass's soft symbols into the codeword's unpublished version and, two cycles after its last write is accepted, flips the bit (detection specification, Writes and flip). A detector read first reads the owner map, then the owner's state and version bit, and only then reads that version of the soft store, so a flip that lands between those steps still returns the complete older version. The next write to that older version cannot start until the codeword's next pass has been detected and decoded, and an assertion checks a gap of at least five cycles, which exceeds the one cycle between a read's state lookup and its soft-store read. An owner in state none or aborted, or no owner, reads as zero prior. A pass that ends after its frame's release was due writes its data and HARQ output but neither writes the soft store nor flips. Codeword indices return to the free list only when every job of their frame has completed, because the owner map of a live frame can still name them. The protocol models that check these rules are described in the protocol-model section.

LLR memory, rate recovery and HARQ
----------------------------------

Demapped LLRs are deinterleaved on the way into the LLR memory. Each open codeword has a write-combining buffer per interleaver row that gathers consecutive LLRs into whole words. Each row starts on a word boundary, and the banks are arranged so that the sweep's 16 LLRs per cycle and the loader's reads need one access per bank per cycle. A codeword's pages are allocated at its first LLR. Each user holds at most its quota of pages, and every page access is checked against the page's owner tag. When the sweep finds a user's quota exhausted, that codeword's LLRs are dropped and counted, and its first pass is queued again as a per-codeword pass without priors, served EDF once pages free up. If its frame is released first, the codeword is final with a quota error.

The decoder loader reads a codeword's pages from the circular-buffer offset of its redundancy version, adds repeated positions, adds the HARQ prior when the job is a retransmission, saturates to 8 bits and fills an APP bank. After every pass that fails CRC, the decoder input is written to the job's HARQ output buffer, which must be distinct from the input buffer, so later passes of the same codeword still combine with the original prior. A codeword whose LLRs were not all received is never written back, and its completion marks the HARQ output as not updated. Every AXI4 access made for a user is checked against that user's window, an out-of-window access is never issued and is counted, and a HARQ read waits for any outstanding write-back to an overlapping range.

Numeric formats
---------------

The datapath from Gram to back substitution carries 24-bit mantissas with a per-subcarrier exponent. The CORDICs run 24 iterations with gain compensation. W, G and the noise gains are stored as 18-bit values with the exponent. Because every rotation has unit determinant, each diagonal element is real and positive at the moment it becomes a pivot, but a33 and a44 are complex in between and are stored and rotated as complex values. The hardware checks that each pivot's imaginary part is within the rounding bound before discarding it, and that every produced diagonal element of R is real and nonnegative. Reciprocals of the diagonal, and of the effective noise in the demapper, come from a lookup seed and one Newton step, never from a divider. Saturation is used everywhere a value can exceed its format, including the near-singular A of a dead antenna, where the sigma^2 floor keeps A positive definite in fixed point.

The effective noise of layer n is the nonnegative sum sigma^2 ||w_n||^2 + sum over m != n of ``|g_nm|^2 v_m``, where v_m is the prior variance (1 with no prior). On the first pass it equals g_nn(1 - g_nn). It is never formed as a difference, because at tiny sigma^2 a difference of 18-bit values can go negative and flip every LLR.

Errors and isolation
--------------------

Every error event is counted per user and appears in the job's completion. No event in one job touches another job's memory, pages, window or completion. The error table with each detection point and outcome is in the interface specification. The isolation invariant is tested by running the same stimulus with and without each fault, at an operating point where the other users need interference-cancellation passes, and comparing every other user's output bits and completion fields. A fault found at validation must leave the others bit-identical to a run without that job. A fault in mid-frame removes that user's soft symbols from the others' cancellation, which can only change another user's bits if that user was near its decoding threshold, so the test keeps a stated SNR margin and a mismatch is a failure.

Later work
----------

The following are not part of this design: an exact MMSE-IC filter that depends on the priors for the final pass, an eight-antenna build, interference-rejection combining with an estimated noise covariance, channel interpolation across two pilot symbols, and per-layer pilot power boosting.
