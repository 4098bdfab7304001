Interface specification
=======================

Bancroft-IDD (module ``bnc_top``) takes four antenna sample streams, one frame at a time, and writes decoded data and HARQ soft bits to memory through an AXI4 master. Software programs it through an AXI4-Lite slave. It commits a frame configuration before each frame, pushes one job descriptor per user and frame, and collects one completion record per job. This document gives everything that is seen at the ports and registers. The bit-level signal, coding chain and memory layouts are fixed in the datapath specification.

Ports
-----

Every port is synchronous to ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - 384 MHz clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_ant_tvalid``
     - in
     - 4
     - antenna stream valid, one bit per antenna
   * - ``i_ant_tdata``
     - in
     - 4 x 32
     - sample, I in [15:0] and Q in [31:16], two's complement
   * - ``i_ant_tuser``
     - in
     - 4
     - frame start, with the first cyclic-prefix sample of the pilot
   * - ``o_ant_tready``
     - out
     - 4
     - stream ready (ignored by the source)
   * - ``i_s_axil_aw*``, ``w*``, ``b*``, ``ar*``, ``r*``
     - 
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data (``awprot`` and ``arprot`` are ignored)
   * - ``o_m_axi_aw*``, ``w*``, ``b*``, ``ar*``, ``r*``
     - 
     - 
     - AXI4 master, 40-bit address, 128-bit data, 4-bit ID
   * - ``o_irq_completion``
     - out
     - 1
     - completion interrupt, level
   * - ``o_irq_error``
     - out
     - 1
     - error interrupt, level
   * - ``o_irq_frame``
     - out
     - 1
     - frame interrupt, level

Clock and reset
---------------

There is one clock and one reset. ``i_rst_n`` is sampled on the rising edge of ``i_clk``, and every unit registers it once, so the logic enters and leaves reset one cycle after ``i_rst_n`` falls and rises. Reset clears every register of the register map to its reset value, empties the job queue and the completion ring, clears the armed configuration, the job table, the codeword table, every counter and every code table valid bit. RAM contents (symbol, channel, weight, soft and LLR stores, queue storage) are not cleared, and nothing reads them before it has been written again.

While ``i_rst_n`` is low, and in the cycle after it rises, no port accepts a transfer. From the first cycle in which ``i_rst_n`` is low, ``o_ant_tready`` is low, ``o_s_axil_awready``, ``o_s_axil_wready`` and ``o_s_axil_arready`` are low, ``o_s_axil_bvalid`` and ``o_s_axil_rvalid`` are low, the AXI4 master drives ``awvalid``, ``wvalid`` and ``arvalid`` low with ``bready`` and ``rready`` low, and the interrupt outputs are low. In the first cycle after ``i_rst_n`` rises the logic is still in reset, the outputs stay so, and a sample offered then is lost. A transfer offered from the second cycle after ``i_rst_n`` rises, the first cycle after reset, is accepted by the normal rules. The memory system behind the AXI4 master must be reset together with the block, because responses to transactions issued before the reset are not expected afterwards. A host read or write that is in progress when ``i_rst_n`` falls, or is taken in that cycle, gets no response, so the AXI4-Lite master must be reset together with the block or be idle.

Port timing
-----------

Every input and output other than ``i_clk`` is timed against the rising edge of ``i_clk`` at the slow corner for setup and the fast corner for hold. The register that drives an input or takes an output must meet the following.

==================================== =========================================
Port                                 Requirement
==================================== =========================================
``i_rst_n``                          arrives within 200 ps of the edge
Every other input                    arrives within 800 ps of the edge, changes no earlier than 20 ps after it
``o_ant_tready``                     settles within 2,400 ps of the edge, changes no earlier than 70 ps after it
Every other output                   settles within 400 ps of the edge, changes no earlier than 70 ps after it
Input drive, output load             as a ``BUFx2_ASAP7_75t_R``, 10 fF
==================================== =========================================

Antenna streams
---------------

Each antenna delivers 96 Msps, so at most one sample per antenna arrives every four cycles. The four streams are aligned to the sample. The source ignores ``o_ant_tready``, and a sample offered while it is low is lost. ``o_ant_tready`` is high while the block is out of reset, CTRL.ENABLE was 1 in the previous cycle and the antenna's time buffer has room. It therefore follows a change of CTRL.ENABLE one cycle later. A sample of a frame's pilot or data symbols (not of a cyclic prefix) that arrives while ``o_ant_tready`` is low is lost and counted as an input overflow, whether the time buffer is full or CTRL.ENABLE was cleared during the frame. The count of a symbol is reported when the symbol has passed the FFT, so losses in a symbol that a cut abandons are not counted.

TUSER[0] marks the first cyclic-prefix sample of a frame's pilot symbol. The pilot is followed by num_symbols data symbols, each of cp_len + N samples. A frame start takes the armed configuration. A frame start with nothing armed drops the frame, which is counted in FRAME_DROPS and reported in ERR_STATUS. A frame start that finds all 16 frame records in use is refused as given under Frames in flight. A frame start inside a frame ends the current frame early (the frame is cut) and then starts, drops or refuses the new one. A frame start is taken from TUSER whenever CTRL.ENABLE is 1, also while ``o_ant_tready`` is low because the time buffer is full, so the frame timing holds through an input overflow although the sample itself is lost. The samples of a dropped or refused frame are neither stored nor counted as overflow.

The FFT queues at most eight complete symbols. A stream that runs so far ahead of the FFT that a symbol completes while eight are queued also cuts its frame there. The queued symbols are processed, the rest of the frame is ignored, and its samples are neither stored nor counted as overflow. The time buffer holds 4096 samples per antenna.

Host port
---------

The AXI4-Lite slave handles one write and one read at a time, independently of each other. ``awready`` and ``wready`` are asserted together for one cycle, in the cycle after one in which both ``awvalid`` and ``wvalid`` are high and no earlier write is in progress, so the address and data of a write are always taken in the same cycle. The write takes effect in the next cycle and ``bvalid`` is asserted in the cycle after that. A write is in progress from its handshake until its response is taken, and no longer in the cycle in which that happens. ``arready`` is high while no read is in progress, and ``rvalid`` is asserted two cycles after the address is taken. A read is in progress until its R handshake, so ``arready`` rises from the cycle after that handshake at the earliest. A read returns the registers as they stand in the cycle after its address is taken. A read and a write that are in progress together may see each other in either order. Addresses are byte addresses and bits [1:0] are ignored. Byte strobes are ignored, so every write writes the whole word.

Every address listed in the register map responds OKAY. Any other address responds SLVERR, a write to it has no effect and a read returns zero. Writes to read-only registers and reads of write-only registers respond OKAY, the write is ignored and the read returns zero. Reserved bits read as zero and ignore writes, except in JOB_DESC0 to JOB_DESC12 and in the code table's header words 0 to 3, which keep every bit.

Register map
------------

The access types are RW (read and write), RO (read only), WO (write only, reads return zero), W1C (write 1 to clear) and WC (any write clears). IRQ_STATUS mixes RO and W1C bits as stated per field.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x424E4301
     - block identifier
   * - 0x0004
     - CTRL
     - RW
     - 0
     - [0] ENABLE, antenna inputs accepted
   * - 0x0008
     - STATUS
     - RO
     - 0
     - [0] ARMED, [1] STARTED (a frame has started or been refused since reset), [2] JOB_FULL (JOB_LEVEL is 16), [3] JOB_BUSY (a job is at the head of the queue, being bound, validated or handed on, also while it waits), [4] JOB_WAIT (the head job waits for its frame or for room in the job table, the codeword table or the frame records, or completes without admission (INVALID, LATE or a refused frame) while the previous such completion has not yet been formed, with JOB_BUSY also 1), [5] COMPL_FULL, [6] RECORDS_FULL (a frame start now would be refused, see Frames in flight)
   * - 0x000C
     - IRQ_STATUS
     - RO, W1C
     - 0
     - [0] COMPLETION (RO), [1] ERROR (W1C), [2] FRAME_START (W1C), [3] FRAME_END (W1C), set as given under Interrupts
   * - 0x0010
     - IRQ_ENABLE
     - RW
     - 0
     - [0] COMPLETION, [1] ERROR, [2] FRAME_START, [3] FRAME_END, one enable per IRQ_STATUS bit
   * - 0x0014
     - ERR_STATUS
     - W1C
     - 0
     - sticky error bits, see below
   * - 0x0018
     - CYCLE
     - RO
     - 0
     - free-running cycle counter, 32 bits, wraps
   * - 0x0020
     - FRAME_CFG0
     - RW
     - 0
     - [7:0] FRAME_ID, [9:8] FFT_SIZE (0 = 512, 1 = 1024, 2 = 2048), [25:16] CP_LEN
   * - 0x0024
     - FRAME_CFG1
     - RW
     - 0
     - [3:0] NUM_SYMBOLS, [18:8] NUM_SC, [26:24] NUM_LAYERS
   * - 0x0028
     - FRAME_CFG2
     - RW
     - 0
     - [10:0] ZC_LENGTH, [26:16] ZC_ROOT
   * - 0x002C
     - FRAME_CFG3
     - RW
     - 0
     - [9:0] TAP_WINDOW
   * - 0x0030
     - FRAME_COMMIT
     - WO
     - 
     - any write validates the pending configuration and arms it
   * - 0x0034
     - FRAME_ARMED
     - RO
     - 0
     - [7:0] FRAME_ID of the armed configuration (kept when VALID clears), [31] VALID
   * - 0x0038
     - FRAME_CURRENT
     - RO
     - 0
     - [7:0] FRAME_ID of the last frame started or refused, [31] VALID
   * - 0x0040
     - WATCHDOG
     - RW
     - 0x00040000
     - per-job cycle limit counted from admission, 0 disables
   * - 0x0044
     - LATENCY
     - RW
     - 0x00008400
     - deadline offset in cycles after the end of the frame's last data symbol
   * - 0x0048
     - CRC_POLY
     - RW
     - 0x00864CFB
     - [23:0] CRC-24 polynomial P
   * - 0x004C
     - JOB_ABORT
     - WO
     - 
     - [15:0] TAG of the job to abort
   * - 0x0050
     - COMPL_THRESH
     - RW
     - 1
     - [5:0] completion interrupt threshold
   * - 0x0054
     - NOISE_FLOOR
     - RW
     - 0x0004
     - [15:0] floor on the sigma^2 of every subcarrier, in Q3.21 LSBs after the Gram unit's normalization
   * - 0x0058
     - CODE_CTRL
     - WO
     - 
     - [2:0] ENTRY, [9:8] COMMAND (1 = mark valid, 2 = invalidate)
   * - 0x005C
     - CODE_STATUS
     - RO
     - 0
     - [7:0] VALID per entry, [15:8] IN_USE per entry, [19:16] RESULT of the last CODE_CTRL command
   * - 0x0060
     - FRAME_DROPS
     - RO
     - 0
     - frames dropped because nothing was armed, saturating
   * - 0x0064
     - OVERFLOWS
     - RO
     - 0
     - input overflow samples over all frames, saturating
   * - 0x0068
     - NOISE_FRAME
     - RO
     - 0
     - [7:0] FRAME_ID, [15:8] COUNT, [31] VALID, of the last noise variance reported (see Noise variance)
   * - 0x006C
     - NOISE_VAR
     - RO
     - 0
     - pooled noise variance of that frame, unsigned, 8 fraction bits
   * - 0x0074
     - FRAME_REFUSALS
     - RO
     - 0
     - frames refused because all 16 frame records were in use, saturating
   * - 0x0200 to 0x0230
     - JOB_DESC0 to JOB_DESC12
     - RW
     - 0
     - job descriptor words 0 to 12, all 32 bits kept as written
   * - 0x0234 to 0x023C
     - JOB_DESC13 to JOB_DESC15
     - RO
     - 0
     - reserved descriptor words, read as zero
   * - 0x0240
     - JOB_PUSH
     - WO
     - 
     - any write pushes JOB_DESC0 to JOB_DESC15 into the job queue
   * - 0x0244
     - JOB_LEVEL
     - RO
     - 0
     - [4:0] descriptors in the job queue, including the one at the head (0 to 16)
   * - 0x0300 to 0x031C
     - COMPL_ENTRY0 to COMPL_ENTRY7
     - RO
     - 0
     - words 0 to 7 of the completion at the head of the ring, zero when empty
   * - 0x0320
     - COMPL_POP
     - WO
     - 
     - any write removes the head completion
   * - 0x0324
     - COMPL_LEVEL
     - RO
     - 0
     - [5:0] completions in the ring (0 to 32)
   * - 0x0400 to 0x05FC
     - user table
     - 
     - 
     - 16 users of 0x20 bytes, see below
   * - 0x0600 to 0x063C
     - user slot drops
     - 
     - 
     - USER_SLOT_DROPS of the 16 users, see User table
   * - 0x4000 to 0x7FFC
     - code table
     - 
     - 
     - 8 entries of 0x800 bytes, see below

ERR_STATUS bits are set by the events below and stay set until software writes 1 to them. A bit that is set by an event in the same cycle as software clears it stays set. Any bit that goes from 0 to 1 sets IRQ_STATUS.ERROR.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Set when
   * - 0
     - COMMIT_INVALID
     - a FRAME_COMMIT found the pending configuration invalid (an invalid configuration never sets COMMIT_REFUSED)
   * - 1
     - COMMIT_REFUSED
     - a FRAME_COMMIT of a valid configuration was refused (see Frame configuration)
   * - 2
     - JOB_OVERFLOW
     - a JOB_PUSH found the job queue full
   * - 3
     - COMPL_UNDERFLOW
     - a COMPL_POP found the completion ring empty
   * - 4
     - ABORT_MISS
     - a JOB_ABORT tag matched no admitted job whose outcome was still open
   * - 5
     - CODE_WRITE_DROPPED
     - a code table write addressed an entry that is valid
   * - 6
     - CODE_REFUSED
     - a CODE_CTRL command failed (CODE_STATUS.RESULT gives the reason)
   * - 7
     - FRAME_DROP
     - a frame start found nothing armed
   * - 8
     - FRAME_CUT
     - a frame start arrived inside a frame
   * - 9
     - OVERFLOW
     - the pilot or a data symbol passed the FFT with at least one input overflow sample
   * - 10
     - CHANNEL_LOST
     - a frame was lost because the channel ring had no room
   * - 11
     - FRAME_REFUSED
     - a frame start found all 16 frame records in use (see Frames in flight)

User table
----------

User u (0 to 15) occupies 0x0400 + u x 0x20, and its slot-drop counter USER_SLOT_DROPS is at 0x0600 + u x 4, outside the user's 0x20 bytes because all eight words of them are taken. The window is the byte range from WINDOW_BASE up to but not including WINDOW_LIMIT, and an empty window (limit at or below base) admits nothing. The counter fields of USER_ERRORS0, USER_ERRORS1 and USER_SLOT_DROPS add up the completion field of the same name (AXI_ERRORS adds READ_ERROR_COUNT and WRITE_ERROR_COUNT) of every completion of the user as it enters the completion ring. They saturate at 0xFFFF, and any write to a counter's word clears the counters of that word.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - USER_CTRL
     - RW
     - 0
     - [0] ENABLE, [25:16] QUOTA in LLR memory pages
   * - +0x04
     - WINDOW_BASE_LO
     - RW
     - 0
     - window base bits [31:0]
   * - +0x08
     - WINDOW_BASE_HI
     - RW
     - 0
     - [7:0] ADDR_HI, window base bits [39:32]
   * - +0x0C
     - WINDOW_LIMIT_LO
     - RW
     - 0
     - window limit bits [31:0]
   * - +0x10
     - WINDOW_LIMIT_HI
     - RW
     - 0
     - [7:0] ADDR_HI, window limit bits [39:32]
   * - +0x14
     - DECODE_BUDGET
     - RW
     - 0xFFFFFF
     - [23:0] BUDGET, circulant operations per data symbol, 0xFFFFFF disables the check
   * - +0x18
     - USER_ERRORS0
     - WC
     - 0
     - [15:0] DECODE_FAIL, [31:16] DROP_COUNT
   * - +0x1C
     - USER_ERRORS1
     - WC
     - 0
     - [15:0] WINDOW_COUNT, [31:16] AXI_ERRORS (READ_ERROR_COUNT plus WRITE_ERROR_COUNT)
   * - 0x0600 + u x 4
     - USER_SLOT_DROPS
     - WC
     - 0
     - [15:0] SLOT_DROP_COUNT

User table registers may be written at any time, and each new value applies from the next check that reads it. Software should not change a window while a job of that user is admitted, because DMA requests of the job already checked are not checked again. A completion that reaches the ring in the same cycle as a write that clears its user's counters is counted after the clear.

Frame configuration
-------------------

FRAME_CFG0 to FRAME_CFG3 are the pending configuration. A write to FRAME_COMMIT validates the pending registers as they stand after every earlier write. If they are valid they become the armed configuration one cycle later and FRAME_ARMED.VALID reads 1. If they are invalid nothing is armed, any configuration already armed stays armed, and ERR_STATUS.COMMIT_INVALID is set. The pending registers are never changed by the hardware.

A configuration is valid when every rule below holds. The host does not test whether ZC_LENGTH is prime, and software must ensure it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Rule
   * - FFT_SIZE
     - 0, 1 or 2 (N = 512, 1024, 2048)
   * - CP_LEN
     - N/32 <= CP_LEN <= N/4
   * - NUM_SYMBOLS (D)
     - 1 to 13
   * - NUM_SC (K)
     - a multiple of 64, 64 <= K <= 1600 and K <= N - N/8 (so that DC, at K/2, lies on the 32-subcarrier allocation grid)
   * - NUM_LAYERS
     - 1 to 4
   * - ZC_LENGTH
     - 2 to 2047
   * - ZC_ROOT
     - 1 <= ZC_ROOT < ZC_LENGTH
   * - TAP_WINDOW
     - 1 to 7N/32 samples. TAP_WINDOW is the span of channel delays that the estimator's window passes for each layer, half of it after the start of the response (front-end specification, Windows and noise). The estimator caps the window of a block of P points at 7P/32 taps, the same span as 7N/32 samples, so a larger value could not be honoured.

The next frame start takes the armed configuration and clears FRAME_ARMED.VALID, whether the frame starts or is refused, and FRAME_CURRENT then shows its FRAME_ID. A commit while a configuration is armed replaces it. A commit is refused when the job table still holds a job bound to the same FRAME_ID, or such a job is being handed to it, because those jobs were validated against an earlier arming of that identifier. A refused commit leaves the armed configuration as it was and sets ERR_STATUS.COMMIT_REFUSED. The job table holds a job from its admission until its frame is released. Jobs admitted against a configuration that was replaced by one with another FRAME_ID complete with status INPUT_ERROR at the next frame start, because their frame never arrives.

When a commit is accepted in the same cycle as a frame start, the frame takes the configuration that was armed before the commit and the committed configuration stays armed for the following frame. The same holds for a frame start that is refused.

Frames in flight
----------------

The block keeps 16 frame records. A record is created by the first admission of a job for a frame, or by a frame start when no job of the frame was admitted. It stays in use until the frame is finished and the completion of every job of the frame has been formed. A frame is finished when its channel estimate was lost, when it was orphaned (its configuration was replaced before it started), when it was cut before its pilot was queued for the FFT, or when its estimate was stored and every data symbol it received has been swept by the detector. A completion is formed when it enters the one-entry output stage in front of the completion ring. While the ring is full that stage holds one formed completion, so one of the completions that wait is formed and the others are not. Records are released oldest first, at most one per cycle, so a frame whose jobs wait keeps every later frame's record in use.

A frame's weight-ring region is released earlier, in frame order, once the frame is finished and no pass of it can still read its weights. That is when no pass of it is in detection and no further pass of it can be granted, either because every job of it has ended or has every codeword final, or because its release is due (Pass scheduling). A frame whose completions wait, or whose decodes wait for write responses, therefore keeps its weight-ring region only until a later frame needs the room, which makes its release due.

Admission creates a record only while at most 14 records are in use. A job that needs a new record waits at the head of the queue (STATUS.JOB_WAIT) while 15 or 16 are in use, and also in the first cycle after one in which a frame start would have been refused. A frame is therefore decoded only when its jobs reach admission while at most 14 records are in use, and a frame whose job was admitted always finds its record at its frame start. A frame that starts while 15 records are in use takes the last record and runs without jobs: its samples are stored, estimated and swept, and its jobs complete as LATE under Frame binding.

When the DMA's write responses are held back, or software leaves the completion ring full, for about 16 frame periods, all 16 records can be in use at a frame start. That frame is refused, and STATUS.RECORDS_FULL reads 1 while a frame start would be refused. A refused frame:

* takes the armed configuration, clears FRAME_ARMED.VALID, sets FRAME_CURRENT to its FRAME_ID and STATUS.STARTED, and sets IRQ_STATUS.FRAME_START, as a frame start does;
* increments FRAME_REFUSALS and sets ERR_STATUS.FRAME_REFUSED;
* cuts the running frame first, if a frame is running, as any frame start inside a frame does;
* has none of its samples stored, transformed or counted, takes no data-symbol ring slot and no channel-ring or weight-ring entry, is not estimated, detected or decoded, and sets no FRAME_END;
* has no admitted job, because with 16 records in use no job is waiting for its frame start.

Every job pushed for the FRAME_ID of a refused frame completes once, without admission, with STATUS INPUT_ERROR and INPUT_ERROR 1. This holds for a job that was waiting at the head for a record, a job being validated or handed on when the frame start arrived, and a job pushed later, until the FRAME_ID is committed or started again (Frame binding). No other frame, job, user, completion, counter or memory changes because a frame was refused. The first frame start that finds a record free is accepted again.

The decision is made in the cycle in which the frame start is recognized (the first TUSER sample outside the 16-cycle join window), from the records in use at the start of the cycle before. A record released in cycle R is free for a frame start recognized in cycle R + 2 or later, and one released in the cycle of the frame start or the cycle before is not. STATUS.RECORDS_FULL shows the same flag. Frame starts are at least 16 cycles apart and a started frame takes its record within five cycles, so every earlier frame start is counted.

Noise variance
--------------

The channel estimator reports each frame whose pilot it receives once, in frame order, after the frame's estimate has been stored in the channel ring or has found no room there. A report of a stored estimate loads NOISE_FRAME and NOISE_VAR in one cycle. FRAME_ID takes the frame's identifier, COUNT is incremented modulo 256, VALID is set and NOISE_VAR takes the frame's pooled noise variance. A lost frame (ERR_STATUS.CHANNEL_LOST) leaves both registers as they were. To read a consistent pair, software reads NOISE_FRAME, NOISE_VAR and NOISE_FRAME again, and repeats when the two NOISE_FRAME values differ.

NOISE_VAR is the noise variance of the pilot spectrum per antenna and subcarrier, pooled over the frame's intervals, in squared LSBs of the ingress FFT output. It is the frame's pooled value of the front-end specification (Windows and noise), an unsigned 32-bit value with 8 fraction bits that saturates at 2^32 - 1 (2^24 LSB^2).

No unit of the block uses the pooled value. The Gram unit uses each interval's own noise variance, in the same format, for the subcarriers of that interval, and applies NOISE_FLOOR after normalizing each subcarrier by its own scale exponent, which follows the subcarrier's channel power (channel inversion specification, Normalization). A NOISE_FLOOR of F therefore stands for a noise variance that differs from one subcarrier to the next, and NOISE_VAR is never floored.

Job descriptors
---------------

Software writes the words of a descriptor to JOB_DESC0 to JOB_DESC12 and then writes JOB_PUSH, which copies them into the job queue. The queue holds 16 descriptors, counting the one at its head that is being bound or validated. The JOB_DESC registers keep their contents, so words that do not change need not be written again. A push into a full queue is dropped and sets ERR_STATUS.JOB_OVERFLOW. Addresses are byte addresses and must be 16-byte aligned. HARQ_IN_ADDR is neither used nor checked when NEW_DATA is 1.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Word
     - Bits
     - Field
   * - 0
     - [15:0]
     - TAG, returned in the completion
   * - 0
     - [19:16]
     - USER
   * - 0
     - [27:20]
     - FRAME_ID of the frame that carries the job
   * - 1
     - [1:0]
     - MODULATION (0 = QPSK, 1 = 16-QAM, 2 = 64-QAM, 3 = 256-QAM, Qm = 2, 4, 6, 8)
   * - 1
     - [4:2]
     - CODE, code table entry
   * - 1
     - [6:5]
     - RV, redundancy version
   * - 1
     - [7]
     - NEW_DATA (0 = retransmission, combine with the HARQ input buffer)
   * - 1
     - [11:8]
     - LAYER_MASK
   * - 1
     - [13:12]
     - LAST_RANGE, number of subcarrier ranges minus 1
   * - 1
     - [19:16]
     - PASS_WEIGHT
   * - 1
     - [23:20]
     - MAX_PASSES
   * - 2
     - [8:0]
     - NUM_CW (C)
   * - 2
     - [31:16]
     - E, rate-matched bits per codeword
   * - 3 to 6
     - [10:0]
     - FIRST, first subcarrier of range r in word 3 + r
   * - 3 to 6
     - [26:16]
     - LAST, last subcarrier of range r, inclusive
   * - 7
     - [31:0]
     - HARQ_IN_ADDR, HARQ input buffer address bits [31:0]
   * - 8
     - [7:0]
     - HARQ_IN_ADDR, bits [39:32]
   * - 9
     - [31:0]
     - HARQ_OUT_ADDR, HARQ output buffer address bits [31:0]
   * - 10
     - [7:0]
     - HARQ_OUT_ADDR, bits [39:32]
   * - 11
     - [31:0]
     - OUT_ADDR, decoded-data output buffer address bits [31:0]
   * - 12
     - [7:0]
     - OUT_ADDR, bits [39:32]
   * - 13 to 15
     - 
     - reserved, not stored, read as zero

Ranges above LAST_RANGE are ignored.

Frame binding
~~~~~~~~~~~~~

The job at the head of the queue is bound to a frame by its FRAME_ID. Frame identifiers are compared as 8-bit serial numbers, so F is newer than G when (F - G) mod 256 lies between 1 and 127. The head job is treated by the first rule that applies.

1. If a configuration is armed and its FRAME_ID equals the job's, the job is validated against that configuration and, if valid, admitted.
2. If no frame has started since reset, or the job's FRAME_ID is newer than the last frame started, the job waits at the head of the queue.
3. Otherwise its frame has already started or is older. The job completes at once with status INPUT_ERROR if its FRAME_ID is marked refused, and with status LATE otherwise.

A refused frame counts as started for these rules. The host keeps a refused mark for each of the 256 FRAME_ID values. The mark is set when a frame with that FRAME_ID is refused, and cleared by an accepted FRAME_COMMIT of that FRAME_ID (also one in the same cycle as the refusal), by a frame start that takes that FRAME_ID, and by reset.

Admission for a frame closes at its frame start. A job that has not been admitted when its frame starts, because its validation had not finished or it was waiting for room, is treated again by the rules above and completes with status LATE. A job being validated when the armed configuration is replaced is also treated again. A valid job waits at the head while the job table (32 jobs) or the codeword table (512 codeword indices, allocated per job as one block) lacks room. Jobs behind the head wait in order.

Validation
~~~~~~~~~~

A job is checked against the armed configuration (D, K and the number of layers), its user's table entry, its code table entry and every job already admitted. A job that fails a check completes at once with status INVALID and the reason below. When several reasons apply, the one listed first in the table is reported. Validation of one job takes at most 40 cycles from the cycle in which it is at the head of the queue and its frame is armed. It is then handed to the job table in the cycle after the one in which room for it is found.

In the table, Qm is the modulation's bits per symbol, L is popcount(LAYER_MASK), S is the sum over the active ranges of LAST - FIRST + 1, and for the job's code entry (mb rows, nb columns, lifting Z, nnz circulants, maximum iterations I) K_info = (nb - mb) Z and Ncb = nb Z.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Code
     - Reason
     - Condition
   * - 1
     - USER
     - the user's USER_CTRL.ENABLE is 0
   * - 2
     - CODE
     - the code table entry is not valid
   * - 3
     - LAYERS
     - LAYER_MASK is 0 or has a bit at or above NUM_LAYERS
   * - 4
     - RANGES
     - an active range has FIRST > LAST or LAST >= K, or range r > 0 has FIRST <= LAST of range r - 1
   * - 5
     - OVERLAP
     - an admitted job of the same FRAME_ID shares a layer and a subcarrier with this job
   * - 12
     - DUPLICATE
     - an admitted job of the same FRAME_ID has the same USER
   * - 13
     - COUNT
     - C is 0
   * - 7
     - LENGTH
     - E is 0, E is not a multiple of Qm, or E / Qm >= 2^14
   * - 14
     - E_RANGE
     - E > 66 Ncb when NEW_DATA is 1, or E > 61 Ncb when NEW_DATA is 0
   * - 6
     - CAPACITY
     - C x E differs from D x S x L x Qm
   * - 10
     - PASSES
     - MAX_PASSES is 0
   * - 8
     - WINDOW
     - a buffer is not 16-byte aligned or lies partly outside the user's window: the output buffer of C x ceil(K_info / 128) x 16 bytes, the HARQ output buffer of C x ceil(Ncb / 16) x 16 bytes, and the HARQ input buffer of the same size when NEW_DATA is 0
   * - 9
     - HARQ
     - NEW_DATA is 0 and the HARQ input and output buffers overlap
   * - 11
     - BUDGET
     - DECODE_BUDGET is not 0xFFFFFF and C x nnz x I > DECODE_BUDGET x D
   * - 15
     - GRID
     - an active range has FIRST or LAST + 1 not a multiple of 32 (the channel estimator works on intervals between allocation boundaries, which must be at least 32 subcarriers long)

E_RANGE keeps every decoder input sum exact in the accumulators of rate recovery (rate recovery specification, Decoder loading).

An admitted job counts for OVERLAP and DUPLICATE until its frame is released, whatever its outcome. The decoding budget bounds how much decoder time one user's job can claim. Software must choose the budgets so that, for every frame, the sum over its users of DECODE_BUDGET x D stays within the decoders' capacity for the frame, about 2 x 8448 x (D + 4) / 1.1 circulant operations at full load. The budget check is then what guarantees every other user's first passes.

Completion records
------------------

Every job pushed into the queue produces exactly one completion, in the ring of 32 entries. COMPL_ENTRY0 to COMPL_ENTRY7 read the head record and read zero when the ring is empty. A write to COMPL_POP removes the head, and a pop of an empty ring changes nothing and sets ERR_STATUS.COMPL_UNDERFLOW. When the ring is full, completions are held back inside the block and never dropped. The order of completions of different jobs is free. It need not be the order of the jobs or the order in which their outcomes were decided, because several completions that wait for the ring at once enter it by internal slot number, and software matches completions to jobs by TAG.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - [15:0]
     - TAG
   * - 0
     - [19:16]
     - USER
   * - 0
     - [23:20]
     - STATUS
   * - 0
     - [31:24]
     - FRAME_ID
   * - 1
     - [8:0]
     - NUM_CW, C from the descriptor
   * - 1
     - [24:16]
     - CRC_PASS, codewords whose CRC passed
   * - 2
     - [8:0]
     - DECODE_FAIL, C - CRC_PASS for an admitted job, 0 for INVALID and LATE
   * - 2
     - [31:16]
     - PASSES, decoder passes that produced a result not marked dropped, over all codewords and passes
   * - 3
     - [15:0]
     - OVERFLOW_COUNT, input overflow samples in the job's frame
   * - 3
     - [31:16]
     - DROP_COUNT, codewords whose first-pass LLRs were dropped for lack of quota (also when a retry decodes them later), plus extra passes whose LLRs were dropped
   * - 4
     - [7:0]
     - WINDOW_COUNT, DMA requests refused by the window check
   * - 4
     - [15:8]
     - READ_ERROR_COUNT, HARQ read requests with a response error
   * - 4
     - [23:16]
     - WRITE_ERROR_COUNT, write requests (decoded data and HARQ) with a response error
   * - 4
     - [27:24]
     - INVALID_REASON (0 unless STATUS is INVALID)
   * - 4
     - [28]
     - HARQ_VALID, the HARQ output buffer holds the decoder input of every codeword that failed its CRC; a codeword that got no decode counts as failed, so HARQ_VALID is 0 when any codeword of the job was never decoded
   * - 4
     - [29]
     - DATA_VALID, every codeword had a first pass or retry decoded and no decoded-data write had an error
   * - 4
     - [30]
     - INPUT_ERROR, the job's frame was cut, lost, never arrived, had an input overflow or was refused
   * - 5
     - [31:0]
     - FIRST_PASS_TIME, CYCLE when the job's decoded-data writes that have ended (with a response, or refused by the window check) first numbered C, and 0 if they never did. It is CYCLE two cycles after the B handshake of the write that makes the count C. A write refused by the window check ends two cycles after the DMA takes its last data beat from the decoder, and never before the writes of that decoder issued ahead of it. The DMA passes on one ending per cycle, so endings that meet can add a few cycles
   * - 6
     - [31:0]
     - DONE_TIME, CYCLE when the outcome was decided
   * - 7
     - [15:0]
     - EXTRA_PASSES, passes with a pass number of 1 or more that produced a result not marked dropped
   * - 7
     - [23:16]
     - SLOT_DROP_COUNT, passes and first-pass codewords dropped because a data slot that they read was rewritten (see Data-slot guard)

The counts saturate (8-bit counts at 255, 16-bit counts at 65535). Every count is reported whatever the status. For INVALID and LATE jobs every field other than TAG, USER, STATUS, FRAME_ID, NUM_CW, INVALID_REASON and DONE_TIME is zero, and a job of a refused frame has INPUT_ERROR 1 beside them. A job that ends early reports the counts of the work done before its completion was formed.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Code
     - STATUS
     - Meaning
   * - 0
     - OK
     - every codeword passed its CRC and nothing below applies
   * - 1
     - DECODE_FAIL
     - DECODE_FAIL is nonzero
   * - 2
     - INVALID
     - the descriptor failed validation
   * - 3
     - LATE
     - the job's frame had started or was older when the job was bound to it, or started before the job was admitted (Frame binding), and was not refused
   * - 4
     - INPUT_ERROR
     - INPUT_ERROR is 1
   * - 5
     - QUOTA
     - DROP_COUNT is nonzero
   * - 6
     - WINDOW
     - WINDOW_COUNT is nonzero
   * - 7
     - AXI_ERROR
     - READ_ERROR_COUNT or WRITE_ERROR_COUNT is nonzero
   * - 8
     - WATCHDOG
     - the job ended by watchdog (Job lifetime, abort and watchdog)
   * - 9
     - ABORT
     - software aborted the job

When several apply the status is the first of ABORT, WATCHDOG, INVALID, LATE, INPUT_ERROR, WINDOW, AXI_ERROR, QUOTA, DECODE_FAIL, OK.

Job lifetime, abort and watchdog
--------------------------------

An admitted job ends normally when every codeword is final, every write of the job has its response, every pass granted to it has finished detection and every extrinsic stream of it has been reported by the remapper. It ends by watchdog when WATCHDOG is nonzero and at least WATCHDOG cycles have passed since admission, and detection may lag the limit by up to 40 cycles. It ends by abort when software writes its TAG to JOB_ABORT, and by an input error when its frame never arrives, is cut or is lost. The first of these events decides the outcome, and when several meet in one cycle the order abort, watchdog, input error, normal applies. A job ended by watchdog or abort stops its decoding, writes no further decoded data and no further HARQ output, and its layers enter other users' interference cancellation as zero prior. Its completion is still pushed only after every write already issued for it has its response, every pass granted to it has finished detection and every extrinsic stream of it has been reported by the remapper.

The outcome of a job is decided in one cycle, its stop cycle S: the second cycle after the handshake of the JOB_ABORT write (the cycle in which the abort reaches the scheduler), the cycle in which the watchdog comparison finds the limit passed, or the cycle in which the frame's cut or lost channel estimate is reported. From cycle S + 1 every codeword of the job reads as aborted (SOFT_ABORTED), so other users' passes take its layers as zero prior. The remapper reports the end of each extrinsic stream to the scheduler (the publish report), and a report that asks for a flip sets the codeword's published version in the next cycle. The order of that report and the stop cycle decides whether a pass of the job is published.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Publish report in cycle P
     - Outcome
   * - P < S
     - the version flips, the codeword reads as published with the new version from P + 1 to S and as aborted from S + 1
   * - P = S
     - no flip, the version bit keeps its value and the codeword reads as aborted from S + 1
   * - P > S
     - no flip, as for P = S

In every order the report still ends the pass, and the codeword is final. An aborted job is therefore never published in or after its stop cycle, and no soft-store read that looks up the codeword's state after cycle S returns anything but zero prior for its layers.

A codeword is final when its CRC has passed, when it has had MAX_PASSES passes, when its job is closed for further passes (weight 0, the frame's release due, the job ended) and no pass of it is in flight, when an extra pass of it was dropped, or when its first pass or a pass of it met the data-slot guard. A job that ends normally completes when all its codewords are final. Once the release of a frame is due (Pass scheduling), no pass of the frame is granted, and a pass still in flight writes its data and HARQ output but publishes no soft symbols. An abort applies to every admitted job with the tag whose outcome is still open. An abort that finds none, including one that arrives after the outcome was decided, sets ERR_STATUS.ABORT_MISS. Jobs still in the job queue cannot be aborted.

Code table
----------

Entry e (0 to 7) occupies 0x4000 + e x 0x800. Header words 0 to 7 sit at offsets 0x000 to 0x01C and circulant words 0 to 255 at offsets 0x400 to 0x7FC. Other offsets in the entry are unmapped. Every accepted write to the code table is forwarded to the decoders and rate recovery. Reads return all 32 bits of header words 0 to 3 as last written and zero for every other word. Reset clears header words 0 to 3 to zero, and the decoders keep their copy of the table.

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Word
     - Bits
     - Field
   * - header 0
     - [4:0]
     - ROWS (mb)
   * - header 0
     - [13:8]
     - COLUMNS (nb)
   * - header 0
     - [23:16]
     - LIFT (Z)
   * - header 1
     - [8:0]
     - NNZ, circulant count
   * - header 1
     - [19:16]
     - MAX_ITER
   * - header 2
     - [12:0]
     - K0_RV0, K0 for RV 0
   * - header 2
     - [28:16]
     - K0_RV1
   * - header 3
     - [12:0]
     - K0_RV2
   * - header 3
     - [28:16]
     - K0_RV3
   * - header 4 to 7
     - 
     - reserved
   * - circulant n
     - [5:0]
     - COLUMN
   * - circulant n
     - [11:8]
     - ROW
   * - circulant n
     - [22:16]
     - SHIFT

Circulant words are written in order from word 0, in ascending row and, within a row, ascending column. A write to circulant word 0 starts a new list, and every later circulant write counts towards it. CODE_CTRL with COMMAND 1 marks the entry valid when its header and list pass the checks below, and CODE_STATUS.RESULT then reads 0. While an entry is valid, writes to any of its words are dropped and set ERR_STATUS.CODE_WRITE_DROPPED. COMMAND 2 invalidates the entry unless it is in use, that is, named by an admitted job that has not completed or by the job being validated at the head of the queue (CODE_STATUS.IN_USE). A refused command sets ERR_STATUS.CODE_REFUSED, leaves the entry as it was and records its reason.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - RESULT
     - Reason
   * - 0
     - command carried out
   * - 1
     - header out of range: ROWS not 1 to 16, COLUMNS not ROWS + 1 to 40, LIFT not 2 to 128, NNZ not 1 to 256, MAX_ITER 0, (COLUMNS - ROWS) x LIFT not above 24, or a K0 not below COLUMNS x LIFT
   * - 2
     - the number of circulant writes since the last write to word 0 differs from NNZ
   * - 3
     - circulant words not written in order (a write to any word but the next one, or row and column not ascending)
   * - 4
     - a circulant word has ROW >= ROWS, COLUMN >= COLUMNS or SHIFT >= LIFT
   * - 5
     - invalidate refused, the entry is in use
   * - 6
     - COMMAND not 1 or 2

When several reasons apply the lowest RESULT is recorded. The host does not check that every row of the base matrix holds at least two circulants. The decoders need it and software must ensure it, because the decoded data and CRC result of a pass with an entry that breaks it are not specified. A command never meets a code table write, because the host port takes one write at a time and a command completes before the next write takes effect.

Interrupts
----------

Each interrupt output is the OR of its IRQ_STATUS bits ANDed with IRQ_ENABLE, and follows them by one cycle. ``o_irq_completion`` uses bit 0, ``o_irq_error`` bit 1 and ``o_irq_frame`` bits 2 and 3. COMPLETION reads 1 while the completion ring holds at least max(COMPL_THRESH, 1) entries. ERROR is set when an ERR_STATUS bit goes from 0 to 1. FRAME_START is set when a frame start takes an armed configuration, whether the frame starts or is refused, and FRAME_END when a frame's last data symbol has passed the FFT into the data-symbol ring or the frame is cut. A bit that is set in the same cycle as a write clears it stays set.

Memory master
-------------

The AXI4 master carries three write streams and one read stream. Every burst is INCR with AxSIZE 4 (16 bytes), 1 to 16 beats, and never crosses a 4 KB boundary. AxCACHE is 0b0011 and AxPROT is 0. Every write beat has all 16 strobes set.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Stream
     - ID
     - Content
   * - engine 0 writes
     - 0
     - decoded data of decoder 0
   * - engine 1 writes
     - 1
     - decoded data of decoder 1
   * - HARQ writes
     - 2
     - HARQ output buffers
   * - HARQ reads
     - 0
     - HARQ input buffers

A request of a stream is split into bursts of 16 beats, with a shorter burst at a 4 KB boundary and at the end. Bursts of one stream are issued in request order, so with one ID per stream memory sees each stream's writes in order. The order between streams is free. W beats follow their AW in AW order and never precede it. At most 8 write bursts per stream and 8 read bursts are outstanding.

Before any burst of a request is issued, the whole request (its address and length in bytes) is checked against its user's window. A request outside the window is never issued. Its write data is taken from the stream and discarded, and it is counted in the job's WINDOW_COUNT. A HARQ read is held back while a HARQ write whose range overlaps it, accepted before the read, has not yet had every response. A write accepted within two cycles of the read may be ordered either way.

A BRESP of SLVERR or DECERR on any burst of a decoded-data write marks the job's DATA_VALID 0 and counts once per request in WRITE_ERROR_COUNT. On a HARQ write it marks HARQ_VALID 0 and counts likewise. An RRESP of SLVERR or DECERR on a HARQ read discards the whole prior for that codeword (the pass decodes without it), marks HARQ_VALID 0 and counts once per request in READ_ERROR_COUNT. A request refused by the window check has the same effect as one with an error, and is counted in WINDOW_COUNT instead. The other bursts of a request with an error are still issued.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - abort and normal completion of one job
     - the first event decides, the other is discarded, and in one cycle the abort wins
   * - job admission and its frame start
     - a job handed to the job table no later than the cycle in which the frame start takes the armed configuration belongs to that frame, and a later one completes as LATE
   * - abort after the outcome was decided
     - no effect on the job, ERR_STATUS.ABORT_MISS set
   * - abort, watchdog or lost frame and the publish report of the job's pass
     - a report before the stop cycle publishes, a report in the stop cycle or later does not (Job lifetime, abort and watchdog)
   * - job admission and a grant of a pass of the same user
     - the grant is judged with the new job's pages only from the fourth cycle after the admission, and the user has no quota room in the three cycles before that (Pass scheduling)
   * - data symbol received and a grant of a pass
     - no pass is granted in the four cycles after a data symbol is received, while the slot rule takes it in (Pass scheduling)
   * - HARQ read against an outstanding HARQ write-back to an overlapping range
     - the read waits until every response of the write has arrived, except for a write accepted within two cycles of the read (Memory master)
   * - two jobs naming one output or HARQ buffer
     - not checked across jobs, the order of their writes is free and software must avoid it
   * - register write during a frame commit
     - writes are taken one at a time, so a commit sees every earlier write and no later one
   * - commit and frame start in one cycle
     - the frame takes the old armed configuration, the new one stays armed
   * - commit while a configuration is armed
     - replaces it, unless the job table holds jobs bound to the same FRAME_ID (refused)
   * - early frame start
     - the current frame is cut, its jobs report INPUT_ERROR, the new frame starts with the armed configuration, is dropped if nothing is armed, or is refused if all 16 frame records are in use
   * - frame start with nothing armed
     - the frame is dropped and counted in FRAME_DROPS, ERR_STATUS.FRAME_DROP set
   * - frame start while all 16 frame records are in use
     - the frame is refused and counted in FRAME_REFUSALS, ERR_STATUS.FRAME_REFUSED set, its jobs complete with INPUT_ERROR (Frames in flight)
   * - frame start and the release of a frame record
     - a record released two or more cycles before the cycle of the frame start is free for it, one released in that cycle or the one before is not
   * - job admission and a refused frame start
     - a job admitted no later than the frame start holds the frame's record, so the frame is never refused, and no job is admitted for a refused frame afterwards (a job being validated or handed on returns to binding and completes with INPUT_ERROR)
   * - abort naming a job of a refused frame
     - the job was never admitted, so the abort matches no job of that frame and sets ERR_STATUS.ABORT_MISS unless another open job has the tag
   * - commit and a refused frame start in one cycle
     - the refused frame takes the old armed configuration, the new one stays armed
   * - job push into a full queue
     - push dropped, ERR_STATUS.JOB_OVERFLOW set
   * - completion pop from an empty ring
     - nothing removed, ERR_STATUS.COMPL_UNDERFLOW set
   * - code table write to a valid entry (which includes every entry in use)
     - write dropped and not forwarded, ERR_STATUS.CODE_WRITE_DROPPED set
   * - invalidate of an entry in use
     - refused, ERR_STATUS.CODE_REFUSED set, RESULT 5
   * - job validation against a job that completes at the same time
     - an admitted job counts for OVERLAP and DUPLICATE until its frame is released, so the order does not matter
   * - jobs and the job table, the codeword table or the frame records
     - the head job waits until the release of an older frame frees room
   * - ingress write to a data slot and a detection read of the symbol it replaces
     - the read is not issued and its pass or first-pass codewords are dropped (see Data-slot guard)

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Error
     - Detected by
     - Effect
   * - input overflow
     - ingress
     - sample dropped, counted in OVERFLOWS and in OVERFLOW_COUNT of every job of the frame, INPUT_ERROR, ERR_STATUS.OVERFLOW
   * - early frame start
     - ingress
     - frame cut, its missing symbols are not detected, its jobs report INPUT_ERROR, ERR_STATUS.FRAME_CUT
   * - symbol queue full (a stream far ahead of the FFT)
     - ingress
     - frame cut at that symbol, as for an early frame start
   * - frame start with nothing armed
     - ingress
     - frame dropped, FRAME_DROPS counted, ERR_STATUS.FRAME_DROP
   * - no channel-ring room
     - channel estimator
     - frame lost, its jobs complete with INPUT_ERROR, ERR_STATUS.CHANNEL_LOST
   * - frame start with all 16 frame records in use
     - ingress, from the scheduler's record count
     - frame refused, armed configuration taken, FRAME_REFUSALS counted, ERR_STATUS.FRAME_REFUSED, its jobs complete with INPUT_ERROR
   * - invalid configuration
     - host, at commit
     - nothing armed, ERR_STATUS.COMMIT_INVALID
   * - invalid descriptor
     - host, at the head of the queue
     - completion with status INVALID and its reason
   * - late job
     - host, at the head of the queue
     - completion with status LATE
   * - LLR quota exhausted
     - rate recovery
     - the codeword's LLRs are dropped and counted in DROP_COUNT, and the codeword is retried once the quota has room, or is final without a decode if its frame's release comes first
   * - rate-matched length above the exact combining range
     - host, at the head of the queue
     - completion with status INVALID and reason E_RANGE
   * - window violation
     - DMA, before issue
     - request not issued, WINDOW_COUNT, DATA_VALID or HARQ_VALID 0
   * - AXI write response error
     - DMA
     - WRITE_ERROR_COUNT, DATA_VALID or HARQ_VALID 0
   * - AXI read response error
     - DMA
     - READ_ERROR_COUNT, prior discarded, HARQ_VALID 0
   * - data slot rewritten under a detection read
     - detector
     - pass or first-pass codeword dropped before decoding, SLOT_DROP_COUNT (see Data-slot guard)
   * - decode failure
     - decoder, when the codeword is final
     - DECODE_FAIL, HARQ output written
   * - watchdog
     - scheduler
     - job ended with status WATCHDOG
   * - abort
     - scheduler
     - job ended with status ABORT

Except for OVERFLOW_COUNT, the counts in this table also add up per user (User table).

Pilot faults
~~~~~~~~~~~~

A pilot fault is not detected or reported: a user that sends a wrong Zadoff-Chu sequence, sends no pilot, or has a longer delay spread than the channel estimator supports (front-end specification, Accuracy). The estimator works on intervals between allocation boundaries, and each interval has its own channel estimate and its own noise variance sigma^2, which the Gram unit and back substitution use for the subcarriers of that interval alone. A pilot fault therefore changes only the estimates and sigma^2 of the intervals that the faulty user's subcarriers occupy, and the weights of every other subcarrier are bit-identical to those of the same frame without the fault when their pilot values are the same. At the antennas the faulty signal also changes the ingress FFT's rounding on every bin by up to 2 LSB, so other intervals' sigma^2 can move by a few hundredths of a dB, and the isolation invariant is stated on the other users' decoded data and completion fields. The users on other layers of those subcarriers share their pilot and are not isolated from the fault. Their codewords can fail, and they report it as a decode failure. This is a limit of the isolation invariant, which holds for users whose subcarriers share no interval with the faulty user.

The frame's pooled noise variance in NOISE_VAR includes the faulty intervals, so a pilot fault raises it for the whole frame although it does not raise the sigma^2 of the other intervals.

Pass scheduling
---------------

Every codeword gets one first pass. First-pass decodes are issued in earliest-deadline order, where the deadline of a job is the end of its frame's last data symbol plus LATENCY. The end of the last data symbol is taken as frame start + 4 (D + 1)(N + CP_LEN) cycles, whatever the samples' actual arrival, and LATENCY is read at the frame start. Among codewords with one deadline the order is free. A decode of a later pass is issued only while no first-pass decode waits.

A codeword whose first-pass LLRs were dropped for lack of quota is retried as a per-codeword pass with pass number 0. Retries come before extra passes and are chosen in earliest-deadline order among jobs whose user has quota room, the oldest codeword of the job first. A codeword whose frame's release becomes due before its retry, or whose user's quota is smaller than one codeword, is final without a decode. Its drop was counted in DROP_COUNT when its LLRs were dropped.

Further passes (interference-cancellation passes) are shared among users by deficit round robin. Each decision visits users in ascending cyclic order, starting after the user granted last, until one is granted. A visit of a user with an eligible codeword adds the user's weight to its deficit and grants one pass when the deficit reaches 16, deducting 16. A visit of a user without an eligible codeword sets its deficit to zero. A user's weight is the PASS_WEIGHT of its most recently admitted job, and a user with weight 0 is never granted. No decision is made while no eligible user has a nonzero weight, and none is made while a pass cannot be issued, so deficits do not grow then. Deficits and the position start at zero after reset.

A codeword is eligible when its previous pass has been published (the remapper flipped its version), no pass of it is in flight, its CRC has not passed, its passes are below MAX_PASSES, its job is running, its frame's release is not due and its job fits the slot rule below with the current catch-up charge. A user takes part in a decision only when it has an eligible codeword and quota room. Among a user's eligible codewords the oldest (first allocated) is taken. A per-codeword pass is granted only while fewer than two per-codeword passes (one per decoder) are granted and without a decode command.

Quota room is judged from pages the block can account for. A codeword of a job takes the n pages of the datapath specification (LLR memory). A user's pages count n for every first-pass codeword that has been reported and has no decode result yet, and for every per-codeword pass that has been granted and has neither a decode result nor a dropped report. The user has room when that count, plus n_max, plus 2 n_max while one of its frames is still being swept, is at most QUOTA, where n_max is the largest n of the user's jobs from their admission until their frame is released. A user whose QUOTA equals n is therefore granted a pass only while its count is zero and none of its frames is being swept.

Room is judged on settled state. A grant made in cycle c (the pass is first offered to the detector in cycle c + 1) uses the page count after the events of cycle c - 2 and an n_max that includes every job of the user admitted before cycle c. A job admitted in cycle a enters n_max in cycle a + 3, and the user has no quota room in cycles a + 1 to a + 3, so no pass of the user is granted in those cycles, and a choice of the round robin for the user that reaches its grant in one of them waits until cycle a + 4 and is judged there. A grant in the admission cycle itself is ordered before the admission.

The release of a frame becomes due when a later frame needs its weight region or one of its data slots, and when it has given up its weight region (Frames in flight). The weight ring is needed when the frames whose channel estimate was stored and whose region is still held take more than its 3200 entries together, and the oldest of them is then due. A data slot is needed when the next data symbol to arrive is at most one slot before the frame's first data slot, so that the frame is due at least one symbol period before the slot is written. A pass of a codeword with C columns (E / Qm) is granted only when its detection bound, 4 C + 3328 cycles, fits in the 2048-cycle minimum symbol periods before its frame's first slot is written again: ceil((4 C + 3328) / 2048) + 1 slots must remain. A codeword whose passes no longer fit is final after its pass in flight.

The fixed bound allows for one full-band symbol of sweep work waiting ahead of the pass. At each frame start the sweep first trails the weights and then sweeps the data symbols that arrived meanwhile back to back, with priority over passes, so for a while more sweep work waits than one symbol. That work is charged to every grant while it waits, and only then. The sweep backlog P is the sum, over started frames whose channel estimate has not been lost, of K times the number of the frame's data symbols that have been received (written to the data-symbol ring) and not yet swept. The catch-up charge is X = ceil((P - 1600) / 512) slots when P exceeds 1600, and 0 otherwise, which is twice the backlog's sweep time beyond one full-band symbol (2 x 2 (P - 1600) cycles) in 2048-cycle slots. A pass is granted only when ceil((4 C + 3328) / 2048) + 1 + X slots remain. A codeword whose passes do not fit only because of X is not made final. It takes no part in the round robin (and a retry is not chosen) until the backlog has shrunk enough. A grant in cycle c counts the symbols received and the sweep reports made before cycle c - 4. No pass is granted in the four cycles after a data symbol is received, and a choice whose grant falls in them waits and is judged in the fifth cycle, so every grant counts every symbol received before it, in its slots and in its charge. A sweep report lowers the charge only from the fifth cycle after it.

In steady state the sweep of a data symbol (2K cycles) ends before the next one arrives, so P stays at most 1600 and X is 0, and passes are granted with the fixed bound alone. While a frame's sweep catches up with, for example, three full-band symbols waiting (P = 4800), X is 7, and a codeword of 256-QAM with E = 3072 (C = 384) is granted only while 11 slots remain. A pass granted under this rule ends its detection before the first write to its frame's first slot (the bound is derived in the control section), so the detector's check of the slot's write mark never drops a pass in legal operation.

Data-slot guard
~~~~~~~~~~~~~~~

The admission bound above keeps every detection read of a frame ahead of the ingress writes that reuse its data slots, so the guard never acts in legal operation. The guard contains a case that the bound misses. The ring cannot wait, and a read and a write of one slot cannot share a cycle, so a late read is not issued and its pass is dropped instead.

Every data symbol that enters the ring has a 16-bit sequence number, counted from 0 after reset and incremented per data symbol. The ingress marks a slot as under write, with the number of the symbol that it writes there, before the symbol's first write and until its last, and a detection read of a slot is issued only when the slot is not under write and holds the symbol that the read expects (detection specification, Data-slot guard). Otherwise the read is not issued, and it and every later read of the same pass or symbol are counted as rewritten. Because the number has 16 bits, a read would have to be late by 65,520 symbol periods to meet an aliased number.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Reader
     - Outcome of a rewritten read
   * - extra pass (pass number 1 or more)
     - The pass walks to its end with no further ring read and is reported done as usual. It is not decoded, writes no HARQ output, no decoded data and no soft symbols, and the codeword is final with the outcome, HARQ output and published soft symbols of its previous pass. SLOT_DROP_COUNT counts the pass, and EXTRA_PASSES and PASSES do not.
   * - retry of a first pass (pass number 0)
     - As for an extra pass, and the codeword is final without a decode and is not retried again. DATA_VALID and HARQ_VALID of the job are 0.
   * - first-pass sweep
     - Every codeword that has a resource element in a rewritten read is dropped without a decode or a retry, and is final. SLOT_DROP_COUNT counts each such codeword once. DATA_VALID and HARQ_VALID of the job are 0.

The sweep can meet the guard only when it has fallen fifteen symbols behind the ingress, one short of an overflow of the detector's sixteen-entry symbol queue, so for the sweep the rule contains a fault and is never part of legal operation. A dropped codeword never reaches a decoder, and the job still produces exactly one completion. Its STATUS follows the other rules of the completion. A codeword whose LLRs were dropped for quota and that also met the guard is counted in SLOT_DROP_COUNT and not in DROP_COUNT.

