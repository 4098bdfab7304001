Channel inversion
=================

Four units turn each frame's channel estimate into the MMSE filters that the detector reads. Gram (``bnc_gram``) reads the channel ring one subcarrier at a time and forms A = H^H H + sigma^2 I, normalized by a power of two. The CORDIC QR (``bnc_qr``) reduces A to an upper triangular R with six Givens rotations and applies the same rotations to H^H, giving Z = Q^H H^H. Back substitution (``bnc_backsub``) solves W = R^-1 Z, forms G = W H and the noise gains, and writes one entry per subcarrier into the weight ring (``bnc_weight_ring``), where the detector reads them. Every stage sustains one subcarrier every 8 cycles, and subcarriers leave each stage in the order in which they entered.

The filter of a subcarrier is

.. math::

   W = (H^H H + \sigma^2 I)^{-1} H^H, \qquad G = W H, \qquad
   \nu_n = \sigma^2 \lVert w_n \rVert^2

where H is the 4 x 4 channel (rows are receive antennas, columns are layers), sigma^2 is the floored noise variance defined below and w_n is row n of W. For a received vector y the detector forms s = W y. Because G = I - sigma^2 A^-1, the first-pass effective noise of layer n, the nonnegative sum nu_n + sum over m != n of ``|g_nm|^2``, equals g_nn (1 - g_nn).

Input formats
-------------

A channel value h (``chan_t``) has the LSB of an FFT output sample, and ``noise_var`` is the per-antenna noise variance in FFT-output LSB squared with ``NOISE_VAR_FRAC`` = 8 fraction bits, both as the channel estimator delivers them. Each channel-ring entry carries the noise variance of its subcarrier's interval (0 for an unallocated subcarrier), so noise_var below, sigma^2 and the noise gains are those of the subcarrier's own interval and can change from one subcarrier to the next. The frame's pooled noise variance on ``i_chan_frame`` is not used. Layer l is used when l < L, where L is the frame's ``num_layers`` (values above 4 use all four layers). The channel values of unused layers are replaced by zero before any arithmetic, so unused layers get exactly zero rows of W, zero rows and columns of G and zero noise gains.

Normalization
-------------

Each subcarrier is scaled by its own power of two so that the largest diagonal element of A lands in [0.5, 2). With the integer channel values h (unused layers zeroed),

.. math::

   P_l = \sum_a |h_{a,l}|^2, \qquad D = 2^8 \max_l P_l + \mathrm{noise\_var}

p is the position of the leading one of D (p = 0 when D is 0 or 1), and the scale exponent is m = floor((p - 7) / 2), which lies in [-4, 17]. The normalized values are signed 24-bit numbers with 21 fraction bits (Q3.21, range [-4, 4)). Rounding is half up, that is floor(x + 1/2) on the scaled value.

================== =========================================================== ==================================
Quantity           Value                                                        Rounding
================== =========================================================== ==================================
H_n                h 2^-m                                                       exact
A_n off-diagonal   (sum over a of conj(h_ai) h_aj) 2^-2m                         rounded to Q3.21
sigma_n^2          max(noise_var 2^(-8-2m), floor)                              rounded to Q3.21 before the max
A_n diagonal       P_l 2^-2m, plus sigma_n^2                                     P_l term rounded, sum saturated
================== =========================================================== ==================================

The floor is the register value ``i_noise_floor``, an unsigned count of Q3.21 LSBs. In the original units the variance used everywhere, in A and in the noise gains, is therefore sigma^2 = sigma_n^2 2^(2m - 21), with sigma_n^2 the integer of the table. A floor of 16 LSBs bounds the condition number of A_n by 2^20 and keeps A positive definite in fixed point when an antenna is dead and sigma^2 is tiny. A floor of zero turns the floor off, and A can then be singular (see `Saturation and singular matrices`_).

Since A_n = 2^-2m A and H_n = 2^-m H, the normalized filter W_n = A_n^-1 H_n^H equals 2^m W, while G and the noise gains do not depend on m.

CORDIC QR
---------

The QR follows the four-CORDIC scheme of the "Hardware implementation of MIMO transceiver" dissertation (section 3.1, "The 4-CORDIC QRD for MMSE-IC turbo detector"). Rotation G_k eliminates element (q, p) with pivot row p, in the order (2,1), (3,1), (4,1), (3,2), (4,2), (4,3) (1-based). The rotation sub-unit takes the real pivot a_pp and the complex element a_qp. CORDIC 1 (vectoring) gives ``|a_qp|`` and its phase phi, CORDIC 2 (vectoring) gives the new pivot r = ``sqrt(a_pp^2 + |a_qp|^2)`` and the angle theta, CORDIC 3 (rotation) gives cos theta and sin theta, and CORDIC 4 (rotation) gives S = sin theta e^(-j phi). C = sign(a_pp) cos theta is real. Each core runs 24 iterations on 30-bit values (four guard bits below the input LSB) with 26-bit angles and compensates its gain with a constant multiplier, and C and S are signed 24-bit values with 22 fraction bits. Seven complex row multipliers, three for A and four for H^H, then rotate the remaining columns of rows p and q in one cycle:

.. math::

   a'_{pn} = C a_{pn} + S a_{qn}, \qquad a'_{qn} = -S^* a_{pn} + C a_{qn}

rounded half up to Q3.21 and saturated. The diagonal elements a_22, a_33 and a_44 are complex between rotations and are stored and rotated as complex values. In exact arithmetic each is real and positive at the moment it becomes a pivot (a_22 at G_4, a_33 at G_6, a_44 after G_6 when it becomes r_44), because it is then a ratio of leading principal minors. The QR keeps the real part and checks that the discarded imaginary part is within ``PIVOT_IM_BOUND`` = 64 LSBs. A larger one sets ``pivot_error`` in the output and fails an assertion. A negative real part of r_44, which only rounding near a singular A produces, is replaced by zero. Every diagonal element of R is therefore real and nonnegative, and an assertion checks it on every output.

An element to be eliminated that is exactly zero gives C = 1, S = 0 and r = ``|a_pp|`` exactly, with no angle computed, so rows with nothing to eliminate (unused layers, orthogonal channel columns) pass through unchanged. When the pivot's real part is negative, C is -1 instead.

The QR runs a fixed schedule with a period of 8 cycles. A matrix is accepted only in the first cycle of a period (``o_ready`` is high in that cycle alone), and a period without an input carries a bubble. Rows between rotations are kept in four 64-entry row memories indexed by the matrix's slot. When the two-entry output buffer could not take the next result, the whole pipeline holds for a cycle, so results never depend on backpressure.

Back substitution
-----------------

Back substitution is the two-dimensional systolic array of the "Hardware implementation of MIMO transceiver" dissertation (section 3.2, "Back substitution"). Four boundary cells multiply by the reciprocals of the diagonal of R, and six internal cells subtract r_ij x_j. The columns of Z, one per receive antenna, enter on consecutive cycles. The reciprocals come from ``bnc_recip`` (seed table and one Newton step), and a zero diagonal element gives the largest reciprocal, so its row saturates. Z is rounded to 18 fraction bits on entry, and the solution W_n is held with 18 fraction bits and saturates at +-512. G_nl = sum over a of W_n[n,a] H_n[a,l] and the noise gains sigma_n^2 ||w_n||^2 are formed from the unrounded W_n after the whole matrix is solved. The QR result and the H pass of a subcarrier are each taken into a holding register of their own whenever that register is empty, so neither ready depends on the other input, and one input can run at most one subcarrier ahead of the other. The array takes the two registers together at the start of its 8-cycle period, and only when the eight-entry output buffer has room for the subcarrier and for every subcarrier still in the array.

Weight entry format
-------------------

One ``weight_entry_t`` is written per subcarrier.

============== ============================================ ============================================================
Field          Format                                       Meaning
============== ============================================ ============================================================
``w[n][a]``    signed 18-bit complex, shared exponent        W[n,a] = w 2^exponent, with y in FFT-output LSBs
``exponent``   signed 8-bit                                  scale of all sixteen W values of the subcarrier
``g[n][l]``    signed 18-bit complex, ``GAIN_FRAC`` = 16     G[n,l], saturated to [-2, 2 - 2^-16]
``noise_gain`` unsigned 18-bit, ``NGAIN_FRAC`` = 20          nu_n, saturated to [0, 0.25 - 2^-20]
============== ============================================ ============================================================

With the detector's s = W y and y in FFT-output LSBs, s comes out in unit-power symbol units. The exponent is chosen so that the largest real or imaginary magnitude among the sixteen W values of the subcarrier lies in [2^16, 2^17) before rounding. The W values are rounded half up and saturated to [-2^17 + 1, 2^17 - 1], so they saturate rather than wrap. When every W value is zero, w is zero and the exponent is -34 - m. G and the noise gains are rounded half up. Exact arithmetic keeps G within the unit disk and the noise gains below 0.25, so their saturation only acts on a singular or nearly singular A.

Weight ring
-----------

The ring holds 3200 entries. Frames take contiguous entries in arrival order, wrapping from entry 3199 to entry 0, and the first frame after reset starts at entry 0. A frame of K subcarriers takes K entries from where the previous frame ended, and subcarrier k of the frame is at entry (base + k) mod 3200. Back substitution waits (``o_wr_ready`` low) while the next entry still belongs to an unreleased frame, so a region in use is never overwritten. Each ``i_release`` pulse frees the oldest unreleased frame. A pulse that arrives before that frame's last entry is written is remembered and takes effect when the last entry is written. The ring holds at most 16 unreleased frames. While 16 written frames are unreleased, ``o_wr_ready`` is low whether or not an entry is offered, so the first entry of a seventeenth waits. ``o_wr_ready`` depends only on the ring's own registers.

``o_progress`` describes the frame being written, or the last frame written when none is in progress.

============== ==================================================================================
Field          When it changes
============== ==================================================================================
``valid``      set by the first entry written after reset, cleared only by reset
``frame_id``   set by the first entry of a frame
``base``       set by the first entry of a frame
``written``    set to 1 by the first entry of a frame and incremented by each later entry, so it
               counts the frame's entries that a read issued in the same cycle returns
``complete``   set by the frame's last entry, cleared by the next frame's first entry
============== ==================================================================================

Every field is registered and changes in the cycle after the entry is committed to its bank, so a read issued in that cycle or later returns the new entry. A write is committed one cycle after its handshake, or later while a read in that cycle goes to the same bank, and it reaches the RAM in the cycle after its commit. A read issued in the commit cycle or earlier returns the entry that was there before.

A read (``i_rd_valid``, ``i_rd_entry``) returns the entry on ``o_rd_data`` exactly ``WEIGHT_RD_LATENCY`` = 4 cycles later, and a read can be issued in every cycle. ``o_rd_data`` changes only in the cycle in which a read returns. Reads take priority over writes. The entries are held in two banks by the least significant bit of the entry number, and a write waits only while a read in the same cycle goes to its bank, so a reader that alternates banks, or leaves every other cycle free, delays a write by at most one cycle. A read of an entry that holds no written weights returns undefined data. Reads and commits pass the same one-cycle request stage in front of the RAMs (see Macro placement in the synthesis document), and a read issued in reset is ignored. A write committed in the last cycle before reset is still stored, and a read issued in any of the last three cycles before reset returns nothing.

Channel ring reads and frames
-----------------------------

Gram takes a frame from ``i_chan_frame`` in each cycle in which ``valid`` is high and ``lost`` is low, and queues up to eight frames, which is as many as the channel ring holds. Lost frames and frames with K = 0 are ignored, with no reads and no release. The estimator writes every channel and noise entry of a frame before it reports the frame, so no read returns a value of an earlier frame. The floored sigma_n^2 of each subcarrier travels with its H pass to back substitution, which forms the noise gains with the same value as A. Gram reads each entry of a frame twice, at most one read in four cycles. The first read forms A with the noise variance that it returns with the channel values, and the second, made when back substitution is about to need H, forms the H pass. Both reads of a frame run in increasing k. ``o_chan_release`` is asserted for one cycle, one cycle after the data of the second read of the frame's last entry arrives, and Gram never reads that region again. Release pulses come in frame order.

Reset
-----

Each unit registers ``i_rst_n`` once, so it enters and leaves reset one cycle after ``i_rst_n`` falls and rises. Reset clears every frame queue, pipeline valid bit, ring pointer, occupancy count and the progress report, and a reset of these units while traffic is in flight drops every subcarrier that has not been written into the ring. No port accepts a transfer in reset. The first frame announced after reset, even in the first cycle after reset (the second after ``i_rst_n`` rises), is processed normally and is written from entry 0 of the weight ring. The contents of the row memories, the output buffers and the weight ring are not cleared.

Timing
------

The figures below are measured by the unit testbenches.

=============================================== ===========================================
Figure                                          Value
=============================================== ===========================================
Rate of every stage                             8.000 cycles per subcarrier (1600-subcarrier frame)
QR, input handshake to output handshake         463 cycles, 58 matrices in flight
Back substitution, input to ring write          49 cycles
First channel read to first weight write        529 cycles
=============================================== ===========================================

A frame of K subcarriers is therefore written about 8 K + 529 cycles after its first channel read.

The QR and back substitution are too large to synthesize whole in a few minutes with the scripts in ``syn/``, so their parts were synthesized one at a time at the slow corner (ASAP7 RVT, SS) against a 2604 ps clock, with 100 ps of input and output delay. Slack is given for the synthesized netlist and after the high-fanout nets are buffered before placement (``repair_design -pre_placement``), with no wire parasitics. The unit's hold enable and reset are not timed here because they are buffered as trees in layout.

=================================================== ============ =============== ===============
Block                                               Area (um^2)  Slack, netlist  Slack, buffered
=================================================== ============ =============== ===============
CORDIC core (vectoring, quadrant correction, gain)  2517         -390 ps         +938 ps
Row multiplier (``bnc_qr_rot``)                     4172         +576 ps         +580 ps
Internal cell (``bnc_backsub_cell``)                1608         +478 ps         +555 ps
Boundary cell (``bnc_backsub_boundary``)            819          -1208 ps        +680 ps
G, noise gains and exponent (``bnc_backsub_post``)   19949        -26175 ps       +234 ps
=================================================== ============ =============== ===============

The CORDIC and row-multiplier rows were measured before the CORDIC took one adder per value and the row multiplier three real products per complex product, and were not measured again. The figures of the whole units, from ``make synth``, are in ``doc/synthesis.rst``.

Accuracy
--------

The hardware is checked against a double-precision model that applies the normalization above, including the floored sigma^2, and solves W with numpy.linalg.solve. The measures and bounds below hold on random Kronecker channels (exponential correlation, receive 0.5 or 0.9, transmit 0.3 or 0.7) and on channels whose A has a set condition number, for every subcarrier whose A has condition number up to 1000.

Detector output error
   For each subcarrier, random unit-power 16-QAM symbols s on the used layers are sent through H with noise of the frame's variance, y = H s + n, and s_hw = W_hw y and s_ref = W_ref y are formed with the weights from the hardware and from the model. The error is 10 log10(E|s_hw - s_ref|^2 / E|s|^2), taken over layers, symbols and subcarriers. The bound is -38 dB.

Reconstruction
   Because A = Q R, R^H R equals A^H A = A^2 for the normalized A. Every element of R^H R is within 64 Q3.21 LSBs of A_n^H A_n.

Weights
   ||W_hw - W_ref||_F / ||W_ref||_F is at most 2 x 10^-3 for each subcarrier.

Gains
   Every element of G is within 10^-2 (sum of the real and imaginary errors), and every noise gain within 10^-3, of the model.

Consistency
   Every G element matches the stored W times H_n, saturated to the G range, within 10^-4 plus 2^-14 times the largest stored W value times the magnitude of the H_n column, on every subcarrier including the singular ones.

The frames of ``weights_chain`` give each subcarrier its own noise variance, constant over runs of 1, 8 or 32 subcarriers and spread over +-12 dB around the frame's value, with neighbours at 0 and 2^32 - 1 in one frame, so sigma^2 differs from the previous subcarrier's on 4768 subcarriers. Measured results (``make unit-weights_chain``):

================================================================ ===============
Measure                                                          Result
================================================================ ===============
Detector output error, 5685 subcarriers with condition <= 1000   -72.0 dB
Largest relative W error                                         8.1 x 10^-4
Largest G error                                                  2.4 x 10^-3
Largest noise gain error                                         2.6 x 10^-4
Largest R^H R error (including singular A)                       48.4 LSB
================================================================ ===============

Saturation and singular matrices
--------------------------------

Beyond a condition number of 1000 the error grows with the condition number. Four layers over three live antennas with sigma^2 at the floor give a detector output error of about -15 dB against the model, and a rank-one channel at full scale about -3 dB, although in both cases one or more layers cannot be separated at all. With the floor at zero and no noise, A can be exactly singular. R then has a zero or tiny last diagonal element, the solution saturates at +-512 in W_n, and G saturates at its range limits. The biases of such a subcarrier can be negative, which the floor exists to prevent.
