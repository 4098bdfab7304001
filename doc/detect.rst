Detection
=========

The detector (``bnc_detector``) runs the pass-1 sweep and the per-codeword passes. The sweep detects every data symbol once, over all allocated subcarriers in increasing order, with s = W y from the frame's MMSE weights, and hands each resource element to the demapper together with its bias, its effective noise and the codeword position that it fills. A per-codeword pass walks the resource elements of one codeword and cancels the interference of the other layers with the soft symbols that the remapper has published. Both share one datapath. The demapper (``bnc_demapper``) turns each resource element into Qm max-log LLRs for rate recovery.

The remapper (``bnc_remapper``) turns the decoders' extrinsic values into soft symbols and variances and publishes them in the two-version soft store (``bnc_soft_store``). Each of these four units registers ``i_rst_n`` once, so it enters and leaves reset one cycle after ``i_rst_n`` falls and rises.

Detector
--------

Symbols and weights
~~~~~~~~~~~~~~~~~~~

The detector follows three inputs:

* ``i_event``. Every EVENT_SYMBOL_DONE queues its data symbol (slot, symbol index j, and the frame's ``frame_id``, ``num_sc`` K and ``num_layers`` L from the event's ``cfg``). Symbols are swept in the order of their events. The queue holds 16 symbols, one per ring slot, and an assertion fails if a seventeenth arrives. The event also records L for its ring slot, which passes use. EVENT_FRAME_START forgets any weight record of the same ``frame_id``, so that an identifier can be reused. Other events are ignored.
* ``i_weight_progress``. The detector registers the progress report and keeps a record (``frame_id``, ``base``, ``complete``) for each of the last 16 frames whose first weight entry it has seen. A new frame is recognised when ``valid`` rises, when ``frame_id`` or ``base`` changes, or when ``written`` becomes 1.
* ``i_jobs``. A job takes part in the sweep of subcarrier k of a data symbol of frame F when ``valid`` is set, its ``frame_id`` is F and ``stopped`` is clear. These conditions, and the ranges and layer masks, are sampled once per subcarrier, at most three cycles before its reads are issued, so a job that stops drops out within a subcarrier. The fields that route a resource element (``cw_base``, ``num_cw``, ``modulation`` and ``columns``) are taken from a copy registered one cycle before the routing, and they must not change while the job takes part in a sweep.

Frame identifiers must be distinct among the frames that have symbols, weights or passes in flight.

Weight entry (base + k) mod 3200 of frame F is read only after the detector has seen F's first entry, and then only while F's record shows ``complete`` or the report shows F with ``written`` greater than k. The detector acts on the report as it stood two cycles earlier, which is safe because ``written`` only grows within a frame. A subcarrier therefore never reads an entry before it is written, and the sweep chases a weight path that is still writing the frame. A subcarrier that no job owns reads nothing and never waits for weights, so a symbol whose frame has no active job is swept without weights. This covers a frame lost for lack of channel-ring room, once the scheduler has stopped its jobs.

Sweep order
~~~~~~~~~~~

A symbol is swept over k = 0 to K-1 in increasing order, two cycles per subcarrier whether or not it is owned, after two cycles of preparation. When the symbol index j is 1, every job's position counter is cleared at the start of the symbol.

The owner of resource element (k, l) is the lowest-numbered job that takes part, has bit l of ``layer_mask`` set, has some range r at or below ``last_range`` with ``first`` <= k <= ``last``, and has l < L. Validation forbids two owners, and an assertion checks it. A subcarrier is owned when at least one of its layers has an owner. For an owned subcarrier the detector waits until the weight entry is readable, the output buffer has room for two beats and no pass step holds the datapath (see `Sharing the datapath`_), and then issues one read of the data-symbol ring (``o_sym_rd_slot``, ``o_sym_rd_sc`` = k) and one read of the weight ring in the same cycle. Consecutive reads are at least two cycles apart.

Routing
~~~~~~~

Each job slot has a position counter (codeword n and column t). The owned resource elements of a subcarrier are routed in increasing layer order, and each resource element of job J

* goes to codeword ``cw_base`` + n (modulo 512) at column t, with ``last`` set when t = ``columns`` - 1,
* is then counted, so t advances by one and, past ``columns`` - 1, returns to 0 while n advances by one.

This is the resource mapping of the datapath specification, with C = ``num_cw`` and E/Qm = ``columns``. A resource element that would land at n >= ``num_cw`` is treated as unowned (no lane, owner none), which a validated job never produces, and an assertion checks it. ``columns`` must be at least 1.

Owner map and codeword starts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The owner map holds one 40-bit word per ring slot and subcarrier (16 x 1600 words, one RAM per slot). Bits [10l+9:10l] describe layer l: bit 9 is set when the layer has an owner and bits [8:0] are the codeword. The sweep writes the word of every subcarrier k < K of the slot, owned or not, so a word never holds a previous frame's owner. A subcarrier's word is written in the cycle after its second half is routed, so the sweep writes a slot at most every other cycle. A pass reads it with a latency of one cycle. Each slot is a single-port RAM, and an assertion checks that no slot is written and read in the same cycle. A pass can walk the slot that the sweep is writing for the same frame, because a codeword near the start of a symbol can be decoded and granted a pass before the sweep reaches the symbol's last subcarrier. The pass then holds its step for one cycle (see `Sharing the datapath`_). In legal operation a pass never meets a write for a later frame, because a slot passes to the next frame only after every pass of the old frame has reported done. A pass that has met the data-slot guard can, and it holds its step in the same way.

When a resource element lands at column 0, the codeword's start position is recorded: the slot, the symbol index j, the subcarrier k and the layer l (21 bits, ``{slot, j, k, l}``). Two codewords can start in one cycle, so each of the two lanes writes its own RAM and a bit per codeword names the RAM with the newer record. The record goes out on ``o_cw_start`` in the same cycle for the remapper's copy. A pass reads it with a latency of one cycle.

Per-codeword passes
~~~~~~~~~~~~~~~~~~~

A pass (``i_pass``: codeword ``cw``, job slot ``job`` and pass number ``pass``) is accepted when ``i_pass_valid`` and ``o_pass_ready`` are both high. ``o_pass_ready`` is high whenever no pass is loading or walking, and one pass is handled at a time. At acceptance the detector copies the job's ``frame_id``, ``layer_mask``, ranges, ``columns`` and modulation from ``i_jobs`` and reads the codeword's start record. One cycle later it finds the range that holds the start subcarrier and takes L from the layer count recorded for the start slot. Another cycle later it takes the frame's weight base from the weight record of the job's ``frame_id``, which must exist (an assertion checks it). Weight readiness is not checked, because the sweep has already read every entry of the codeword. The walk starts in the next cycle.

The walk visits the codeword's subcarriers in resource-mapping order. Its state is the ring slot, the range r, the subcarrier k, the column t (starting at 0) and a flag for the first subcarrier. At each step:

1. The available layers are the bits of ``layer_mask`` below L, and on the first subcarrier only those at or above the start layer.
2. The lowest min(available, ``columns`` - t) available layers are taken. Taken layer l becomes a lane with column t plus the number of taken layers below l, and with ``last`` set at column ``columns`` - 1.
3. t advances by the number of taken layers, and the pass ends when t reaches ``columns``.
4. k advances by one. At the ``last`` subcarrier of range r it moves to the ``first`` subcarrier of range r + 1, and after range ``last_range`` to range 0 with the ring slot advanced by one, modulo 16.

Only subcarriers that hold a resource element of the codeword are visited, and no step divides. An assertion checks that every step takes at least one layer and that the owner map names the pass's codeword on every taken layer.

Each step reads one subcarrier in the order of the read pipeline model of the protocol specification (``OWNER_MAP_LATENCY`` 1, ``STATE_LATENCY`` 1, ``SOFT_STORE_LATENCY`` 4, ``READ_DEPTH`` 6). The model's ``SOFT_STORE_LATENCY`` is the package's ``SOFT_RD_LATENCY``, and the detector requires it to equal ``SYMBOL_RD_LATENCY`` and ``WEIGHT_RD_LATENCY``. With the step in cycle c:

======== ==================================================================================
Cycle    Action
======== ==================================================================================
c        owner-map read of (slot, k)
c + 1    owner word returns, and for each layer m the owner's ``i_cw_soft`` entry is registered
c + 2    soft-store read (``o_soft_rd_*``) with the registered version of each layer, symbol-ring and weight-ring reads, layers 0 and 1 to the datapath
c + 3    layers 2 and 3 to the datapath
c + 6    soft values and ring data return together, and the priors are selected
======== ==================================================================================

Layer m of the subcarrier uses the soft value that returns when the pass number is at least 1, m < L, the owner word has an owner for m, and the owner's state registered in cycle c + 1 is SOFT_PUBLISHED. ``o_soft_rd_version`` bit m is then the owner's version bit registered in c + 1, and 0 otherwise. Every other layer reads as zero prior (soft symbol 0, variance ``SOFT_VAR_ONE``), whatever the soft store returns. This covers no owner and an owner in state SOFT_NONE or SOFT_ABORTED. The other layers of the pass's own codeword are cancelled like any other layer, with the codeword's last published pass, and a lane never uses the prior of its own layer. A flip that changes the owner's entry after cycle c + 1 does not affect the read, which returns the complete older version. A pass with number 0 issues no soft-store read and uses zero prior on every layer, so its arithmetic is exactly that of the sweep.

Sharing the datapath
~~~~~~~~~~~~~~~~~~~~

The sweep has priority. A pass takes a step only in a cycle in which it is walking, it did not step in the previous cycle, the output buffer has room for two beats (a step reserves them as a sweep subcarrier does), the sweep is not busy, and the sweep is not writing an owner word to the slot that the step reads. The sweep is busy when it has an owned subcarrier whose weight entry is readable and whose beats have room, and in the cycle after it issues an owned subcarrier. A step holds off the sweep's issue for the next two cycles, so that ring reads and datapath halves of the two never overlap.

A pass therefore advances only in cycles that the sweep leaves free: unowned subcarriers, waits for weights, symbol preparation and idle time. A sweep subcarrier that becomes ready waits at most two cycles (one subcarrier slot) for a pass step already issued, and the pass resumes as soon as the sweep stops being busy. Nothing bounds the time a pass waits behind the sweep.

Pass done, stop and release
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``o_pass_done_valid`` is asserted for one cycle, with the accepted ``i_pass`` value, in the cycle in which the reads of the pass's last step return (cycle c + 6 of that step). The report counts from the step's read cycle, so a pass that reads no soft values (pass 0) or no ring data (a rewritten pass) reports in the same cycle. Every read of the pass (owner map, state lookup, soft store and rings) has then been issued and returned, and none follows. Pass-done reports keep the order of acceptance.

The detector does not look at ``stopped`` or ``release_due`` during a pass. An accepted pass always walks to its end and reports done, whether its job has stopped, been aborted or had its frame's release become due in the meantime. The scheduler must therefore count a granted pass against its frame's slots and weight region until its done report, and grant only passes that can finish before the slot is reused.

Data-slot guard
~~~~~~~~~~~~~~~

The ingress marks each ring slot (``i_slot_marks``, one ``slot_mark_t`` per slot) with the 16-bit sequence number of the data symbol that it holds and a ``writing`` bit, which is set at least two cycles before the symbol's first write and cleared after its last (see the ingress in the front-end document). The detector registers the marks, so it acts on them one cycle late, and the margin of two cycles covers that. Every ring read leaves the detector from a register, so its guard is decided in the cycle before, on the marks at ``i_slot_marks``. These are exactly the marks that the registered copy holds in the read's cycle, so the guard applies to the read as issued, as if it were checked there. A read that passes it is therefore presented before the slot's first write and, because the ring delays reads and writes alike, reaches the RAMs before it, so it returns the old symbol although the write may land while its data is still on the way. Every EVENT_SYMBOL_DONE also records, for its slot, the frame identifier, the symbol index j and the sequence number of the slot's registered mark.

A read of slot s that expects sequence number q is issued only when the registered mark of s shows ``writing`` clear and sequence number q. Otherwise no symbol-ring or weight-ring read is issued for that subcarrier or step, and its lanes leave with ``rewritten`` set. The datapath still produces them, from whatever its input registers hold.

* The sweep expects the sequence number recorded for the head symbol's slot. The check is made with the issue decision and applies to the read in the next cycle. The slot's record cannot change in between, because another EVENT_SYMBOL_DONE for that slot would be a seventeenth symbol in the queue. The second half of a subcarrier repeats the first half's ``rewritten``. Every later subcarrier of the symbol is checked again, so the rest of a rewritten symbol is swept without reads.
* A pass expects, in the slot of its start record, the sequence number recorded for that slot, provided the slot's record still shows the job's frame and the start record's symbol index. Otherwise the pass is rewritten from its first step. The expected number advances by one each time the walk moves to the next slot. Each step is checked at its step cycle and again for its ring read in c + 2, and the read is issued only when both pass. The second check is made in c + 1 together with the pass's failure flag, which cannot change in between because steps are at least two cycles apart. Once a step fails, the pass is rewritten, and it issues no further ring reads and marks every later lane. It still walks to its end and reports done in the usual way, so the scheduler's accounting of detection does not change. Its owner-map and soft-store reads go ahead, and the owner check on them is not made for a rewritten step, because the new symbol's sweep can have rewritten the owner map.

What rate recovery and the scheduler do with ``rewritten`` lanes is given in the rate-recovery document and in the interface specification (Data-slot guard). Assertions check that no symbol-ring read is issued to a slot whose registered mark shows ``writing``, that every read matches the expected sequence number, and that a rewritten pass issues no further ring read.

Arithmetic
~~~~~~~~~~

For resource element (k, n) with the 16-bit antenna samples y_a of the symbol ring, the weight entry of the subcarrier and the priors (p_m, v_m) of the four layers (the soft value of layer m as ``re`` + j ``im`` with ``SOFT_FRAC`` = 6 fraction bits, and its 6-bit ``variance`` with ``SOFT_VAR_FRAC`` = 5 fraction bits, 32 meaning 1.0):

1. acc = sum over a of w[n][a] y_a, computed exactly (36-bit signed real and imaginary parts).
2. With e = ``exponent`` + 12, u = floor(acc 2^(min(e, 16) + 1)), clamped to [-2^18, 2^18 - 1]. This is w_n y with 13 fraction bits.
3. c = sum over m != n, m < L of g[n][m] p_m, computed exactly as complex integers (real and imaginary parts of 28 bits with 22 fraction bits).
4. The symbol is s = sat16(floor((2^9 u - c + 2^9) / 2^10)), separately for the real and imaginary parts, in ``SYM_FRAC`` = 12 fraction bits, so 4096 is one unit of symbol amplitude. sat16 clips to [-32768, 32767]. With c = 0 this is s = sat16(floor(acc 2^e + 1/2)) wherever the clamp of step 2 does not act, and exactly the sweep's s = W y in every case.
5. The bias is b = max(Re g[n][n], 0), an unsigned 17-bit value with ``BIAS_FRAC`` = 16 fraction bits.
6. The effective noise is the nonnegative sum

   .. math::

      v = \nu_n + \sum_{m \ne n,\ m < L} |g_{nm}|^2 v_m

   formed exactly with 37 fraction bits (``noise_gain`` shifted left by 17 plus the squares of the 18-bit gains times the 6-bit variances), then rounded up to ``NOISE_FRAC`` = 24 fraction bits and saturated to 2^24 - 1. Rounding up keeps a positive sum positive, so v is 0 only when the exact sum is 0, and an assertion checks this on every lane. The sum is 0 when ``noise_gain`` and every term |g_nm|^2 v_m are 0. A layer whose estimated channel is near zero (a dead receive antenna with tiny sigma^2) has a noise gain of 0 and a zero row of G, so its lanes carry v = 0 and b = 0, and the demapper gives them LLRs of 0. The effective noise is never formed as a difference. With every v_m = 1, which is the sweep and pass 0, the value equals the sum with 32 fraction bits rounded up to 24.

The sweep's priors are zero prior on every layer.

Outputs
~~~~~~~

The owned layers of one subcarrier leave as one or two beats of ``det_beat_t``, and so do the taken layers of one pass step. The first beat carries the first two of them in increasing layer order and the second carries the others, so lane 0 of a beat is always valid and lane 1 is valid when a second resource element is present. The beats of a subcarrier follow each other. Sweep beats keep the sweep order, pass beats keep the walk order (so the columns of a pass leave in increasing order), and the two streams interleave by subcarrier in the order of their reads. The fields of an invalid lane are zero.

============= ====== ==============================================================
Field         Width  Meaning
============= ====== ==============================================================
``valid``     1      lane carries a resource element
``cw``        9      codeword index
``job``       5      job slot
``extra``     1      0 for the sweep, 1 for a per-codeword pass
``bits``      4      Qm of the job's modulation
``column``    14     column t within the codeword, 0 to ``columns`` - 1
``columns``   14     E/Qm of the job
``last``      1      t = ``columns`` - 1
``rewritten`` 1      the lane's ring read was not issued because its data slot was rewritten
``s_re``      16     real part of s, signed, 12 fraction bits
``s_im``      16     imaginary part of s
``bias``      17     b, unsigned, 16 fraction bits
``noise``     24     v, unsigned, 24 fraction bits
============= ====== ==============================================================

Backpressure on ``i_det_ready`` fills the output buffer of 32 beats, which is a register for the beat on ``o_det_data`` and a FIFO behind it. A beat goes straight to the register when the register is free and the FIFO is empty. Every issued subcarrier and every pass step reserves two beats until it has been packed, and neither is issued unless the FIFO occupancy and the reservations leave room for two more beats. Both therefore stall and never drop. ``o_det_valid``, ``o_sym_rd_valid``, ``o_weight_rd_valid``, ``o_sweep_done_valid``, ``o_pass_ready``, ``o_soft_rd_valid`` and ``o_pass_done_valid`` are low in reset. Every output of the detector leaves a register, except ``o_soft_rd_version``, which is the AND of two. Each of these valid and ready outputs has a register of its own that also takes ``i_rst_n`` in, so it is low from the cycle in which the unit enters reset without a gate after the register.

``o_sweep_done_valid`` is asserted for one cycle, with the symbol's ``frame_id``, symbol index and slot, once every read of the symbol has been issued and its data has returned. Sweep-done reports follow the symbol order, and a symbol with nothing owned still gets one after its walk.

Reset
~~~~~

Reset empties the symbol queue, the weight records, the layer counts and symbol records of the slots, the job position counters, the pass in progress, the datapath pipeline and the output buffer. The registered copy of the slot marks follows ``i_slot_marks`` in reset as well. A symbol queued before reset is not swept, and a pass accepted before reset gets no done report. An event in the first cycle after reset, the second cycle after ``i_rst_n`` rises, is taken normally. A pass must not be offered for a frame whose weights and symbols the detector has not seen since reset. The owner map and the start records are not cleared.

Demapper
--------

Each lane of a beat is one resource element, and its LLRs are computed from ``s_re``, ``s_im``, ``bias``, ``noise`` and ``bits`` alone. The method is max-log with the min approximation of the "Hardware implementation of MIMO transceiver" dissertation (section 4.3, "Sym2bits and Bit2sym block", equation (20)), for the Gray mapping of the datapath specification. Each axis is demapped on its own. With k = Qm/2 axis bits, bits c0 to c(k-1) of an axis are b0, b2, b4, b6 for the real part and b1, b3, b5, b7 for the imaginary part. A ``bits`` value other than 2, 4 or 6 is taken as 8. Every step below is exact integer arithmetic, and floor(x / 2^n) is a right shift.

1. Level spacing. a = floor((b C + 2^17) / 2^18), where b is ``bias`` and C is 185364, 82897, 40450 or 20106 for Qm = 2, 4, 6 or 8 (2^18 / sqrt(2), sqrt(10), sqrt(42) and sqrt(170), rounded). a has 16 fraction bits.
2. Products. For each axis with component r (``s_re`` or ``s_im``), p = abs(r) a and q = a^2, with 28 and 32 fraction bits.
3. Distances. For the magnitudes m = 1, 3, ..., 15, f(m) = q m^2 - 32 p m. This is the squared distance from abs(r) to the level m a, less r^2, in units of 2^-32.
4. Differences. For axis bit j >= 1, D_j = min over S(Qm, j, 1) of f - min over S(Qm, j, 0) of f, with the sets in the table below. For the sign bit, D_0 = q + 32 p - min of f over the magnitudes of the modulation (1 to 2^k - 1), negated when r < 0.
5. Scaling. ``bnc_recip`` returns the mantissa M and shift s of 1/v for the 24-bit ``noise`` value v. With A = min(floor(abs(D) / 2^(s - 14)), 511), the LLR is sign(D) min(floor((A M + 2^20) / 2^21), 31). When v = 0 the LLR is 31 sign(D), or 0 when D = 0.

== === ============================ ============================
Qm j   S(Qm, j, 0)                  S(Qm, j, 1)
== === ============================ ============================
4  1   1                            3
6  1   1, 3                         5, 7
6  2   3, 5                         1, 7
8  1   1, 3, 5, 7                   9, 11, 13, 15
8  2   5, 7, 9, 11                  1, 3, 13, 15
8  3   3, 5, 11, 13                 1, 7, 9, 15
== === ============================ ============================

The LLR of c_j on the real axis is ``llr[2j]`` and on the imaginary axis ``llr[2j+1]``, so bit b_i of the symbol is in ``llr[i]``, and ``llr[i]`` for i >= Qm is zero. The LLR unit is 1/2, so the output approximates (d1 - d0) / v in 6 bits, where d0 and d1 are the smallest squared distances from s to the scaled constellation points (bias times the Gray levels) whose bit is 0 and 1. A positive value favours 0. Against exact max-log arithmetic on the same inputs the output is within 0.61 of a step wherever the exact value is below 30 in magnitude.

``valid`` follows the input lane, the other fields (``cw``, ``job``, ``bits``, ``column``, ``columns``, ``last``) pass through, and an invalid lane leaves as all zeros. Beats leave in the order they came in.

The lane pipelines cannot stall, because the reciprocal cannot. ``o_ready`` is therefore high while the 16-beat output FIFO and the beats in the pipeline leave room for one more beat, and it depends only on internal state. A consumer that is always ready sees one beat (16 LLRs) per cycle. ``o_ready`` and ``o_valid`` are low in reset, and reset discards every beat in the pipeline and the FIFO.

Remapper
--------

The remapper (``bnc_remapper``) turns the extrinsic LLRs of a decoded pass into a soft symbol and a variance for every resource element of the codeword. It writes them to the soft store, into the version that the codeword has not published, and then reports the version flip to the scheduler on ``o_publish``.

Extrinsic streams
~~~~~~~~~~~~~~~~~

An extrinsic stream is the nb beats that an engine sends for one pass, as the decoder specification describes. The remapper takes one stream at a time, and ``o_extrinsic_ready`` is high for at most one engine. Between streams it is ready for the engine that was not served last, and it turns to the other engine in the cycle after one in which only the other engine offers a beat. After reset it is ready for engine 1 first. A stream claims one of the four stream buffers with its first beat, and a first beat is taken only while a buffer is unclaimed, so an engine can be held at its first beat. A buffer is released when its stream has been walked. Each buffer holds 40 rows of 128 x 8 bits, one row per base-matrix column, and beat c is stored in row c. The buffers share one RAM of 160 x 1024 bits behind ``bnc_ram_1p``.

Beats pass a skid register of two beats on their way to the RAM. ``o_extrinsic_ready`` is a register, formed a cycle ahead from the next engine and the next fill of the skid register. A read for the resource-element walk has priority over a beat leaving the skid register. An engine that offers a beat in every cycle therefore sends its stream at one beat per cycle until walk reads fill the skid register, and then waits.

The remapper keeps its own copy of what it needs from the code table (``i_code_write`` words 0, 2 and 3 of each entry, that is Z, nb and the four k0 values) and of the codeword start records (``i_cw_start``, at most two per cycle, one per lane). Like the engines' tables, the code table copy is kept through reset. The start records sit in one RAM per lane with a bit per codeword that names the lane of the newest record, and reset clears those bits, so a record written before a reset must be written again before it is used.

Resource elements
~~~~~~~~~~~~~~~~~

A stream of codeword n of job J is set up from n's start record {slot, j, k, l}, J's ``columns`` (E/Qm), ``modulation``, ``code``, ``rv``, ranges and layer mask, and the code table entry. The walk visits E/Qm resource elements from the start record in the resource-mapping order: the next layer of the layer mask on the same subcarrier, then the next subcarrier of the current range, then the first subcarrier of the next range up to ``last_range``, then the first subcarrier of range 0 in the next data symbol, whose ring slot is slot + 1 modulo 16. Resource element t (0 to E/Qm - 1) carries bits b0 to b(Qm-1) with

.. math::

   b_i \leftarrow L\bigl((k_0 + i\,E/Q_m + t) \bmod N_{cb}\bigr)

where L(v) is the extrinsic value of circular-buffer position v, Ncb = nb Z and k0 belongs to the job's redundancy version. This inverts the rate matching and bit interleaving of the datapath specification, and with E greater than Ncb the buffer repeats. k0 must be below Ncb, and an assertion checks it. The setup of a stream takes about 40 cycles (two 14-step restoring divisions for (E/Qm) mod Ncb and for the column and offset of k0) and overlaps the walk of the stream before it.

Arithmetic
~~~~~~~~~~

Every step is exact integer arithmetic, and floor(x / 2^n) is an arithmetic right shift. The input is the 8-bit extrinsic value L in the decoder's LLR unit of 1/2, so the LLR in natural units is x = L / 2 and a positive value favours 0.

1. Bit mean. g = sign(L) (16 a - a^2) with a = min(abs(L), 8), in units of 1/64. This is G(x) of the sigmoid-like approximation of tanh(x / 2) in the "Hardware implementation of MIMO transceiver" dissertation (section 4.3, "Sym2bits and Bit2sym block", equation (23)) with epsilon = 4, gamma = 2 / epsilon and lambda = 1 / epsilon^2, and it is E[s] for s = 1 - 2b.
2. Axis expectations. Each axis is handled alone, with k = Qm / 2 bits c0 to c(k-1), which are b0, b2, b4, b6 for the real part and b1, b3, b5, b7 for the imaginary part. Start with T = U = 2^18. For n = k - 1 down to 1, with s = k - n and P = g_n T / 64 (always an integer),

   T <- 2^(s+18) - P and U <- 2^(2s+18) - 2^(s+1) P + U.

   T and U are then E[t] and E[t^2] of the amplitude recursion t <- 2^s - c_n t of the Gray mapping in the datapath specification, exactly and with 18 fraction bits, because the formula is multilinear in the bit signs.
3. Mean amplitude. A = g_0 T and M = floor((A + 2^11) / 2^12), the mean amplitude with 12 fraction bits.
4. Symbol. The component is floor((M C + 2^21) / 2^22), saturated to [-128, 127], with C = 46341, 20724, 10112 or 5026 for Qm = 2, 4, 6 or 8 (2^16 / sqrt(2), sqrt(10), sqrt(42) and sqrt(170), rounded). ``re`` comes from the real axis and ``im`` from the imaginary axis, with ``SOFT_FRAC`` = 6 fraction bits.
5. Variance. Each axis gives V = max(2^6 U - M^2, 0) in units of 2^-24. With S = V_real + V_imag and Q = min(floor(S / 2^12), 2^21 - 1), the variance is min(floor((Q D + 2^22) / 2^23), 63), with D = 32768, 6554, 1560 or 386 (2^16 / 2, 10, 42 and 170, rounded) and ``SOFT_VAR_FRAC`` = 5 fraction bits.

With every extrinsic value zero the result is the zero prior (0, 0, 32). Against floating-point arithmetic with the same G over 3000 random inputs, the symbol is within 0.0079 and the variance within 0.0166.

Writes and flip
~~~~~~~~~~~~~~~

The soft values of a stream leave in walk order, one write per resource element at (slot, k, l), into version ``!i_cw_soft[cw].version`` as it reads when the stream's first element reaches the output. The output is a register behind the 16-entry output FIFO, and it is refilled in the cycle in which its element is written or dropped, so the store can take one write per cycle. The streams keep the order in which they were taken, and the next stream's first write comes at the earliest in the second cycle after the previous stream's publish report.

The remapper registers ``i_jobs[job].release_due`` and whether ``i_cw_soft[cw].state`` is SOFT_ABORTED in every cycle, and tests the registered values before every write and in the cycle of the flip. A release or abort therefore acts from the cycle after it arrives. Once either holds, the remaining writes of the stream are dropped (``o_soft_wr_valid`` stays low and the elements are discarded at one per cycle) and the flip is dropped. ``o_soft_wr_valid`` can therefore fall without a transfer when release or abort arrives. The flip is ``o_publish_valid`` for one cycle, exactly two cycles after the last accepted write, with ``publish`` = {cw, job, version written, ``flipped`` = 1}. Every stream taken gets exactly one report, and a stream whose writes or flip were dropped gets ``flipped`` = 0 as soon as its last element has left.

An assertion checks rule 14 of the soft-symbol protocol: no accepted write reaches the older version of a codeword (the version other than the one just published) within 5 cycles of its flip (``WRITE_GAP`` of the read pipeline model). The scheduler keeps the gap by granting no pass of a codeword whose previous pass is in flight, so the assertion can only fire when two passes of one codeword are offered back to back.

Rate and latency
~~~~~~~~~~~~~~~~

The figures were measured in the ``remap`` testbench on the target code (Z = 128, nb = 24, 256-QAM, E = 3072, so 384 resource elements per stream), with beats offered every cycle.

=========================================================== ==========================
Figure                                                      Value
=========================================================== ==========================
Intake, one stream of 24 beats                              24 to 56 cycles
Walk and writes, soft store always ready                    one resource element per cycle
Streams back to back, soft store always ready               395 cycles per stream
Last beat of a stream to its first write (idle remapper)    69 cycles
Last beat of a stream to its publish report (idle remapper) 454 cycles
Streams buffered                                            4
=========================================================== ==========================

The walk reads each bit position's column in chunks of 16 positions, two chunks ahead per bit, and a walk read serves one chunk. At 256-QAM with the soft store always ready the walk keeps one element per cycle with Z = 16 and Z = 30 (300 writes in 301 cycles) and slows with smaller liftings (300 writes in 346 cycles with Z = 7). At 395 cycles per stream the remapper takes at most 21.4 publishing passes of the target code per symbol period of 8448 cycles, and fewer while detector reads of extra passes hold the soft store every other cycle. First passes alone need 16.7, so a sustained rate of extra passes above about 4.7 per symbol period fills the four buffers and then holds the engines at their extrinsic streams.

Soft store
----------

The soft store (``bnc_soft_store``) holds two versions of a soft value (``soft_value_t``, 22 bits) per ring slot, subcarrier and layer. There is one bank per layer, so that a read returns all four layers of a subcarrier in one cycle. A bank is seven one-port RAMs behind ``bnc_ram_1p`` with their output registers, of 8192 words each and 2048 in the last, selected by word address bits [15:13]. Each version is its own word because the RAM macros have no write mask, and a write carries one resource element.

=================== ======================================================
Item                Value
=================== ======================================================
Banks               4, one per layer
Words per bank      51,200 (2 versions x 16 slots x 1600 subcarriers)
Word address        version x 25,600 + slot x 1600 + k
Word                ``soft_value_t``: variance [21:16], im [15:8], re [7:0]
Total               4,505,600 bits
=================== ======================================================

A read (``i_rd_valid``) names a slot, a subcarrier and a version per layer, and ``o_rd_data`` holds the four words ``SOFT_RD_LATENCY`` = 4 cycles later. It changes only in the cycle in which a read returns. A read takes every bank in its cycle and has priority over writes. Accepted writes wait in a queue of two entries, and the oldest goes to its bank in each cycle without a read, at the earliest in the cycle after its handshake. ``o_wr_ready`` is high while fewer than two writes wait, so the store takes one write per cycle when there are no reads, and it takes writes in read cycles while the queue has room. A read reaches the banks one cycle after it is issued (see Macro placement in the synthesis document), and it also looks in the queue and returns a queued write to the word it reads (the newer of two), as the bank would once the write is done. A write accepted in cycle t is therefore returned by a read issued in cycle t + 1 or later, and a read issued in cycle t never returns a write accepted in cycle t or later, even while its data is still on the way. ``o_wr_ready`` is low in reset, and a read issued then is ignored. Reset drops the writes still in the queue, and a read issued in any of the last three cycles before reset returns nothing. Reset does not clear the contents, and a word read before it is written is undefined, so the detector qualifies every read by the owner's state. Assertions check that no write goes to a bank in a read cycle and that every address is below 1600.

Versions at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~

The remapper, the soft store, the detector and the scheduler together must keep a detector read away from a version that is being written. The top-level testbench binds a checker (``bnc_soft_checker``) into ``bnc_top`` for this rule. For every codeword it records the version under write, from the first accepted write of a stream until the stream's publish report, whether that report flips or abandons the stream after a release or an abort. It also records the version and the stream of the codeword's last flip, which the scheduler's state must match whenever it shows the codeword as SOFT_PUBLISHED. A stream's writes are taken to belong to the next publish report, and the codeword is taken from the remapper's stream register because the soft-store write carries none. Two further assertions (``a_soft_stream_order`` and ``a_soft_publish_stream``) check that the writes between two reports name one codeword and one version and that the report names them too. The owner word and the priors are taken from inside the detector. The checker is placed in the testbench because its per-codeword records and its copy of the soft store would otherwise add registers to the product.

Two assertions state the rule. A layer counts as read when the detector finds its owner in state SOFT_PUBLISHED at the state lookup, one cycle before the soft-store read.

* ``a_soft_read_not_written``: no soft-store read selects, on a layer that is read, the version that is under write for its owner.
* ``a_soft_prior_published``: when the read's data reach the datapath ``SOFT_RD_LATENCY`` = 4 cycles later, the prior of a layer that is read equals the word that the owner's last flipped stream wrote at the version read, and that version is the one published at the lookup. Every layer that is not read must carry the zero prior (symbol 0, variance ``SOFT_VAR_ONE``).

Every top-level test runs with the checker, and each run log ends with its counts. Extra-pass reads occur in ``top_ic``, ``top_dead``, ``top_iso_watchdog`` and ``top_release`` (with streams abandoned at release), while ``top_iso_abort`` decodes every codeword of the other users on its first pass. The checker also follows each codeword's state from the host abort and the stop notice, and fails if an aborted codeword's layers are read as anything but zero prior. ``top_abort_publish_m2`` to ``top_abort_publish_p2`` have other users' extra passes read an aborted owner's layer after its stop cycle.

Ports
-----

Detector:

======================== ====== ===============================================================
Port                     Dir    Use
======================== ====== ===============================================================
``i_event``              in     SYMBOL_DONE queues a symbol, FRAME_START clears a weight record
``i_slot_marks``         in     data-slot marks of the ingress (``slot_mark_t`` x 16)
``i_weight_progress``    in     weight path progress, as specified for the weight ring
``i_jobs``               in     admitted jobs
``o_sym_rd_*``           out    data-symbol ring read, data ``SYMBOL_RD_LATENCY`` = 4 cycles later
``o_weight_rd_*``        out    weight ring read, data ``WEIGHT_RD_LATENCY`` = 4 cycles later
``o_det_*``, ``i_det_*`` out/in beats to the demapper, valid/ready
``o_sweep_done*``        out    one pulse per swept data symbol
``i_pass*``, ``o_pass*`` in/out per-codeword pass, valid/ready, ``pass_cmd_t``
``o_pass_done*``         out    one pulse per pass once its reads have returned
``o_soft_rd_*``          out    soft-store read of one subcarrier, per-layer version
``i_soft_rd_data``       in     soft values, ``SOFT_RD_LATENCY`` = 4 cycles after the read
``i_cw_soft``            in     codeword states and version bits, sampled one cycle before the read
``o_cw_start*``          out    codeword start records, up to two per cycle
======================== ====== ===============================================================

Demapper:

================== ====== ==================================================
Port               Dir    Use
================== ====== ==================================================
``i_valid``        in     beat offered
``o_ready``        out    beat accepted when both are high
``i_data``         in     ``det_beat_t``
``o_valid``        out    result beat offered
``i_ready``        in     result beat taken when both are high
``o_data``         out    ``llr_beat_t``
================== ====== ==================================================

Remapper:

============================ ====== ===============================================================
Port                         Dir    Use
============================ ====== ===============================================================
``i_jobs``                   in     admitted jobs (allocation, modulation, code, rv, ``release_due``)
``i_code_write``             in     code table writes, snooped for Z, nb and k0
``i_cw_start*``              in     codeword start records from the detector, two lanes
``i_extrinsic*``             in/out extrinsic streams of the two engines, valid/ready per engine
``i_cw_soft``                in     codeword state and published version bit from the scheduler
``o_soft_wr_*``              out    soft-store write, taken when ``i_soft_wr_ready`` is high
``o_publish*``               out    one report per stream taken, no ready
============================ ====== ===============================================================

Soft store:

============================ ====== ===============================================================
Port                         Dir    Use
============================ ====== ===============================================================
``i_wr_*``, ``o_wr_ready``   in/out one resource element per accepted write
``i_rd_valid``               in     read of one subcarrier, all four layers
``i_rd_slot``, ``i_rd_sc``   in     ring slot and subcarrier of the read
``i_rd_version``             in     version per layer
``o_rd_data``                out    four ``soft_value_t`` words, ``SOFT_RD_LATENCY`` = 4 cycles after the read
============================ ====== ===============================================================

Timing
------

The figures below were measured in the unit testbenches with the consumer always ready (``make unit-detect_sweep``, ``make unit-detect_pass`` and ``make unit-detect_demap``). A beat is counted from the cycle in which it is offered. In ``detect_pass`` a frame's two symbols are announced in mid-pass while its weight path still reports one entry every 7 cycles. The sweep of the first symbol chases the weights, 76 pass steps fit between its reads, and each sweep read still comes at most 5 cycles after its entry is reported (3 cycles of that are the detector's own report delay and issue).

==================================================== ==================================
Figure                                               Value
==================================================== ==================================
Sweep rate with weights and room available           2 cycles per subcarrier
Overhead between symbols                             2 cycles
Read on ``o_sym_rd_*`` to its first beat             13 cycles
Pass rate with the datapath free                     2 cycles per subcarrier
Pass accepted to its first soft-store read           5 cycles
Last read of a pass to the first of the next         4 cycles (passes offered back to back)
Last soft-store read of a pass to its done report    4 cycles
Sweep read after its weight entry, passes running    5 cycles at most
Demapper, accepted beat to ``o_valid``               14 cycles
Demapper rate                                        1 beat (16 LLRs) per cycle
==================================================== ==================================

Both units were synthesized alone at the slow corner with the unit synthesis script and timed before placement, after the high-fanout nets were buffered. The RAM wrappers were left out of the netlists, so the owner map, the start records and the detector's output FIFO storage are not in these figures, and paths that start at a RAM output (the owner word that selects the codeword state, for one) are not timed. The detector's RAM instances were removed from its netlist before timing, because the timer does not read a black box that is instantiated with parameters. The detector figures include the per-codeword passes. Its worst path runs from the sweep's state to its position counters.

============== ========= ================== ========================
Unit           Cells     Area (um^2)        Worst setup slack
============== ========= ================== ========================
Detector       159,910   17,437             +0.81 ns
Demapper       105,350   12,362             +1.24 ns
============== ========= ================== ========================

Verification
------------

==================== =======================================================================================================
Testbench            Checks and results
==================== =======================================================================================================
``detect_sweep``     Four frames (K = 96, 64, 32 and 32, L = 4, 3, 4 and 2) with eight jobs, a stopped job and a job of another frame. Every lane, every sweep report, the owner map and the codeword starts match a NumPy model of the resource mapping and the rules above bit for bit. Weights come from ``numpy.linalg.solve`` on Kronecker channels (receive correlation 0.9, transmit 0.7, condition number of A up to 851) and are quantized to the weight entry format, with nonzero gains towards unconfigured layers. On subcarriers 40 to 47 of the second frame, layer 1 has a zero row of W and G and a noise gain of 0, as the channel inversion gives a layer whose channel vanishes, and its 8 lanes in the first symbol carry a bias and a noise of 0 (those in the second symbol are rewritten and not checked). These lanes are left out of the output error. The output error against double-precision weights is 79.8 dB below unit symbol power (limit 38 dB). The sweep chases a weight path that writes one entry every 7 cycles and never reads ahead of it. The testbench's rings return data only in the cycle ``SYMBOL_RD_LATENCY`` and ``WEIGHT_RD_LATENCY`` after the read and random data in every other cycle, so a capture in another cycle fails the bit-exact checks. The last frame never gets weights, and its symbol waits until the testbench stops its job. A reset lands in the middle of the first frame, and the next run starts with a SYMBOL_DONE in the first cycle after reset. For the data-slot guard the testbench marks the slot of the second frame's second symbol under write with a new number once the sweep has issued the symbol's sixth read. No later read of the slot is issued, the 174 lanes of the rest of the symbol carry ``rewritten`` with every other field as the model gives it, and the symbol's sweep report follows.
``detect_pass``      Four frames (K = 48, 40, 24 and 64, L = 4, 3, 3 and 2) with nine jobs of every modulation, layer masks 0001, 0011, 0100, 0101, 0111 and 1010, codewords across ranges and symbols, across the ring's wrap from slot 15 to 0, and starting in mid-subcarrier. The sweep fills the owner map and the start records, then 24 passes run in six groups, each group back to back with its own table of codeword states (published on either version, SOFT_NONE and SOFT_ABORTED owners, and layers with no owner, all with random soft-store data behind them). Every sweep lane, every pass lane, the subcarrier of every soft-store read and every done report match a NumPy model bit for bit. Every done report comes exactly 6 cycles after its pass's last step, which is checked for every pass, among them three of pass 0 and the rewritten pass of the data-slot guard. The testbench's rings and soft store return data only in the cycle ``SYMBOL_RD_LATENCY``, ``WEIGHT_RD_LATENCY`` and ``SOFT_RD_LATENCY`` after the read and random data in every other cycle. The model lists each codeword's resource elements by the resource mapping, not from start records. Both versions of every soft-store entry hold different random values. In two passes an interferer's entry changes one cycle after a read's state lookup and before its soft-store read (SOFT_NONE to published, and published to the other version), and the read returns the value at the lookup (zero prior, and the older version). These are the detector's side of the read-pipeline counterexamples ``fault_flip_from_first_write`` (a lookup that finds SOFT_NONE as the flip lands returns zero prior) and ``fault_read_unpublished`` (a read of the unpublished version returns data that the model never published). In one pass the job's ``stopped`` and ``release_due`` are set after its second read, and the pass still delivers every lane and its done report. The symbols of a fourth frame are announced in mid-pass while its weights are still being written, one entry every 7 cycles, so the sweep chases them with passes stepping in its waits. No sweep read comes before its weight entry is reported or more than 5 cycles after it. Once 40 of its weight entries are reported, the last group runs a pass of the fourth frame's first codeword, which lies in the first 32 subcarriers of the slot that the sweep is still writing, so its steps meet the sweep's owner-map writes. The third frame has a dead antenna with sigma^2 at 2^-24 of the largest eigenvalue, and its third pass uses priors of variance 0 to 2 LSBs. The effective noise stays positive there, while the difference form g_nn(1 - g_nn) - sum of \|g_nm\|^2 (1 - v_m) of the same values is zero or negative on 24 of its 144 lanes. Weights come from ``numpy.linalg.solve`` on Kronecker channels (receive correlation 0.9, transmit 0.7, condition number of A up to 999 outside the dead-antenna frame) with random published priors. The output error against a double-precision IC computation with the same priors is 79.6 dB below symbol power on the first pass (pass 0), 76.2 dB on the second and 77.2 dB on the third (limit 38 dB), and 79.7 dB for the sweep. A reset lands during the first group with passes in flight and the output under random backpressure, and the next run starts with a SYMBOL_DONE in the first cycle after reset. A sixth group tests the data-slot guard. The testbench numbers the ring's symbols as the ingress does, and once a second pass of codeword 60 (45 steps over slots 15, 0 and 1) has issued its first soft-store read, it marks slot 0 under write with a new number. The pass issues exactly its 15 ring reads of slot 15 and none of slot 0 or 1, its lanes of the first 15 steps match the model bit for bit, the 30 lanes of the later steps carry ``rewritten`` with every other field as the model gives it, and its done report follows. A pass whose start slot's record has been replaced by a newer symbol is not tested.
``detect_demap``     6000 beats, all modulations, random and edge values (noise 0, 1 and 2^24 - 1, bias 0 and maximum, samples at full scale, bits not in 2 to 8), bit for bit against a NumPy model of the steps above, random valid and ready, and a reset in mid-traffic with a beat in the first cycle after it.
``remap``            57 extrinsic streams on both engines (53 checked, 4 cut by a reset) with a NumPy model of the arithmetic and the walk above, checked write by write and report by report: every modulation, E below, equal to and above Ncb, every redundancy version, seven codes (Z of 7, 16, 30, 64 and 128, k0 not always a multiple of Z), random start records, ranges and layer masks, walks that wrap the 16-slot ring, random detector reads that hold writes back, the flip exactly two cycles after the last accepted write, release and abort in the cycle of a stream's n-th write in mid-stream and at its last write (later writes and the flip dropped, one report with ``flipped`` = 0), a job released before its streams arrive, a reset in mid-stream with a beat in the first cycle after it, and the rate figures above.
``soft_protocol``    A soft store driven by the testbench alone: every layer and both versions at four addresses (the first and last slot and subcarrier), a read in the cycle after a write, per-layer version select, and three writes offered in consecutive cycles, with reads in all but one of them. The first two are taken and the third waits two cycles until a queued write has left. Reads return each queued write from the cycle after its handshake and the newer of two writes to one word, and no write is lost. A reset in mid-run follows. Both stores' write readies and the remapper's extrinsic ready stay high in the cycle in which ``i_rst_n`` falls and are low from the next cycle until ``i_rst_n`` has risen and one more cycle has passed. A write offered in the cycle in which ``i_rst_n`` rises is not taken, and one offered in the next cycle, the first after reset, is taken and read back. The first write after the initial reset also comes in the first cycle after reset. Outside reset, ``o_wr_ready`` of the store behind the remapper matches the queue rule above in every cycle. Then the read-pipeline counterexamples of the protocol models with a testbench reader that follows the read order of the protocol models against the remapper and the soft store: version select (a read that looks up in the flip cycle returns the new pass, one before it the zero prior), flip timed from the last accepted write (a read fills the store's queue and holds the fourth write back by one cycle, both reads find state none, the flip comes two cycles after the fourth write), and the write gap (two passes of one codeword offered back to back, so the third pass writes 4 cycles after the second one's flip; the gap assertion fires once and a read that looked up in the flip cycle still returns the published pass).
==================== =======================================================================================================
