Rate recovery
=============

Rate recovery (``bnc_rate_recovery``) sits between the demapper and the two LDPC engines. It deinterleaves the demapped LLRs of every codeword into the LLR memory and tells the scheduler when a codeword is complete. For every decode command it builds the decoder input L_in of the datapath specification from the stored LLRs and the HARQ prior, and streams it to the chosen engine. It also turns the engines' HARQ write-back streams into DMA writes.

======================= ==================================================================
Module                  Function
======================= ==================================================================
``bnc_rr_gather``       lane intake, open codewords, quota decision, write-combining buffers
``bnc_rr_flush``        page assignment, word writes into the LLR memory, codeword reports
``bnc_rr_pages``        free-page list, page owner tags, quota counters, abort page release
``bnc_rr_llr_mem``      eight one-port banks of the LLR memory
``bnc_rr_loader``       decode commands, page walk, HARQ prior read
``bnc_rr_combine``      combine buffer, accumulation and column output
``bnc_rr_code_table``   copy of the code table headers
``bnc_rr_writeback``    HARQ write-back to the DMA
======================= ==================================================================

Ports
-----

=========================================== ====== ============================== =========================================================
Port                                        Dir    Type                           Use
=========================================== ====== ============================== =========================================================
``i_users``                                 in     ``user_cfg_t`` x 16            ``quota`` of every user, in pages
``i_jobs``                                  in     ``job_alloc_t`` x 32           ``valid``, ``stopped`` and ``user`` of every job slot
``i_code_write``                            in     ``code_write_t``               code table writes, headers 0, 2 and 3 are copied
``i_llr_*``, ``o_llr_ready``                in     ``llr_beat_t``                 demapped lanes
``o_cw_ready_valid``, ``o_cw_ready``        out    ``cw_ready_t``                 one report per codeword, no ready
``i_decode_*``, ``o_decode_ready``          in     ``decode_cmd_t``               decode commands from the scheduler
``o_load_*``, ``i_load_ready``              out    ``load_beat_t`` x 2            decoder input, one port per engine
``i_engine_done_*``                         in     ``engine_done_t`` x 2          not used
``i_writeback_*``, ``o_writeback_ready``    in     ``writeback_beat_t`` x 2       HARQ write-back streams of the engines
``o_harq_rd_req_*``, ``i_harq_rd_data_*``   out    ``dma_req_t``, ``dma_rdata_t`` HARQ prior reads
``o_harq_wr_req_*``, ``o_harq_wr_data_*``   out    ``dma_req_t``, ``dma_wdata_t`` HARQ write-back writes
``i_abort_valid``, ``i_abort_job``          in     ``job_t``                      job ended by abort, watchdog or input error
=========================================== ====== ============================== =========================================================

Every transfer except the codeword report and the abort uses valid and ready and takes place in a cycle where both are high. No input reaches an output in the same cycle.

LLR intake
----------

A lane of ``i_llr`` is one resource element of job ``job``. It is column t (``column``) of codeword ``cw``, which has C = ``columns`` columns, and carries Qm = ``bits`` LLRs, with ``last`` set on column C - 1. LLR j of column t is rate-matched bit f(j C + t), so it belongs to row j of the codeword at position t. Lane 0 of a beat precedes lane 1.

Lanes with ``extra`` = 0 come from the sweep. Those of one job arrive in codeword order, each codeword from column 0 to column C - 1, and a job has at most one sweep codeword open at a time. Lanes with ``extra`` = 1 belong to the per-codeword pass in detection, which is either an extra pass or the retry of a first pass whose LLRs were dropped. At most one such pass is open at a time, it also runs from column 0 to column C - 1, and its lanes can be interleaved with the sweep's lanes, including those of its own job. Every rule below applies to both kinds of codeword alike.

A lane is taken only when ``i_jobs[job].valid`` is set, ``stopped`` is clear and the job has not been aborted since its slot was last invalid. Other lanes are discarded without any effect.

The lane at column 0 opens the codeword, which has Qm rows of W = ceil(C / 16) words and needs the n pages of the datapath specification (LLR memory). Its user u is ``i_jobs[job].user``. The codeword is accepted when the pages already counted against u plus n do not exceed ``i_users[u].quota``, and n does not exceed the pages that are counted against no user. Its n pages then count against u until they are freed. Otherwise the codeword is dropped. Its LLRs are discarded and it takes no page. When both lanes of a beat open codewords, lane 0 is decided first and its pages count for lane 1.

The open codewords are kept in write-combining contexts, one per job slot for the sweep and one for the per-codeword pass, so a pass and a sweep codeword of the same job can be open together. Each context has a buffer of one 16-LLR word per row. A row's word is written to the LLR memory when it is full (t mod 16 = 15) or at the last column, so word w of row j holds positions 16 w to 16 w + 15 of the row. LLR k of a word sits in bits [6 k + 5 : 6 k]. Positions at or past C in the last word of a row hold no data.

``o_llr_ready`` is low only in these cases:

* in reset,
* while an abort is being entered (one cycle per abort),
* while the 8-entry queue between the write-combining buffers and the LLR memory is full, where a beat in the input stage counts as one more entry whether or not it makes a record.

The queue drains one entry per cycle when a free page is at hand and the words of the entry go to different banks, so it stays nearly empty in normal operation. The LLR memory never holds up the queue for a decoder load, because writes win every bank conflict, and an assertion checks that a bank is never read and written in one cycle.

Rewritten lanes
---------------

A lane with ``rewritten`` set carries no valid LLRs, because the detector issued no ring read for it (see the detector's data-slot guard). It is taken under the same conditions as any lane, and it marks its codeword rewritten.

* A codeword opened by a rewritten lane is dropped at once and takes no page, as for a quota drop.
* A rewritten lane in an accepted codeword is stored as received, so that the codeword's pages and links are complete at its last column.
* At its last column a rewritten codeword is reported with ``dropped`` = 1 and ``rewritten`` = 1. An accepted one also writes its codeword entry, and a discard command for it enters a queue of four inside the loader. The flush waits while that queue is full.

The loader serves discard commands ahead of decode commands. A discard walks the codeword's pages exactly as a load without a prior does and frees each one after its last word, but it clears nothing, sends no chunk to the combine buffer and no beat to an engine. A discard of a job that has been aborted is skipped, because the abort frees that job's pages. Rewritten reports and quota reports are told apart only by ``rewritten``, and a codeword dropped for quota that later receives a rewritten lane is reported with both.

Codeword reports
----------------

A codeword is reported on ``o_cw_ready`` once its last column has been taken and, for an accepted codeword, every one of its words and page links has been written. Reports follow the order of the last columns, so the codewords of one job are reported in index order. A dropped codeword is reported with ``dropped`` = 1. ``extra`` repeats the ``extra`` of the codeword's lanes. ``partial`` is set when a lane of the open codeword arrived with a column other than the next one or with another codeword index. Such a codeword is still stored and loaded as received, and an assertion flags the lane.

LLR memory
----------

The LLR memory holds 512 pages of 32 words of 16 six-bit LLRs. It is built from eight one-port banks of 2048 words (``bnc_ram_1p``, 96 bits, output register), and page p takes words 4 p to 4 p + 3 of every bank. The words of a codeword are numbered a = j W + w. Word a is placed in logical page floor(a / 32) of the codeword, at word 4 p + (a mod 32) / 8 of bank (a + r) mod 8, where p is the physical page. The rotation r is the row of word 8 floor(a / 8) when W is even and at least 8, and 0 otherwise. The Qm words that one group of 16 columns completes therefore fall into different banks, apart from some groups among the first eight of a row, and the loader's reads in increasing a visit the banks in turn.

Pages come from a free list, a FIFO of page numbers that starts with pages 0 to 511 in order. A codeword takes each page when its words first reach it, so the pages that a codeword holds at any time never exceed the n counted at its first column. Logical page q + 1 of a codeword is found from q through a link table. Every page carries an owner tag (its job), which is set when the page is taken and cleared when it is freed, and assertions check the tag on every write and read.

Decoder loading
---------------

Decode commands are queued (four entries) and served one at a time in order. For a command with code table entry ``cmd.code``, the loader takes nb, Z and k0 = k0[``cmd.rv``] from its copy of the table headers, Ncb = nb Z and Qm = ``cmd.bits``, and C and the first page from the codeword's report. The command's codeword must have been reported and not dropped.

The combine buffer holds one accumulator per circular-buffer position, 12 bits wide, and is cleared at the start of every command. When ``cmd.harq_combine`` is set, the prior is read first (see below), and its byte for position v, taken as a signed 8-bit value, becomes the accumulator of v. The loader then reads the codeword's words in increasing a, one word per cycle, and adds LLR j C + t (row j, position t < C) to the accumulator of v = (k0 + j C + t) mod Ncb. Every addition saturates to [-2047, 2047]. A position takes at most ceil(E / Ncb) LLRs of magnitude up to 31, on top of a prior of magnitude up to 128, so the accumulators hold the exact sums of the datapath specification for every codeword within the E_RANGE bound of the interface specification (Validation), which is every codeword of an admitted job.

The load then sends nb beats to engine ``cmd.engine``. Beat c carries column c, ``first`` on column 0, ``last`` on column nb - 1 and ``cmd`` on every beat. Lane l < Z carries the accumulator of position c Z + l saturated to [-127, 127], and lanes Z and above are zero. ``drop`` is clear on every beat of a normal load and set on every beat of a zero load (see Abort). Beats leave in order from an output register and wait there for ``i_load_ready`` of their engine, so a command for a busy engine holds back the commands behind it. The register is refilled in the cycle its beat is taken, so a load keeps one beat per cycle.

Pages are freed as the loader passes them. A page stops counting against its user two cycles after the read of its last word.

A per-codeword pass is reported, stored and loaded like a first pass. Its pages are charged at column 0 against the quota of the job's user, and its report writes the codeword's entry again, so the next command for the codeword loads the new LLRs. The pages of the earlier pass were freed when that pass was loaded. A command with ``cmd.harq_combine`` set combines the new LLRs with the prior at ``cmd.harq_in_addr`` exactly as for a first pass. The retry of a dropped first pass needs nothing else, because a dropped codeword takes no page and its sweep context closes at its last column.

HARQ prior
~~~~~~~~~~

When ``cmd.harq_combine`` is set, the loader requests ceil(Ncb / 16) beats from ``cmd.harq_in_addr`` with ``user`` = ``cmd.user`` and ``job`` = ``cmd.job``. Beat b carries positions 16 b to 16 b + 15 in bytes 0 to 15, as in the datapath specification. If any beat of the request arrives with ``error`` set, the whole prior is discarded and the pass uses the channel LLRs alone.

The request is not raised while a write-back stream whose byte range overlaps it is offered by an engine (``i_writeback_valid`` high) or held in the write-back path before the DMA has taken its request. The range of a buffer at address A is [A, A + 16 ceil(Ncb / 16)), and two ranges overlap when each starts below the other's end. From the moment the DMA takes a write request, the DMA holds back overlapping reads itself.

HARQ write-back
---------------

The write-back path serves one engine stream at a time. When it is idle and its output register is empty, it chooses an engine whose ``i_writeback_valid`` is high. When both are, it chooses the engine that it did not serve last, and engine 0 first after reset. In the next cycle it raises ``o_writeback_ready`` of that engine alone, and takes the first beat if the engine still offers it. A stream withdrawn by an engine abort in the meantime is passed over, and the choice is made again. After the first beat is taken, the path requests a write of ceil(Ncb / 16) beats, with Ncb of ``cmd.code``, at ``cmd.harq_out_addr`` with ``cmd.user`` and ``cmd.job``, two cycles after the take. No beat is sent before the request is taken, so a stream withdrawn by an engine abort never leaves a request without data. The beats then pass unchanged through a skid register to ``o_harq_wr_data``, one per cycle while the DMA takes them.

Abort
-----

``i_abort_valid`` with ``i_abort_job`` J marks J aborted, and lanes of J offered from the next cycle on are discarded until ``i_jobs[J].valid`` has been low for a cycle. The open sweep codeword of J, and the open per-codeword pass if it is one of J, are closed without a report. Their pages, the pages they had not yet taken and the pages of J's reported codewords are freed, one page per cycle. This release waits while the loader is reading a codeword of J, whose pages the load frees itself.

Every command that the scheduler issues produces its nb beats, because it must reach an engine. A command of J that the loader takes from its queue in the cycle of the abort or later is a zero load. The loader reads neither pages nor prior for it, every lane is zero and ``drop`` is set on every beat. A command for a codeword that was dropped, has not been reported or was reported for another job is loaded the same way, and an assertion flags it.

A command taken before the abort is loaded normally, and its ``drop`` is settled when its first beat is transferred. It is set when J was marked aborted before the cycle of the transfer, that is when the abort was offered two or more cycles earlier, and every later beat of the load repeats the first beat's ``drop``. ``drop`` of a first beat can therefore rise while the beat waits for ``i_load_ready``. Because an engine takes the abort one cycle after it is offered, a pass of J whose first beat was transferred up to one cycle after the abort is still held by the engine in its abort cycle and dropped there, and every later pass of J carries ``drop`` = 1. A pass of J whose first beat leaves after the abort is therefore never decoded.

Reset
-----

Rate recovery registers ``i_rst_n`` once, so it enters and leaves reset one cycle after ``i_rst_n`` falls and rises. Reset clears every control register, the open codewords, the queues, the owner tags, the quota counters, the abort marks and the code table copy, and restarts the free list with pages 0 to 511. RAM contents are kept and read only after they are written again. In reset ``o_llr_ready``, ``o_decode_ready``, ``o_writeback_ready``, ``o_harq_rd_data_ready`` and every output valid are low. The ready outputs, ``o_load_valid``, ``o_harq_wr_req_valid`` and ``o_harq_wr_data_valid`` each leave a register of their own with no gate after it. Each of these registers also takes ``i_rst_n`` into its next state, so the output is low in exactly the cycles of the unit reset. Every input is taken normally from the first cycle after reset, the second cycle after ``i_rst_n`` rises, and the code table must be written again before a command is loaded.

Errors
------

================================================== ===============================================================
Case                                               Outcome
================================================== ===============================================================
quota or free pages short at column 0              codeword dropped, reported with ``dropped`` = 1
lane out of column order in an open codeword       stored, reported with ``partial`` = 1, assertion
lane of an aborted, stopped or invalid job         discarded
rewritten lane                                     codeword reported with ``dropped`` and ``rewritten``, pages freed
command for a codeword not reported or dropped     zero load with ``drop`` set, assertion
command of an aborted job, taken at the abort      zero load with ``drop`` set, no page or prior read
load of an aborted job, first beat after abort     ``drop`` set on every beat
HARQ read with an error beat                       prior discarded, channel LLRs alone
================================================== ===============================================================

Storage
-------

Every array of the unit sits behind the RAM wrappers. The three large stores are listed below with the macros that the layout build (``BNC_ASAP7_MACROS``) gives them. The codeword table, the page links, the free list and the queues follow the wrappers' size rule.

============================== ======================= ================== ================================
Array                          Wrapper                 Words x bits       Macros in the layout build
============================== ======================= ================== ================================
LLR memory                     ``bnc_ram_1p``, 8       2048 x 96          3 ``fakeram7_2048x39`` each
combine buffer                 ``bnc_ram_1r1w``, 16    20 x 192           3 ``fakeregfile_64x64`` each
write-combining buffers        ``bnc_ram_1r1w``, 64    33 x 48            1 ``fakeregfile_64x64`` each
============================== ======================= ================== ================================

Word w of the combine buffer (positions 16 w to 16 w + 15) is held in bank w mod 16 at row floor(w / 16). The column output reads sixteen consecutive words in one cycle, one from every bank, and the accumulation reads two adjacent words and writes two per cycle, so every bank has one read and one write port. The accumulation writes a sum three cycles after it reads the word and takes the sums still in flight from its own registers, so it never depends on what a read of the row being written returns.

The write-combining buffers hold one column of 8 LLRs per context (33 words) and word position (16 arrays). Both lanes write a column and both can complete a group in one cycle, so every lane writes its own set of 16 arrays and every lane reads its own copy of both sets, which makes 64 arrays. A flag per context and position records which lane wrote last and selects between the two sets. A group is read in the cycle its last column is accepted, one cycle before its record is built, and the columns written in that cycle are taken from a register.

The banks of the combine buffer (3,840 bits) and the write-combining arrays (1,584 bits) lie below the wrappers' 4,096-bit rule, and their instances set ``ALWAYS_MACROS`` to place them in macros anyway. Held in flip-flops with their selects, they had taken about 345,000 and 219,000 cells in ``make synth``.

Timing
------

A load takes about Qm ceil(C / 16) + nb + 16 cycles from the loader taking the command to its last beat, when the engine is ready. A combined load adds the ceil(Ncb / 16) prior beats and the DMA read latency.

Results below are from the unit testbench (``make unit-rate_recovery``), with random backpressure on the load ports.

=================================================================== ======================
Figure                                                              Value
=================================================================== ======================
intake rate                                                         2 lanes per cycle
sweep stalls, 16 single-layer 256-QAM users and a per-codeword pass 0 cycles
load cycles per codeword, target code, E = 3072, no prior           234 to 271, mean 254
=================================================================== ======================

Verification
------------

The unit testbench (``dv/unit/rate_recovery``) plays a script from ``gen.py``, whose model implements the coding chain and the rules above independently of the RTL. It checks every report, every load beat, every HARQ read request and every write-back request and beat exactly, and it checks that the page pool is whole and no owner tag is left whenever the unit is idle.

============= ===========================================================================================
Phase         What it covers
============= ===========================================================================================
directed      every Qm and rv, E below, equal to and above Ncb, Ncb = 28, 91, 720, 2560 and 3072
random        eight jobs at a time interleaved lane by lane, lanes of an invalid and a stopped job
quota         two users exhaust their quota in mid-frame, one exactly at the limit, others unaffected,
              a retry dropped again while the user still holds a codeword, then every dropped first
              pass retried as a per-codeword pass beside a sweep of another job once pages are free
full_rate     two lanes per cycle from 16 users and one per-codeword pass while codewords load behind
              the sweep
abort         abort in mid-codeword with a per-codeword pass of the job open, late commands of the job
              load zero with ``drop`` set, the pass context and the job slot used again
abort_race    abort from 2 cycles before to 4 cycles after a command's take, and from 3 cycles before to
              2 cycles after its first beat's transfer, zero load and ``drop`` checked on every beat
harq          three combined loads, one read error, one read held back by a write-back, a per-codeword
              pass combined with the original prior while sweep codewords of its own job share its beats
writeback     six streams from both engines with backpressure and the arbitration order
rewritten     a sweep codeword rewritten from its first lane, one rewritten in mid-codeword and a per-codeword
              pass rewritten in mid-pass, beside two codewords that load as usual, then the idle check
reset         reset in the middle of a sweep with a load running, a beat in the first cycle after it
============= ===========================================================================================
