Datapath and bit-level formats
==============================

This section fixes every rule that the reference model must reproduce bit for bit: the air-interface signal as it reaches the antennas, the coding chain, and the arithmetic of the units whose outputs are checked exactly. Arithmetic that is checked against an error bound instead (the FFT, the channel inversion and the detector) is described with its bound in the unit sections.

Frame and symbol timing
-----------------------

A frame is one pilot symbol followed by D data symbols. Every symbol is a cyclic prefix of Ncp samples followed by N samples. The values that D, N, Ncp and the number of used subcarriers K can take are those of a valid frame configuration (interface specification, Frame configuration). Frame start (TUSER[0]) is asserted with the first cyclic-prefix sample of the pilot on every antenna. The four antennas are aligned to the sample, so the receiver may take frame timing from any one of them.

The K used subcarriers are numbered k = 0 to K-1. Logical subcarrier k occupies FFT bin b(k) = N - K/2 + k for k < K/2 and b(k) = k - K/2 + 1 otherwise. The DC bin and the bins outside the used band carry nothing.

The FFT output for bin b of one antenna is

.. math::

   Y(b) = 2^{-S(N)} \sum_{n=0}^{N-1} y(n) e^{-j 2 \pi n b / N}

with S(512) = 5, S(1024) = 5 and S(2048) = 6, applied to the N samples that follow the cyclic prefix.

Pilot symbol
------------

The pilot is a Zadoff-Chu sequence of prime length Nzc and root u (1 <= u < Nzc), both taken from the frame configuration:

.. math::

   z(m) = e^{-j \pi u m (m + 1) / N_{zc}}, \quad m = 0, \dots, N_{zc} - 1

Layer l (0 to 3) transmits on used bin b(k) the value p_l(k) = z(k mod Nzc) (-j)^(l b(k) mod 4). This is the layer-0 pilot cyclically delayed by l N/4 samples, so after despreading each layer's impulse response appears in its own quarter of the time axis. Layers that are not configured transmit nothing. A layer's data symbols have unit average power and its pilot has unit magnitude on every used bin, so one channel estimate serves both.

Coding chain
------------

Every codeword of a job is built the same way. The numbers below use the job's code table entry (base matrix of mb rows and nb columns, lifting size Z, redundancy-version offsets k0[0..3]), its modulation with Qm bits per symbol, and its rate-matched length E.

CRC
   The information block has K_info = (nb - mb) Z bits. Its first K_info - 24 bits are payload and the last 24 bits are the CRC. The CRC register r is 24 bits wide and starts at all ones. Each bit b is taken in turn, first bit first, as f = r[23] xor b and r = ((r << 1) xor (f ? P : 0)) mod 2^24, where P is the CRC_POLY register. The CRC of a payload is r after its last bit, appended most significant bit first. A received block passes when r, started at all ones, is zero after all K_info bits. A block of zeros therefore fails whenever bit 0 of P is set.

LDPC code
   The parity-check matrix H has mb Z rows and nb Z columns. A base-matrix entry (r, c) with shift s places the Z x Z identity shifted so that row r Z + i has a one in column c Z + ((i + s) mod Z), for i = 0 to Z-1. The code is systematic. The codeword c holds the information block in bits 0 to K_info - 1 and parity after it, and satisfies H c = 0. Nothing is punctured, so the circular buffer length is Ncb = nb Z.

Rate matching
   Bit i of the rate-matched sequence is f(i) = c((k0[rv] + i) mod Ncb) for i = 0 to E-1. When E exceeds Ncb, the buffer repeats.

Bit interleaving
   With C = E / Qm columns, bit f(j C + t) moves to position g(t Qm + j), for row j = 0 to Qm-1 and column t = 0 to C-1. Symbol t of the codeword carries the bits g(t Qm) to g(t Qm + Qm - 1), named b0 to b(Qm-1).

Modulation
   Gray mapping with even bits on the in-phase axis and odd bits on the quadrature axis. For each axis the amplitude is built from the axis bits (b0 b2 b4 b6 for I, b1 b3 b5 b7 for Q), writing s_i = 1 - 2 b_i:

   ========== ============================================ ===========
   Qm         in-phase amplitude before scaling            scale
   ========== ============================================ ===========
   2          s0                                           1/sqrt(2)
   4          s0 (2 - s2)                                  1/sqrt(10)
   6          s0 (4 - s2 (2 - s4))                         1/sqrt(42)
   8          s0 (8 - s2 (4 - s4 (2 - s6)))                1/sqrt(170)
   ========== ============================================ ===========

Resource mapping
   A job's resource elements are ordered by data symbol, then by logical subcarrier (ascending through its ranges), then by layer (ascending through its layer mask). The symbol sequences of codewords 0 to C-1 of the job are concatenated and fill the resource elements in that order, so resource element p carries symbol p mod (E/Qm) of codeword floor(p / (E/Qm)).

Soft values and decoding
------------------------

An LLR is log P(b = 0) / P(b = 1), so a positive value favours 0. The demapper delivers 6-bit LLRs saturated to [-31, 31]. Its arithmetic is fixed in the demapper section.

Decoder input
   The loader builds the decoder input L_in(v) for every circular-buffer position v = 0 to Ncb-1 as the sum of every received LLR that rate matching placed on v (none, one, or several when E exceeds Ncb), plus the HARQ prior for v when the job is a retransmission, saturated to [-127, 127].

Layered min-sum
   The decoder keeps an a-posteriori value L(v) (8-bit, saturated to [-127, 127]) per bit and a check-to-variable message R per nonzero circulant and lane, all zero at the start. One iteration processes the base-matrix rows r = 0 to mb-1 in order. For row r, every check i (0 to Z-1) reads the variables of its circulants, v = c Z + ((i + s) mod Z), and computes

   * Q(v) = sat(L(v) - R_old(v)), saturated to [-127, 127]
   * min1, the smallest ``|Q|`` in the check, and idx, its first position in column order
   * min2, the smallest ``|Q|`` over the other positions (equal to min1 when two positions tie)
   * the sign product of all Q in the check, counting Q = 0 as positive

   Then for every position, R_new = sign x floor(3 m / 4), where m is min2 at idx and min1 elsewhere, and sign is the product of the signs of the other positions. The new a-posteriori value is L(v) = sat(Q(v) + R_new(v)).

Early stop
   During an iteration the decoder evaluates every check on the hard decisions of the values it read (bit 1 when L < 0), and notes whether any hard decision changed between a read and its write. When every check was satisfied and nothing changed, the hard decisions form a codeword and decoding stops after that iteration. Otherwise it stops after the maximum number of iterations of the code table entry.

Outputs
   Hard decisions of the information bits go through the CRC check and to memory. The extrinsic value of a bit is sat(L(v) - L_in(v)), saturated to [-127, 127].

Memory layouts
--------------

Decoded data of codeword n of a job is written at OUT_ADDR + n x ceil(K_info / 128) x 16. Information bit i is bit (i mod 8) of byte floor(i / 8), and byte 0 of each 16-byte beat sits in data bits [7:0]. The pad bits of the last beat are zero.

The HARQ buffer of codeword n starts at HARQ_ADDR + n x ceil(Ncb / 16) x 16 and holds one signed byte per circular-buffer position in position order. After a pass that fails its CRC, the decoder input L_in of that pass (channel LLRs plus prior, saturated) is written to the HARQ output buffer.

LLR memory
----------

The LLR memory holds 512 pages of 32 words, and a word holds 16 LLRs. A codeword occupies Qm rows of ceil((E/Qm) / 16) words each, every row starting on a word boundary, in consecutive words of its pages. It therefore needs n = ceil(Qm x ceil((E/Qm) / 16) / 32) pages, which count against its user's quota.
