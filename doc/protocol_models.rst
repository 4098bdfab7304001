Soft-symbol protocol models
===========================

The soft-symbol version protocol is checked by two Murphi models in
``model/murphi``. ``lifetime.m`` follows codewords from admission to index
reuse as messages between the host, the scheduler, the detector, the decoder,
the remapper and the free list. ``read_pipeline.m`` follows the detector's
soft-symbol reads against the remapper's writes and version flip, one clock
cycle per rule firing. ``make model`` runs ``model/murphi/run.sh``, which
checks both models and then runs each deliberate fault listed below on a copy
of the model. The script fails if a model reports an error, if a fault edit
does not apply, or if a fault is not caught with its expected message.

Each model is built and run as follows::

   rumur model.m -o model.c && cc -O2 -mcx16 -o model model.c -lpthread && ./model

Build outputs go to ``build/murphi``. Each fault copy is written there as
``fault_*.m`` beside its log, which holds the full counterexample trace.


Codeword lifetime model
-----------------------

The model has one data-symbol ring slot and a frame table of two entries, so
one frame can be released while the next one takes its slot. Each frame has
two jobs of one codeword each. The codeword table has two indices, exactly one
frame's worth, so every frame after the first runs on indices that the previous
frame has freed. Each codeword owns two soft-store entries (two layers of one
subcarrier group) with two versions each. An extra pass of one codeword reads
the other codeword's entries for cancellation.

.. list-table:: Lifetime model size
   :header-rows: 1

   * - Parameter
     - Value
   * - Ring slots
     - 1
   * - Frame table entries
     - 2
   * - Jobs per frame
     - 2
   * - Codewords per job
     - 1
   * - Codeword indices
     - 2 (a scalarset, so symmetric states are merged)
   * - Soft-store entries per codeword
     - 2
   * - Versions per entry
     - 2
   * - Passes per codeword
     - 2 (the sweep's first pass and one extra pass)

.. list-table:: Units and messages
   :header-rows: 1

   * - Unit
     - Behaviour
   * - Host
     - Opens frames, admits jobs in frame order, posts aborts into a one-entry
       abort slot.
   * - Ingress
     - Places the next frame's data in the slot once the old frame is due for
       release and drained.
   * - Scheduler
     - Holds the codeword table (state, version bit, passes, in flight, final)
       and the job table. Grants extra passes to the detector, makes release
       due when the next frame wants the slot, and handles pass-done and abort
       messages.
   * - Detector
     - Runs the sweep (owner map and first passes) and one extra-pass
       detection at a time. A detection read takes two steps, first the owner
       map and the owner's state and version bit, then the soft store.
   * - Decoder
     - Holds passes per index and finishes them in any order with either CRC
       result. It writes the decoded data and hands the pass to the remapper,
       or drops the pass of an aborted job.
   * - Remapper
     - Takes one pass at a time, writes its two entries into the unpublished
       version and flips, then sends pass done.
   * - Free list
     - Returns indices and retires frame table entries.

Every message is checked against the state of its receiver, and a message that
the state does not expect is an error (a pass done for a codeword with no pass
in flight, a grant for a codeword that is not in flight, a decode result or
remap for a retired job, a second message for one index).

The model checks the following properties.

Ownership
   Every soft-store write, flip, owner lookup and pass message reaches an index
   that is still allocated to the writer's frame and job, in a slot that still
   holds that frame.

Data
   A read returns, on both layers, the pass that was published when it looked
   up the owner, or zero prior when the owner was in state none or aborted. A
   read that finds a partly written version is reported on its own.

Order
   Decoded data is written before the job's completion, every job completes
   exactly once, and no codeword is final while a pass of it is in flight
   (an invariant).

Deadlock and progress
   Stuttering deadlock detection is on, and the liveness property "every frame
   drains" requires that from every reachable state a state with no open frame
   can be reached.

Ten cover properties make the run fail if a scenario is never reached: release
with a pass in flight, a remap of a released frame, the next frame in the slot
while a pass of the old one is in flight, an owner map naming an index that the
next frame has reused, a read spanning a flip, a read while its owner is being
remapped, a read of an aborted owner, an abort with a pass in flight, an abort
behind the completion, and a published extra pass.

The model leaves out the following.

* Cycle timing. A read is two atomic steps and a soft-store write is one. The
  read pipeline model covers the timing.
* A third pass. Because the detector serves one extra pass at a time, a later
  pass of a codeword cannot reach its remap while another pass is reading that
  codeword, so a third pass adds no new collision to this model. At three passes the model has 3,362,290 states and 11,729,488 rules fired,
  took 120 s with two threads and found no error (run by hand, not part of
  ``run.sh``).
* Jobs with several codewords, so freeing indices at codeword final and at job
  completion are the same fault here.
* More than one ring slot, the channel and weight rings, HARQ buffers and the
  watchdog, which ends a job as an abort does.
* Earliest-deadline order, deficit round robin, engine room and quota. Any
  eligible codeword can be granted at any time, which includes every order
  that those rules allow.
* Resource elements with no owner. The read pipeline model has them.
* The sweep always comes before the frame's release. The next frame's data
  waits until the old frame's detection reads have drained, which stands for
  the scheduler's guarantee that it admits no pass whose detection cannot
  finish before the slot is reused.
* A frame tag is not reused while an abort naming it is still in the abort
  slot, so the model does not check the width of the job tag in an abort.
* The size of the codeword table. Admission waits while the free list is
  short, and the sweep waits for admission.


Read pipeline model
-------------------

The model holds one subcarrier of one ring slot. A codeword owns layers 0 up
of that subcarrier, either all four or three with the top layer unowned (both
are start states). The tables are the owner map, the codeword's state and
version bit, and the soft store with two versions per layer. Every rule firing
is one clock cycle with three free inputs: the detector issues a read, the
remapper starts the codeword's next pass, and the host aborts the codeword.
Passes follow each other indefinitely, and each soft-store word carries its
pass number modulo 3 so that a read of the wrong pass is seen.

.. list-table:: Read pipeline constants
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``OWNER_MAP_LATENCY``
     - 1
     - Owner map RAM read
   * - ``STATE_LATENCY``
     - 1
     - Owner state and version bit lookup, registered
   * - ``SOFT_STORE_LATENCY``
     - 4
     - Soft-store request register, RAM read, group register and output
       register (the soft symbols feed the cancellation multipliers)
   * - ``READ_DEPTH``
     - 6
     - Cycles from a read's owner-map cycle to soft symbols at the detector
   * - ``READ_INTERVAL``
     - 2
     - Cycles between reads (one subcarrier every two cycles)
   * - ``FLIP_DELAY``
     - 2
     - Cycles from the last accepted write to the flip
   * - ``WRITE_GAP``
     - 5
     - Least number of cycles from a flip to the next accepted write of the
       codeword, as the remapper asserts it
   * - ``LAYER_COUNT``
     - 4
     - Layers per subcarrier
   * - ``QUEUE_DEPTH``
     - 2
     - Entries of the soft store's write queue

A read addresses the owner map in its first cycle, samples the owner's state
and version bit in cycle ``OWNER_MAP_LATENCY``, and addresses the soft store
``STATE_LATENCY`` cycles later. A flip in cycle f updates the register at the
end of f, so lookups see it from cycle f + 1. The soft store delays reads and
writes alike by its request register, so the model takes both at the store's
ports.

The soft store is one-port, and the detector's read takes every layer bank in
its cycle. The model has the store's two-entry write queue and its bypass as
the RTL has them. A remapper write is accepted when the queue held fewer than
two entries at the start of the cycle, because ``o_wr_ready`` comes from the
queue's registers, so a full queue holds the write even in a cycle in which
its head leaves. The head goes to its bank in every cycle without a read. A
read returns, on each layer, the newer queued write to the word it reads, and
the bank's word when none is queued. A write accepted in cycle t is therefore
returned by every read addressed in cycle t + 1 or later. The flip is timed
from the last accepted write, not from its bank write.

The data check is the one of the lifetime model, split into three messages: a
half-written version, a mix of two passes, and a version other than the one
published at the lookup. Eight cover properties make the run fail if a
scenario is never reached, among them a read that looked up the old version as
the flip landed, a next pass writing while a read of the codeword is in
flight, a write taken into the queue in a read cycle, a write held by a full
queue, a first publish between a lookup and its soft-store read, and a third
published pass.

At the product's ``FLIP_DELAY`` of 2 cycles no read of a published version
finds its word in the queue, so the bypass is margin there. Because reads are
at least two cycles apart, a write accepted in cycle t goes to its bank by
cycle t + 3, while the first read that can find the flip addresses the soft
store in cycle t + 4. A copy of the model without the bypass passes. With
``FLIP_DELAY`` = 0 the bypass is used, the model passes, and the copy without
the bypass fails (``fault_no_bypass_on_last_write`` below). Two queued writes
to one word are never reached, because a pass writes each layer of the
subcarrier once and consecutive passes of a codeword write opposite versions.
A copy whose bypass returns the older of two entries therefore passes, and
that choice is covered only by the ``soft_protocol`` unit test.

The model leaves out index reuse and release, which the lifetime model covers,
the sweep's owner-map writes (the owner map is fixed, since the sweep writes
another slot), and a second codeword on the same subcarrier. Each owner's
lookup is independent, so a second codeword only repeats the first. It also
leaves out the other subcarriers and slots, whose writes share the queue, and
reset, which drops the queued writes. Writes to other words would only
take room in the queue, as the writes of the other layers do here.


Results
-------

The runs below were made on an 8-core host that other jobs were loading at the
same time, with rumur's default thread count. Rumur's liveness proof runs after
the search and took about half of the lifetime time. Compiling each generated
C file takes 17 s to 22 s. ``run.sh`` as a whole took 201 s, and 162 s in the
latest run, at a load average of 13 to 27.

.. list-table:: Measured runs
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
   * - ``lifetime.m``
     - 1,423,106
     - 4,927,360
     - 55 s to 75 s in nine runs, 51 s in one run with two threads
   * - ``read_pipeline.m``
     - 8,302
     - 19,060
     - under 1 s
   * - ``read_pipeline.m`` with ``WRITE_GAP`` = ``STATE_LATENCY``
     - 8,162
     - 19,766
     - under 1 s
   * - ``read_pipeline.m`` with ``FLIP_DELAY`` = 0
     - 7,376
     - 16,616
     - under 1 s

Both models pass. They report no ownership, data or order violation and no
deadlock, every frame can drain, and every cover property is reached. Every
error message and invariant in the two models is reached by at least one of the
faults below (checked once with ``--max-errors``).

The models found the following.

* Admitting a later frame's job while a job of an earlier frame still waits for
  an index deadlocks the free list when indices are short. Admission must take
  frames in order.
* A pass that has been granted but not yet started by the detector must also
  hold the slot. Counting only detection reads in progress lets the detector
  read a slot that the next frame has taken.
* Release can arrive in the middle of a remap. The remapper must test release
  before every soft-store write and before the flip, and must drop the flip
  once any write was dropped, or a detection still in progress reads a version
  that was never completed.
* An abort that arrives behind the job's completion must be discarded, or the
  job completes twice.
* The exposure of a read is the ``STATE_LATENCY`` cycles between its state
  lookup and its soft-store access. The next write to the older version must
  come at least that many cycles after the flip (1 cycle here). ``WRITE_GAP``
  = 0 fails, and the asserted 5 cycles are sufficient. With
  ``STATE_LATENCY`` = 2 or 3 the bound moves to 2 or 3 cycles, and owner-map
  latencies of 1 or 2 and soft-store latencies of 1 to 3 do not change it
  (checked by hand with edited copies). ``make model`` runs the soft-store
  latency of 4 with the same result.
* A flip on the same clock edge as the last accepted write is already safe,
  because the queue's bypass returns a write that has not reached its bank, so
  the two-cycle delay is margin. The delay must be counted
  from the last accepted write. Counted from the first, a read sees a
  half-written version even with the two-cycle delay.
* The version bit needs no reset when an index is allocated, because state none
  gates every read until the first flip. The model tries both values.


Rules for the specification
---------------------------

The following rules were decided while writing the models. The models check
each of them, except rule 16.

1. A codeword becomes final only when no pass of it is in flight. Release and
   abort mark it, and it becomes final when its pass in flight reports done or
   is dropped.
2. An abort sets the codeword state to aborted at once, so other passes read
   zero prior from their next lookup. The job's error completion follows the
   drop of its pass in flight.
3. The decoder drops the pass of an aborted job when its decode ends. It writes
   no data and starts no remap.
4. An abort that reaches the scheduler after the job's completion is discarded.
5. Release and abort are sticky. The remapper tests both before every
   soft-store write and before the flip, and after either it drops the
   remaining writes and the flip. Decoded data is still written after release.
6. A ring slot passes to the next frame only after every granted pass of the
   old frame has finished detection, including a grant that the detector has
   not started.
7. Codeword indices return to the free list only when every job of their frame
   has completed.
8. Admission takes frames in order. No job of a later frame receives an index
   while a job of an earlier frame waits for one.
9. Allocation sets the codeword state to none and the pass count to zero. The
   version bit keeps its old value.
10. The first flip writes state published and the version bit in one register
    update.
11. Consistency is per read. A read returns, on every layer of an owner, the
    pass that was published when it looked up the owner's state, or zero prior
    for an owner in state none or aborted or for no owner. A pass whose
    detection spans an interferer's flip cancels its earlier subcarriers with
    the older pass and later ones with the newer pass.
12. A detector soft-store read has priority over a queued write to the same
    bank. The write waits in the store's two-entry queue, and a read returns a
    queued write to the word it reads.
13. The flip is timed from the last accepted write of the pass and comes
    ``FLIP_DELAY`` = 2 cycles after it.
14. The next accepted write to a codeword's older version comes at least
    ``STATE_LATENCY`` cycles after its flip. An assertion checks the stricter
    bound of 5 cycles.
15. When an abort and a flip fall in the same cycle, the abort wins and the flip
    is dropped. An abort also cancels a pending flip.
16. The codeword table holds enough indices that a frame's sweep never waits
    for admission.


Counterexamples as directed tests
---------------------------------

Each fault below is a copy of a model with one rule weakened, and each trace is
the shortest one (``run.sh`` runs faults on one thread). A directed RTL test
must reproduce the stimulus order and check the expected outcome. In the
lifetime cases F0 and F1 are consecutive frames, J0 and J1 are the jobs of F0,
and A and B are their codewords.

.. list-table:: Lifetime faults
   :header-rows: 1
   :widths: 18 38 24 20

   * - Fault
     - Stimulus order
     - Expected
     - Seen with the fault
   * - Codeword made final at release (``fault_final_at_release``)
     - F0 arrives and is swept, so both first passes decode. F1 opens and F0's
       release becomes due. A's decode ends.
     - A stays in flight. Its data is written, its remap writes nothing and
       does not flip, and J0 completes after the data write.
     - J0 and J1 complete at release, and A's data is written after J0's
       completion.
   * - Abort makes a codeword final in flight (``fault_abort_final_in_flight``)
     - The abort of J0 is posted before F0 arrives. F0 arrives and is swept.
       The abort reaches the scheduler while A's first pass decodes.
     - A is aborted at once, the decoder drops the pass, and J0's error
       completion follows the drop.
     - A is final with its pass still in the decoder.
   * - Index freed at codeword final (``fault_free_at_final``)
     - F0 is swept. A's first pass fails CRC and is published, and A's extra
       pass starts detection. B's first pass passes CRC and is published. A's
       detection reads B's entries.
     - B's index stays allocated until J0 and J1 have completed, and A's read
       returns B's first pass.
     - B's index is on the free list when A's read looks up the owner map.
   * - Remap after release (``fault_remap_after_release``)
     - F0 is swept. F1 opens and F0's release becomes due while both first
       passes decode. F1's data takes the slot. A's decode ends and its remap
       starts.
     - A's data is written with no soft-store write and no flip, and J0
       completes with A unpublished.
     - A's first soft-store write lands in the slot that holds F1.
   * - Flip after release (``fault_flip_after_release``)
     - F0 is swept. A's first pass is published and A's extra pass is granted.
       F1 opens and F0's release becomes due. The detector starts A's pass. B's
       first pass, decoded before the release, is remapped after it. A's
       detection reads B.
     - B's writes and flip are dropped, B stays in state none, and A reads zero
       prior for B.
     - B is published on a version that was never written, and A reads it.
   * - Slot reused before a granted pass starts
       (``fault_slot_reuse_before_grant``)
     - F0 is swept. A's first pass is published and its extra pass is granted
       but not yet started. F0's release becomes due and F1's data arrives.
     - The slot waits for A's detection, which in the RTL means the scheduler
       grants no pass whose detection cannot finish before the slot's reuse.
     - A's detection reads the owner map of the slot that now holds F1.
   * - Admission out of frame order (``fault_admit_out_of_order``)
     - F0 and F1 are open. J0 of F0 takes one index, then J0 of F1 takes the
       other before J1 of F0 is admitted. F0's data arrives.
     - F1's admission waits until every job of F0 has its index.
     - Deadlock. F0 cannot be swept and no index is ever freed. With deadlock
       detection off (``fault_admit_out_of_order_progress``) the liveness
       property fails.
   * - Flip one write early (``fault_flip_one_write_early``)
     - F0 is swept. A's first pass is remapped and published, and A's extra
       pass starts detection. B's first pass is remapped. A's detection reads
       B.
     - B flips after its last write, and A reads B's first pass on both layers.
     - B flips after its first write and the second write is lost. A reads one
       layer of B's pass and one layer never written.
   * - Abort after completion taken (``fault_abort_after_completion``)
     - The abort of J0 is posted before F0 arrives. F0 is swept, A passes CRC
       on its first pass and is published, and J0 completes. The abort reaches
       the scheduler.
     - The abort is discarded and J0 has exactly one completion.
     - J0 completes a second time.

In the read pipeline cases, cycles are numbered from the first cycle of the
trace and R is a detector read. "Owner map", "lookup" and "soft store" name
the cycle in which R is in that stage.

.. list-table:: Read pipeline faults
   :header-rows: 1
   :widths: 18 38 24 20

   * - Fault
     - Stimulus order
     - Expected
     - Seen with the fault
   * - Write gap one cycle short, ``WRITE_GAP`` = 0 (``fault_gap_short``)
     - Three layers owned. Pass 1 writes layers 0 to 2 of version 1 in cycles 1
       to 3 and flips at the end of cycle 5. Pass 2 writes version 0 in cycles 5
       to 7. R has its owner map in cycle 8 and its lookup in cycle 9, where it
       finds version 1 (pass 1). At the end of cycle 9 pass 2 flips and pass 3
       writes layer 0 of version 1 into the queue. R reads the soft store in
       cycle 10.
     - With the next write at least ``STATE_LATENCY`` cycles after the flip, R
       returns pass 1 on every layer. In the RTL the gap assertion must fire
       when a unit testbench forces the write earlier than 5 cycles.
     - R returns pass 3 on layer 0, from the queue, and pass 1 on layers 1 and
       2.
   * - Version select inverted (``fault_read_unpublished``)
     - Three layers owned. Pass 1 writes layers 0 to 2 of version 1 in cycles 1
       to 3 and flips at the end of cycle 5. R has its owner map in cycle 5,
       its lookup in cycle 6 and its soft-store read in cycle 7.
     - R returns pass 1.
     - R reads version 0, which was never written.
   * - Flip timed from the first write (``fault_flip_from_first_write``)
     - Four layers owned. R1 has its owner map in cycle 2, its lookup in cycle
       3 (state none) and its soft-store read in cycle 4. Pass 1 writes layer 0
       in cycle 2, layer 1 in cycle 3 and layer 2 in cycle 4, where R1's read
       keeps layer 1 in the queue. The full queue holds layer 3 in cycle 5. The
       flip lands at the end of cycle 4. R2 has its owner map in cycle 4, its
       lookup in cycle 5 and its soft-store read in cycle 6.
     - The flip comes two cycles after the layer 3 write, so R2 finds state
       none and returns zero prior.
     - R2 returns pass 1 on layers 0 to 2, layer 2 from the queue, and a
       never-written word on layer 3.
   * - Write taken into a full queue (``fault_queue_overrun``)
     - Four layers owned. R1 reads the soft store in cycle 4 and R2 in cycle 6.
       Pass 1 writes layer 0 of version 1 in cycle 3 and layer 1 in cycle 4,
       where R1's read keeps layer 0 in the queue. Layer 0 goes to its bank in
       cycle 5 and layer 2 is taken. In cycle 6 the queue holds layers 1 and 2
       and R2 reads. R3 has its owner map in cycle 8, its lookup in cycle 9
       and its soft-store read in cycle 10.
     - Layer 3 waits in cycles 6 and 7 and is taken in cycle 8, so the flip
       lands at the end of cycle 10, after R3's lookup, and R3 returns zero
       prior. Every write reaches its bank.
     - Layer 3 is taken in cycle 6 and replaces layer 2 in the queue, and the
       flip lands at the end of cycle 8. R3 returns pass 1 on layers 0, 1 and
       3 and a never-written word on layer 2.
   * - No bypass, with the flip on the last write, ``FLIP_DELAY`` = 0
       (``fault_no_bypass_on_last_write``)
     - Four layers owned. Pass 1 writes layers 0 to 3 of version 1 in cycles 1
       to 4 and flips at the end of cycle 4. R1 reads the soft store in cycle
       4, which keeps layer 2 in the queue with layer 3 behind it. R2 has its
       owner map in cycle 4, its lookup in cycle 5 and its soft-store read in
       cycle 6, while layer 3 is still queued.
     - R2 returns pass 1 on every layer, layer 3 from the queue.
     - R2 finds layer 3 of version 1 never written.
