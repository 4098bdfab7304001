Synthesis
=========

The design is synthesized for ASAP7 with the synthesis step of the OpenROAD flow (Yosys with the slang front end), at 384 MHz against the slow corner, and timed in OpenROAD before placement. ``make synth`` runs it outside CI. Every unit instance of ``bnc_top`` is synthesized on its own from the same ``syn/config.mk`` and ``syn/asap7.sdc``. The two LDPC engines differ only in their ``ENGINE`` bit, so one is synthesized and counted twice. The whole design in one run was not attempted. The units measured so far already add up to about 2.2 million cells, and a flat run of that size would exceed both the memory and the time this build may use. ``bnc_top`` holds nothing but its 18 unit instances and their wiring (a trial run with the units as black boxes left no standard cells), so it is not synthesized separately.

Flow
----

``syn/synth.sh`` copies ``rtl/`` and ``syn/`` to a run folder outside the repository (``/tmp/bnc_synth`` unless ``SYNTH_WORK`` names another), lints the macro build with Verilator ``-Wall`` and slang, runs the flow's ``synth`` target for each unit, up to three units at a time on one core each, and then ``syn/sta_synth.tcl`` through the flow's ``run`` target. ``syn/synth_report.py`` reads the flow's cell statistics, its list of inferred memories and the timing log of every unit and prints the tables below. It fails when a unit's cell count, area or slack is missing or cannot be parsed, and when a RAM wrapper still holds an array of more than 4,096 bits in flip-flops.

==================================== ========================================================================
Setting                              Value
==================================== ========================================================================
Front end                            slang, with ``BNC_ASAP7_MACROS`` defined
``SYNTH_ARGS``                       ``-noabc -noshare`` (the flow maps the netlist with its own ABC script)
``ADDER_MAP_FILE``                   empty
Corners                              WC (SS, 0.63 V, 100 C) for setup and BC (FF, 0.77 V, 25 C) for hold
Macros                               ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` list the nine shapes below
``SYNTH_MEMORY_MAX_BITS``            32,768
``SYNTH_HIERARCHICAL``               1 for ``bnc_chest`` and ``bnc_rate_recovery``, with the flow's keep size of 1,000 NAND2 equivalents, and 0 for every other unit
==================================== ========================================================================

Yosys's SAT-based resource sharing ran for more than ten minutes on the Gram unit without finishing, so it is turned off with ``-noshare``. The sine tables of the FFTs and the channel estimator are ROMs of up to 30,720 bits that become logic. The flow's memory limit is therefore set above them, and the report script applies the 4,096-bit limit to the RAM wrappers instead.

Mapping time
~~~~~~~~~~~~

A flat unit is mapped by one run of the flow's ABC speed script, whose run time grows faster than the netlist. The coarse netlist that the flow writes before mapping (``mem.json`` in the unit's results folder) shows where the size of a unit comes from, and two units stand out.

In rate recovery most of it was wide selects. The column output took each of its 128 values from a 256-value window at the lane number plus the column offset, which the flow built as 128 selects of 256 ways, although the offset has only 16 values. Together with the 16-way bank rotation in front of it, the column output held 331,000 of the unit's 874,000 select bits (multiplexer inputs). Both steps are now log shifters of four stages, over the first word and over the offset, and the unit holds 577,000 select bits. ``make unit-rate_recovery`` passes with the change. The largest selects left are the write-combining buffers of the gather stage (8 rows by 33 contexts of 96 bits), which both lanes read by context. They stay in flip-flops because both lanes write them and a completed group reads whole rows in the same cycle.

The channel estimator contains 786 multipliers and 49 copies of the octant sine table, each a 1024-entry ROM of 30 bits in logic, spread over two identical lanes. A flat run was stopped after 72 minutes in ABC, and a second one was ended by the machine's out-of-memory handler at 5.1 GB, during technology mapping.

The flat run of rate recovery before the change had not finished after 117 minutes in ABC, and no flat run of the changed unit was completed. Both units are therefore synthesized hierarchically. Every module instance above the keep size stays a module of its own, and ABC maps each of them in a run of its own, which is much shorter than one run over the whole unit. The slang front end makes a separate module of every instance, so repeated instances are still mapped once each. No optimization crosses a kept module boundary, so cells and area can come out somewhat higher than in a flat run. The timing step links the hierarchical netlist flat, as for every other unit.

Constraints
-----------

``syn/asap7.sdc`` defines one 2,604 ps clock on ``i_clk``. Every other input has a maximum input delay of 100 ps and a minimum of 20 ps, and every output a maximum output delay of 100 ps and a minimum of 0 ps. The budget assumes that a register sits just outside every port, so a unit's outputs must come from registers. The reset input is a false path, because the reset net is unbuffered before placement and is built as a tree in layout, and only data pins are timed here. A unit's hold enable ``i_advance`` is treated the same way, since it reaches every register of its unit from one register in the parent.

Paths between units are not timed, because each unit is synthesized alone. The port budget stands in for them.

RAM macros
----------

Under ``BNC_ASAP7_MACROS`` the two RAM wrappers place every array of more than 4,096 bits in ASAP7 macros and keep smaller arrays in flip-flops. ``bnc_ram_1p`` uses the one-port fakeram macros and ``bnc_ram_1r1w`` the one-read-one-write fakeregfile macros. Without the define both wrappers keep their behavioural arrays, which every simulation uses.

============================ ========== ================ =====================
Macro                        Ports      Size (um)        Area (um^2)
============================ ========== ================ =====================
``fakeram7_2048x39``         one        20.33 x 166.60   3353.9
``fakeram7_256x256``         one        33.25 x 84.00    2751.9
``fakeram7_64x256``          one        33.25 x 46.80    1517.4
``fakeram_256x128``          one        16.72 x 84.00    1375.9
``fakeram_256x64``           one        16.72 x 42.00    688.0
``fakeram7_128x64``          one        16.72 x 21.60    344.0
``fakeregfile_128x64``       1R1W       8.36 x 33.60     275.2
``fakeregfile_64x64``        1R1W       8.36 x 28.00     229.3
``fakeregfile_32x46``        1R1W       6.08 x 16.80     82.4
============================ ========== ================ =====================

An array is tiled with one macro shape, with banks in depth and slices in width. The shape is chosen at elaboration by ``bnc_ram_macro_pkg`` as the one with the smallest footprint, counting a 2 um halo around each macro and an extra 200 um^2 per macro for its pins and wiring, so that a few large macros win over many small ones. The upper address bits select a bank, and the bank of the last read is registered to select the read data. Width slices share the address, and unused bits of the last slice are tied off.

The fakeram macros have no write mask, and no wrapper instance needs one, because the wrappers write whole words. The fakeregfile macros have a bit write mask, which ``bnc_ram_1r1w`` uses to fold narrow arrays. With a fold of F, F consecutive words share one macro row, a write enables only its own word in the mask, and the read selects its word with the registered low address bits. A 3200 x 32 channel ring bank therefore fits 13 macros of 128 x 64 instead of 25. No array is built by read-modify-write, and every wrapper keeps its throughput of one access per cycle (one-port) or one read and one write per cycle (one-read-one-write).

The mapping relies on two properties of the macros that their Liberty files do not describe, and a real memory compiler must provide them or the wrappers change:

* the read data holds until the next read of the same macro, through writes and idle cycles, which gives the wrapper output its hold behaviour;
* a fakeregfile read of the row being written in the same cycle returns the old row, which is the wrapper's collision rule.

Simulation models of the nine macros with these properties are in ``syn/models/`` (``syn/models.f``). The testbench ``dv/unit/lib_ram_macros`` runs the RAM wrapper checks of ``dv/unit/lib_ram`` on the mapped wrappers for thirteen shapes: one array of each kind that stays in flip-flops, single macros, banks, slices, folds of 2, 4 and 8, depths that are not a power of two and an array shallower than its macro. ``make unit-lib_ram_macros`` passes.

Instances
~~~~~~~~~

================================================ ======== ======================== ================
Wrapper instance                                 Count    Macro                    Macros each
================================================ ======== ======================== ================
``u_weight_ring.g_bank[*].u_ram`` (1600 x 1232)  2        ``fakeram7_256x256``     35 (7 x 5)
``u_symbol_store.g_slot[*].g_antenna[*].u_ram``  64       ``fakeram7_2048x39``     1
``u_ingress.u_output.g_bank[*].u_ram``           2        ``fakeram7_2048x39``     1
``u_ingress.u_buffer.g_ram[*].u_ram``            4        ``fakeram_256x128``      4
FFT delay banks of 256 and 512 words             4        ``fakeram_256x64``       1
FFT delay banks of 128 words                     2        ``fakeram7_128x64``      1
``u_channel_ring`` banks (3200 x 32, fold 2)     16       ``fakeregfile_128x64``   13
LDPC ``u_banks.g_bank[*].u_input`` (40 x 1024)   4        ``fakeram7_64x256``      4
LDPC ``u_banks.g_bank[*].u_app`` (40 x 1024)     4        ``fakeregfile_64x64``    16
LDPC ``u_core.u_check_state`` (32 x 2688)        1        ``fakeregfile_32x46``    59
LDPC ``u_core.u_queue`` (64 x 1180)              1        ``fakeregfile_64x64``    19
LDPC ``u_core.u_signs`` (512 x 128)              1        ``fakeregfile_128x64``   8
LDPC ``u_code_table.u_circulants`` (2048 x 17)   1        ``fakeregfile_128x64``   6 (fold 8)
``u_detector.u_out_fifo``                        1        ``fakeregfile_64x64``    4
``u_gram.u_pending_fifo``                        1        ``fakeregfile_128x64``   2
``u_scheduler.u_dispatch.u_params``              1        ``fakeregfile_32x46``    4
``u_host.u_compl_ring``                          1        ``fakeregfile_32x46``    5
``u_host.u_job_check.u_queue``                   1        ``fakeregfile_32x46``    7
``u_remapper.u_buffer``                          1        ``fakeram7_256x256``     4
``u_remapper.u_starts.g_lane[*].u_ram``          2        ``fakeregfile_128x64``   2
``u_soft_store.g_bank[*].u_bank``                4        ``fakeram7_2048x39``     25
================================================ ======== ======================== ================

The LDPC rows are per engine. The table lists the instances of the units whose synthesis has finished (see Results). The detector's owner map (16 arrays of 1600 x 40) and codeword start records (two of 512 x 21) are written but not yet read by any logic, so synthesis removes them together with their macros.

Results
-------

The table gives the figures of ``make synth`` for every unit whose run has finished. Cells include the macros, and the area includes the macro area. Slack is the worst setup slack at the slow corner, first on the synthesized netlist and then after ``repair_design -pre_placement`` has buffered the high-fanout nets, with no wire parasitics. Hold slack is at the fast corner after buffering, with ideal clocks. Synthesis time is wall-clock time on a shared machine, and the demapper's run shared eight cores with about fifty other jobs.

Most figures come from an earlier run of ``make synth``, and the sources of many units have changed since. The column Sources says ``current`` where the unit's own files are as they are now (the shared package ``bnc_pkg`` has gained fields and a narrower soft-symbol format since) and ``changed`` where they are not. The changed units are the LDPC engine (its drain), the detector (pass control and owner map), the ingress (the FFT's stage skip), the scheduler (job, codeword and pass tables, the deficit round robin), the host (frame registers and job check), the DMA (its write path), and the channel ring (two write lanes). The demapper, remapper, soft store and rate recovery rows come from the latest runs, on the current sources.

===================== ====== ======= =========== ====== =================== ==================== ================= ============= ============== ========
Unit                  Copies Cells   Area (um^2) Macros Slack, netlist (ps) Slack, buffered (ps) Failing endpoints Hold, BC (ps) Synthesis time Sources
===================== ====== ======= =========== ====== =================== ==================== ================= ============= ============== ========
``bnc_ldpc_engine``   2      245,998 83,451      172    +80                 +876                 0                 -30           34:47          changed
``bnc_weight_ring``   1      41,909  197,593     70     +1153               +1830                0                 +8            5:25           current
``bnc_detector``      1      129,138 17,658      4      +697                +343                 0                 +24           37:52          changed
``bnc_ingress``       1      135,888 52,392      26     +756                +587                 0                 +11           24:24          changed
``bnc_demapper``      1      118,219 15,743      0      +906                +533                 0                 +33           1:15:18        current
``bnc_scheduler``     1      113,732 15,460      4      +1252               +1132                0                 -30           11:17          changed
``bnc_host``          1      69,743  9,566       12     +1361               +1301                0                 -30           5:26           changed
``bnc_gram``          1      173,414 21,020      2      +490                +85                  0                 +11           23:15          current
``bnc_dma``           1      22,969  2,698       0      +1779               +1708                0                 +25           1:32           changed
``bnc_channel_ring``  1      25,554  59,685      208    -209996             +1996                0                 -30           1:35           changed
``bnc_symbol_store``  1      6,076   215,210     64     +2153               +2079                0                 -30           0:39           current
``bnc_remapper``      1      60,945  19,599      8      +435                +872                 0                 -30           12:13          current
``bnc_soft_store``    1      5,702   335,913     100    -1099               +1841                0                 -30           0:54           current
``bnc_rate_recovery`` 1      807,536 195,014     92     -1301               +444                 0                 +12           1:31:28        current
===================== ====== ======= =========== ====== =================== ==================== ================= ============= ============== ========

The fourteen units above, with the LDPC engine counted twice, hold 2,202,821 cells and 1,324,456 um^2, of which 1,039,260 um^2 are macros. They use 934 macros with 24,191,616 bits:

======================== =======
Macro                    Count
======================== =======
``fakeram7_2048x39``     190
``fakeram7_256x256``     74
``fakeram7_64x256``      32
``fakeram_256x128``      16
``fakeram_256x64``       6
``fakeram7_128x64``      2
``fakeregfile_128x64``   246
``fakeregfile_64x64``    170
``fakeregfile_32x46``    198
======================== =======

Rate recovery was synthesized hierarchically on the current sources. The worst setup slack at the slow corner before placement is +80 ps on the synthesized netlist of the other units apart from the channel ring and the soft store (below), and +85 ps after buffering (the Gram unit, from its exponent register to the off-diagonal products). The demapper's worst path runs from a symbol's order register to the pair minima of its lane, at +533 ps after buffering. A finished unit needed at most 1.6 GB (the LDPC engine). The ingress keeps its five 1024 x 29 sine ROMs in logic.

No setup path fails at the slow corner after buffering in the units above, so there is no failing path to list. Two units have negative slack on the netlist, both on unbuffered nets to many macros that buffering repairs. In the channel ring the low write address bit selects the half-word mask of all 208 fakeregfile macros through one net of 13,312 pins (+1996 ps after buffering). In the soft store the read slot input drives the address of all 100 macros (-1099 ps, and +1841 ps after buffering). Rate recovery has 312 failing endpoints on the netlist, at worst -1301 ps from the codeword number that the flush stage reports to the per-codeword flags of the loader (``reported_r``), a fanout that buffering repairs (+444 ps).

Rate recovery comes out at 807,536 cells, far more than its function needs. The 16 banks of its combine buffer (20 x 192 bits each) lie under the wrappers' 4,096-bit macro limit, so they stay in flip-flops and take 345,000 cells, and the write-combining buffers of the gather stage take 219,000. Placing the combine banks in fakeregfile macros would remove most of the first figure, but it needs a lower macro limit for these arrays.

Hold slack at the fast corner is at worst -30 ps in seven units. It is measured with ideal clocks and without hold buffers, which the layout flow inserts after clock tree synthesis.

Not run
~~~~~~~

The channel estimator, QR and back substitution have no figures, and seven of the units above need a new run on their current sources. The last runs went as follows, all on a machine whose load stood between 40 and 60 on eight cores:

=========================== =========================================================================================
Unit                        State
=========================== =========================================================================================
``bnc_chest``               hierarchical run in ABC after 100 minutes, with 126 of its 238 kept modules mapped or in mapping. A flat run was ended by the out-of-memory handler after 19 minutes, and the one before stopped after 72 minutes in ABC.
``bnc_qr``                  flat run in ABC after 145 minutes. Its gate-level clean-up ran 47 times, each pass removing further flip-flops, which took about 80 of them.
``bnc_backsub``             flat run in ABC after 125 minutes.
=========================== =========================================================================================

A complete ``make synth`` therefore takes several hours with three units at a time on a shared machine.

Nothing here is placed or routed, so wire delay, clock skew and the cross-unit paths remain to be timed by the layout flow.
