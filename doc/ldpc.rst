LDPC decoder
============

Each of the two engines (``bnc_ldpc_engine``, parameter ``ENGINE`` = 0 or 1) takes the decoder input L_in of a pass from rate recovery one base-matrix column per beat, decodes it with layered normalized min-sum, checks the CRC-24 of the information bits and writes the decoded data, the HARQ write-back stream and, when asked, the extrinsic values. The arithmetic is the one of the "Soft values and decoding" section of the datapath specification and is reproduced bit for bit. The datapath is 128 lanes wide and processes one nonzero circulant per cycle. An engine decodes two codewords at once in two decoding contexts and alternates between their rows, so that a row rarely waits for the write-back of the row just before it.

The "Hardware implementation of MIMO transceiver" dissertation (section 4.2, "LDPC decoder") decodes its QC-LDPC code with a semi-parallel min-sum decoder that runs separate check-node and bit-node passes. This engine uses a layered schedule instead, which needs about half the iterations, and keeps the check-node messages in compressed form.

Code table
----------

Every engine keeps its own copy of the eight code table entries. The host writes them through ``i_code_write``, and both engines and rate recovery see the same writes. The word index is the byte offset in the code table window divided by four, so entry e occupies words e x 0x200 to e x 0x200 + 0x1FF, its header words are words 0 to 7 of the entry and circulant i is word 0x100 + i. The fields of these words are those of the code table in the interface specification (Code table), and the engine does not use the K0 fields.

The host marks an entry valid only after the checks listed with CODE_STATUS.RESULT in the interface specification, and the engine assumes a valid entry. It also needs every row of the base matrix to hold at least two circulants, which the host does not check (interface specification, Code table).

The table is kept through reset, like the contents of a RAM, and an entry is used only for passes whose command names it. An entry must not be written while a pass that uses it is in an engine, from its first load beat to its ``o_done``.

Code files
----------

The project codes are kept as text files in ``dv/tests/cases/codes``, and ``make_codes.py`` beside them generates them. A line that starts with ``#`` is a comment, and the first line of each file names the script. The first other line is the header, eight integers separated by spaces: mb, nb, Z, k0 of redundancy versions 0 to 3, and the maximum iterations. The next mb lines hold the base matrix, nb integers each, where -1 marks an empty position and any other value is the shift of the circulant at that row and column.

==================== ======= ==== ===== ========== =============== ==============
File                 mb x nb Z    rate  circulants max iterations  use
==================== ======= ==== ===== ========== =============== ==============
``bg_4x24_z128.txt`` 4 x 24  128  5/6   88         8               target code
``bg_16x40_z64.txt`` 16 x 40 64   3/5   201        10              tall code
``bg_4x24_z30.txt``  4 x 24  30   5/6   70         8               small lifting
==================== ======= ==== ===== ========== =============== ==============

Each parity part is dual-diagonal. Column nb - mb has three circulants, shift 1 in rows 0 and mb - 1 and shift 0 in one middle row, and column nb - mb + 1 + t has shift 0 in rows t and t + 1. A codeword is therefore encoded by summing the row syndromes of the information part, which gives the first parity column, and then solving the dual diagonal row by row. k0 is 0 for redundancy version 0 and 17/66, 33/66 and 56/66 of Ncb, rounded down to a multiple of Z, for versions 1 to 3. The information shifts are drawn from a fixed seed, and a draw that closes a cycle of length four is drawn again, so none of the codes has one.

Ports
-----

=========================== ==== ======================= ==========================================================
Port                        Dir  Type                    Meaning
=========================== ==== ======================= ==========================================================
``i_code_write``            in   ``code_write_t``        code table write, one word per cycle when ``valid``
``i_crc_poly``              in   24 bits                 P(x) of the CRC generator x^24 + P(x)
``i_load_*``                in   ``load_beat_t``         decoder input, one base-matrix column per beat
``o_result_*``              out  ``decode_result_t``     one result per pass, to the scheduler
``o_done_*``                out  ``engine_done_t``       one-cycle pulse when the pass has left the engine
``o_wr_req_*``              out  ``dma_req_t``           decoded-data write request, to the DMA
``o_wr_data_*``             out  ``dma_wdata_t``         decoded-data beats
``o_writeback_*``           out  ``writeback_beat_t``    HARQ write-back stream, to rate recovery
``o_extrinsic_*``           out  ``extrinsic_beat_t``    extrinsic values, to the remapper
``i_abort_valid``           in   1 bit                   drop every pass of ``i_abort_job``
``i_abort_job``             in   ``job_t``
=========================== ==== ======================= ==========================================================

Every transfer except ``o_done`` and the abort uses valid and ready and takes place in a cycle where both are high. Once a valid is high it stays high, with its data unchanged, until the transfer, except for the withdrawal after an abort described below. ``o_done_valid`` has no ready. Every output comes from a register of the engine or from a few gates after one, and no input reaches an output in the same cycle. The decode group structures (``load_beat_t``, ``writeback_beat_t``, ``engine_done_t``) are defined in ``bnc_decode_pkg``. Of the pass's ``decode_cmd_t`` the engine uses ``cw``, ``job``, ``user``, ``code``, ``out_addr`` and ``publish``, and it returns the whole command unchanged on every write-back beat.

Loading
-------

A pass arrives as nb beats, columns 0 to nb - 1 in order, with ``first`` set on column 0 and ``last`` on column nb - 1. Every beat carries the pass's command, which must be the same on all beats of the pass, and the code table entry is ``cmd.code``. Lane i of a beat is L_in of circular-buffer position column x Z + i, a signed byte in [-127, 127]. Lanes Z and above are ignored. Rate recovery sets ``drop`` on every beat of a pass that belongs to a dead job (see Abort). The engine reads ``drop`` from the first beat only, and every beat of a pass must carry the same value.

The engine has four banks, each holding the a-posteriori values and the input L_in of one pass. One bank is typically loading, two decoding and one draining, and a pass holds its bank from its first load beat to its ``o_done``. ``o_load_ready`` is high while a load is in progress or a bank is free, so once a pass has started every beat is taken in the cycle it is offered. The beats of a pass need not be contiguous, but the first beat of the next pass must follow the ``last`` beat of the one before.

Decoding
--------

A loaded pass starts decoding as soon as one of the two contexts is free, in the order in which the loads finished. Each context processes the rows of the base matrix in order, one circulant per cycle in the order of the code table, and its results equal those of a decoder that finishes each row before it starts the next. When both contexts are busy the engine alternates between them row by row. If the other context's next row cannot start, because its first column still waits for an earlier write of its own codeword, the current context goes on with its next row when it can. Within a row, the read of a column stalls until the earlier write of that column has landed.

The check-node state of a row is held in compressed form per lane: floor(3 min1 / 4), floor(3 min2 / 4), the position of min1, the sign product of the row and the sign of the check-to-variable message of every circulant. It gives exactly the messages R of the datapath specification. The messages are zero in the first iteration whatever the memories hold.

The checks of each row are evaluated on the hard decisions of the values read, and each write compares its hard decisions with those read, as the datapath specification states. After the last write of an iteration the context stops when every check of that iteration was satisfied and no hard decision changed, or when the iteration count has reached the maximum of the code table entry. A context does not wait for that decision and may already have started rows of the next iteration. Their updates are discarded when the decision is to stop, so the result is always that of the reported iteration count. The reported ``iterations`` is the number of iterations whose updates are in the result, 1 to the maximum.

Outputs of a pass
-----------------

A pass that has finished decoding joins the drain queue. The drain handles one pass at a time, in the order in which passes finished decoding, which need not be the order of loading. It sends the outputs of a pass in this order:

1. The decoded-data write request on ``o_wr_req``: ``addr`` = ``cmd.out_addr``, ``beats`` = ceil(K_info / 128), ``user`` = ``cmd.user``, ``job`` = ``cmd.job``. Decoded data is written after every pass that is not dropped, whatever its CRC outcome.
2. The data beats on ``o_wr_data`` in the memory layout of the datapath specification, information bit i in bit i mod 128 of beat floor(i / 128), pad bits zero and ``last`` on the final beat. No beat is sent before the request has been accepted.
3. After a pass whose CRC fails, the HARQ write-back stream on ``o_writeback``: ceil(Ncb / 16) beats carrying L_in of circular-buffer positions 0 to Ncb - 1 as loaded, position 16 b + j in bits [8 j + 7 : 8 j] of beat b, pad bytes zero and ``last`` on the final beat. Nothing is sent after a pass whose CRC passes.
4. When ``cmd.publish`` is set, the extrinsic values on ``o_extrinsic``, whatever the CRC outcome and after the write-back when there is one: nb beats, column c in beat c, lane i holding sat(L(v) - L_in(v)) for v = c Z + i, lanes Z and above zero, ``cw`` = ``cmd.cw``, ``job`` = ``cmd.job`` and ``last`` on column nb - 1. The drain reads one column every two cycles, so a stream takes at least 2 nb cycles. Nothing is sent when ``publish`` is clear.
5. The result on ``o_result``: ``cw``, ``job``, ``engine`` = ``ENGINE``, ``crc_ok``, ``iterations``, ``dropped`` = 0, ``data_written`` set when the decoded-data write request was taken, ``harq_written`` set when the write-back stream was sent and ``extrinsic_sent`` set when the last extrinsic beat was taken. The remapper's publish report for the pass follows the result or comes before it.
6. The pulse on ``o_done`` with ``cw``, ``job`` and ``engine``, in the cycle after the result is accepted. The bank is free for a new load from the next cycle.

The CRC register starts at all ones in every pass and runs over the K_info hard decisions as the data beats are formed, with the polynomial on ``i_crc_poly``. ``crc_ok`` is set when the register is zero after the last bit. The engine registers ``i_crc_poly`` before the CRC, so a change takes effect one cycle later. The polynomial must be stable while a pass drains, which in practice means it is changed only while both engines are idle.

Abort
-----

The engine registers ``i_abort_valid`` and ``i_abort_job``, so an abort acts in the cycle after the one in which it is offered, called the abort cycle below. It drops every pass of that job that the engine holds in the abort cycle, whether it is loading, waiting for a context, decoding or draining, including a pass whose first beat is accepted in the abort cycle. A loading pass must still receive all its beats, and the engine takes and discards them. A dropped pass sends no output that has not started by the abort cycle, then its result with ``dropped`` = 1, ``crc_ok`` = 0 and ``iterations`` = 0, and then ``o_done``.

An output has started when its first transfer has taken place, before the abort cycle: the request for the data write, and the first beat for the write-back and extrinsic streams. A started output finishes, so a pass whose data write request was accepted sends all its data beats and reports ``data_written`` even when its result is dropped, ``harq_written`` reports a write-back that finished and ``extrinsic_sent`` an extrinsic stream that finished. A request or first beat that is presented but has not been taken is withdrawn, and its valid is low from the abort cycle on. A result that is valid in the abort cycle is not changed. Passes of other jobs are not affected.

A pass whose first beat carries ``drop`` = 1 is handled exactly like a pass aborted in the cycle its first beat is accepted, whatever ``i_abort_valid`` and ``i_abort_job`` do. Its beats are taken and discarded, it sends no data write, write-back or extrinsic values, and its result has ``dropped`` = 1, ``crc_ok`` = 0, ``iterations`` = 0 and ``harq_written`` = 0. Like any other pass it holds a bank until its ``o_done`` and goes through a decoding context and the drain queue, so its result can come before those of passes loaded ahead of it.

Reset
-----

The engine registers ``i_rst_n`` once, so it enters and leaves reset one cycle after ``i_rst_n`` falls and rises. Reset clears every control register, every bank and context state and all queues, and the engine then holds no pass. RAM contents and the code table are kept, and no RAM word is read before it is written again. In reset, ``o_load_ready`` and every output valid are low. A pass in the engine at reset is lost without a result, and a load beat is accepted in the first cycle after reset, the second cycle after ``i_rst_n`` rises.

Structure
---------

============================ ===================================================================
Module                       Function
============================ ===================================================================
``bnc_ldpc_engine``          load control, bank allocation, abort, queues between the parts
``bnc_ldpc_code_table``      header registers and the circulant list (2048 x 17 RAM)
``bnc_ldpc_banks``           four banks of a-posteriori values (40 x 1024, one read and one write port) and L_in (40 x 1024, one port)
``bnc_ldpc_core``            row pipeline, check-node state (32 x 2688), message signs (512 x 128), variable-to-check queue (64 x 1179)
``bnc_ldpc_issue``           contexts, circulant fetch, column scoreboard, row alternation, stop and finish
``bnc_ldpc_shifter``         cyclic rotation by any shift modulo any Z up to 128, two stages
``bnc_ldpc_drain``           data, write-back and extrinsic streams, result and done
``bnc_ldpc_packer``          packs Z-lane columns into beats
``bnc_ldpc_crc``             CRC-24 with a programmable polynomial, 16 bits per cycle
============================ ===================================================================

A circulant is read, rotated into check order, reduced against its row's old state and queued within 5 cycles of its read, and the row's new state is stored in the cycle after its last circulant is queued. The write side then reads each queued value back, adds the new message, rotates it back and writes the column, the first one 12 cycles after the row's last read. The next row of the same codeword can read that column 2 cycles after the write. Interleaving the two codewords hides this gap of about 14 cycles on the target code.

Timing
------

The unit testbench (``make unit-ldpc``) measures the following. In the rate runs every pass fails its CRC and publishes, so each one drains its data, its write-back and its extrinsic stream, and ``i_extrinsic_ready`` is high in a random half of the cycles, which is the remapper's intake while its walk reads every other cycle.

===================================================================== ===========================
Figure                                                                Value
===================================================================== ===========================
target code, two codewords interleaved, sustained                     1.017 cycles per circulant
target code, 16 passes of 8 iterations, including fill and drain      1.102 cycles per circulant
target code, extrinsic stream with ``i_extrinsic_ready`` at 50%       68 cycles at most
target code, data request to result (data, write-back, extrinsic)     475 cycles at most
target code alone, 1 iteration, last load beat to data request        173 cycles
target code alone, 4 iterations, last load beat to data request       633 cycles
target code alone, 8 iterations, last load beat to data request       1174 cycles
tall code alone, 10 iterations, last load beat to data request        4361 cycles
===================================================================== ===========================

A pass of 8 iterations takes an engine about 715 cycles, so a drain of 475 cycles never holds a bank long enough to stall decoding, and the sustained rate stays within the budget of 1.1 cycles per circulant. A codeword decoded alone runs at about 1.7 cycles per circulant, because consecutive rows of a dense code share most columns. Data beats leave at one every 8 cycles or so, paced by the CRC (20 beats of the target code in 165 cycles), and the 192 write-back beats of the target code take 215 cycles.
