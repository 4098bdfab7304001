Synthesis
=========

The design is synthesized for ASAP7 with the synthesis step of the OpenROAD flow (Yosys with the slang front end), at 384 MHz against the slow corner, and timed in OpenROAD before placement. ``make synth`` runs it outside CI. Every unit instance of ``bnc_top`` is synthesized on its own from the same ``syn/config.mk`` and ``syn/asap7.sdc``. The two LDPC engines differ only in their ``ENGINE`` bit, so one is synthesized and counted twice. The whole design in one run was not attempted. The units measured add up to about 3.8 million cells, and a flat run of that size would exceed both the memory and the time this build may use. ``bnc_top`` holds nothing but its 18 unit instances and their wiring (a trial run with the units as black boxes left no standard cells), so it is not synthesized separately.

Flow
----

``syn/synth.sh`` copies ``rtl/`` and ``syn/`` to a run folder outside the repository (``/tmp/bnc_synth`` unless ``SYNTH_WORK`` names another), lints the macro build with Verilator ``-Wall`` and slang, runs the flow's ``synth`` target for each unit, up to three units at a time on one core each, and then ``syn/sta_synth.tcl`` through the flow's ``run`` target. ``syn/synth_report.py`` reads the flow's cell statistics, its list of inferred memories and the timing log of every unit and prints the tables below. It fails when a unit's cell count, area or slack is missing or cannot be parsed, and when an array of a RAM wrapper, recognized by its source file, is held in flip-flops above 4,096 bits or outside the wrapper's flip-flop branch (which catches a build without the macro define).

A name in ``SYNTH_UNITS`` is a module name, or a module name and a variant of ``syn/config.mk`` after a dot (``bnc_chest.shell``). The variants are the parts of the channel estimator (see Channel estimator), and the report reads each one's figures under its full name.

==================================== ========================================================================
Setting                              Value
==================================== ========================================================================
Front end                            slang, with ``BNC_ASAP7_MACROS`` defined
``SYNTH_ARGS``                       ``-noabc -noshare`` (the flow maps the netlist with its own ABC script)
``ADDER_MAP_FILE``                   empty
Corners                              WC (SS, 0.63 V, 100 C) for setup and BC (FF, 0.77 V, 25 C) for hold
Macros                               ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` list the nine shapes below
``SYNTH_MEMORY_MAX_BITS``            32,768
``SYNTH_HIERARCHICAL``               1 for ``bnc_chest``, ``bnc_qr`` and ``bnc_rate_recovery``, with the flow's keep size of 1,000 NAND2 equivalents, and 0 for every other unit and every shell variant
==================================== ========================================================================

Yosys's SAT-based resource sharing ran for more than ten minutes on the Gram unit without finishing, so it is turned off with ``-noshare``. The sine tables of the FFTs and the channel estimator are ROMs of up to 30,720 bits that become logic. The flow's memory limit is therefore set above them, and the report script applies the 4,096-bit limit to the RAM wrappers instead.

Mapping time
~~~~~~~~~~~~

A flat unit is mapped by one run of the flow's ABC speed script, whose run time grows faster than the netlist. The coarse netlist that the flow writes before mapping (``mem.json`` in the unit's results folder) shows where the size of a unit comes from.

In rate recovery most of it was wide selects. The column output took each of its 128 values from a 256-value window at the lane number plus the column offset, which the flow built as 128 selects of 256 ways, although the offset has only 16 values. Together with the 16-way bank rotation in front of it, the column output held 331,000 of the unit's 874,000 select bits (multiplexer inputs). Both steps are now log shifters of four stages, over the first word and over the offset, and the unit holds 577,000 select bits. Its combine banks and write-combining buffers are now in macros (see RAM macros).

In the QR the pipelines of the CORDIC cores, the pivot history and the diagonal files were written as arrays indexed by stage, and the flow inferred them as 26 memories with many ports (the angle pipeline of one CORDIC had 32 words with 65 read and 48 write ports). Turned back into flip-flops with address decoders, they folded away one stage per round of gate-level clean-up, which ran 47 times before ABC. The stages are now packed registers written by one process, a micro-rotation adds or subtracts with one adder and the direction as carry-in, the diagonal of R travels in a 56-tick delay line that also serves the pivot history, and a complex product of the row multipliers takes three real products. The coarse netlist went from 3,235 to 2,579 cells, from 26 to 7 memories and from 49,982 to 28,966 multiplier select bits, with every latency unchanged. The clean-up still runs 23 times, so the QR is mapped hierarchically.

The channel estimator had 49 copies of the octant sine table, each a 1024-entry ROM of 29 bits that decoded the full angle, although most FFT stages resolve only a few angles. Each table now keeps only the angles that its stage resolves, and the four layer transforms, the four replica rotations and the four ramp rotations of a lane share one table each, so the estimator holds 44,010 ROM bits in 19 tables instead of 1,455,104 bits in 49. The layer transforms of a lane run in step, so each FFT stage keeps their lanes in one delay line. That cuts the FFT stage instances from 84 to 36 and the storage in flip-flops from 93,696 to 16,896 bits, for 8 more ``fakeram7_64x256`` macros. The unit still has 393 multipliers, all at the widths of their operands.

The flat run of rate recovery before the change had not finished after 117 minutes in ABC. Rate recovery, the estimator and the QR are therefore synthesized hierarchically. Every module instance above the keep size stays a module of its own, and ABC maps each of them in a run of its own, which is much shorter than one run over the whole unit. The slang front end makes a separate module of every instance, so repeated instances are still mapped once each. No optimization crosses a kept module boundary, so cells and area can come out somewhat higher than in a flat run. The timing step links the hierarchical netlist flat, as for every other unit.

Constraints
-----------

``syn/asap7.sdc`` defines one 2,604 ps clock on ``i_clk``. Every other input has a maximum input delay of 100 ps and a minimum of 20 ps, and every output a maximum output delay of 100 ps and a minimum of 0 ps. The budget assumes that a register sits just outside every port, so a unit's outputs must come from registers. Synthesis and layout read the same file, and it holds no timing exception.

The timing before placement (``syn/sta_synth.tcl``) adds one: the reset input is a false path there, because its net reaches every register of the unit unbuffered until the layout flow builds it as a tree. Layout times the reset like any other input, since a transfer may be offered in the first cycle after reset (interface specification, Clock and reset), so every register must leave reset in the same cycle.

The SDC used to declare ``i_advance`` a false path as well. No synthesized unit has that port. It is a port of modules inside the QR (the rotation, CORDIC and subtraction units) and of the round-robin arbiter that the DMA instantiates, so the exception matched nothing in any run, and it was deleted. The QR's stall enable is the register ``advance_r`` inside ``bnc_qr``, which reaches every register of the unit. It has always been timed as a register path, and ``repair_design`` buffers it before placement like any other net with many loads. The QR has not been laid out (see Layout).

Paths between units are not timed, because each unit is synthesized alone. The port budget stands in for them.

RAM macros
----------

Under ``BNC_ASAP7_MACROS`` the two RAM wrappers place every array of more than 4,096 bits in ASAP7 macros. Smaller arrays stay in flip-flops unless a ``bnc_ram_1r1w`` instance sets ``ALWAYS_MACROS``. The combine banks (20 x 192) and the write-combining arrays (33 x 48) of rate recovery set it, because their many small arrays took far more area in flip-flops than in macros. ``bnc_ram_1p`` uses the one-port fakeram macros and ``bnc_ram_1r1w`` the one-read-one-write fakeregfile macros. Without the define both wrappers keep their behavioural arrays, which every simulation uses.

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

Simulation models of the nine macros with these properties are in ``syn/models/`` (``syn/models.f``). The testbench ``dv/unit/lib_ram_macros`` runs the RAM wrapper checks of ``dv/unit/lib_ram`` on the mapped wrappers for fifteen shapes: one array of each kind that stays in flip-flops, single macros, banks, slices, folds of 2, 4 and 8, depths that are not a power of two, an array shallower than its macro, and the two ``ALWAYS_MACROS`` shapes of rate recovery, for which it also checks through the hierarchy that the arrays sit in macros. ``make unit-lib_ram_macros`` passes.

Instances
~~~~~~~~~

============================================================= ===== ====================== ===========
Wrapper instance                                              Count Macro                  Macros each
============================================================= ===== ====================== ===========
``u_weight_ring.g_bank[*].u_ram`` (1600 x 1232)               2     ``fakeram7_256x256``   35 (7 x 5)
``u_symbol_store.g_slot[*].g_antenna[*].u_ram``               64    ``fakeram7_2048x39``   1
``u_ingress.u_output.g_bank[*].u_ram``                        2     ``fakeram7_2048x39``   1
``u_ingress.u_buffer.g_ram[*].u_ram``                         4     ``fakeram_256x128``    4
Ingress FFT delay banks of 256 and 512 words                  4     ``fakeram_256x64``     1
Ingress FFT delay banks of 128 words                          2     ``fakeram7_128x64``    1
``u_channel_ring`` banks (3200 x 32, fold 2)                  16    ``fakeregfile_128x64`` 13
``u_qr.g_row_ram[*].u_ram``                                   4     ``fakeregfile_64x64``  6
``u_backsub.u_out_fifo``                                      1     ``fakeregfile_32x46``  28
LDPC ``u_banks.g_bank[*].u_input`` (40 x 1024)                4     ``fakeram7_64x256``    4
LDPC ``u_banks.g_bank[*].u_app`` (40 x 1024)                  4     ``fakeregfile_64x64``  16
LDPC ``u_core.u_check_state`` (32 x 2688)                     1     ``fakeregfile_32x46``  59
LDPC ``u_core.u_queue`` (64 x 1180)                           1     ``fakeregfile_64x64``  19
LDPC ``u_core.u_signs`` (512 x 128)                           1     ``fakeregfile_128x64`` 8
LDPC ``u_code_table.u_circulants`` (2048 x 17)                1     ``fakeregfile_128x64`` 6 (fold 8)
``u_detector.u_owner_map.g_slot[*].u_ram`` (1600 x 40)        16    ``fakeram_256x64``     7
``u_detector.u_cw_start.g_lane[*].u_ram`` (512 x 21)          2     ``fakeregfile_128x64`` 2
``u_detector.u_out_fifo``                                     1     ``fakeregfile_64x64``  4
``u_gram.u_pending_fifo``                                     1     ``fakeregfile_128x64`` 2
``u_scheduler.u_dispatch.u_params``                           1     ``fakeregfile_32x46``  4
``u_host.u_compl_ring``                                       1     ``fakeregfile_32x46``  5
``u_host.u_job_check.u_queue``                                1     ``fakeregfile_32x46``  7
``u_remapper.u_buffer``                                       1     ``fakeram7_256x256``   4
``u_remapper.u_starts.g_lane[*].u_ram``                       2     ``fakeregfile_128x64`` 2
``u_soft_store.g_bank[*].u_bank``                             4     ``fakeram7_2048x39``   25
``u_rate_recovery.u_llr_mem.g_bank[*].u_bank``                24    ``fakeram7_2048x39``   1
``u_rate_recovery.u_combine.g_bank[*].u_bank`` (20 x 192)     16    ``fakeregfile_64x64``  3
``u_rate_recovery.u_combine.u_out``                           1     ``fakeregfile_32x46``  27
``u_rate_recovery.u_gather`` write-combining arrays (33 x 48) 64    ``fakeregfile_64x64``  1
``u_rate_recovery.u_loader.u_entries``                        1     ``fakeregfile_128x64`` 2
``u_rate_recovery.u_loader.u_links``                          1     ``fakeregfile_128x64`` 1
``u_rate_recovery.u_pages.u_free``                            1     ``fakeregfile_128x64`` 1
``u_rate_recovery.u_records``                                 1     ``fakeregfile_32x46``  37
============================================================= ===== ====================== ===========

The LDPC rows are per engine. The table lists the instances of the units whose synthesis has finished (see Results). The rows of the QR and rate recovery, which are mapped hierarchically, are read from the kept modules.

Results
-------

The table gives the figures of ``make synth`` for 16 of the 17 units (18 instances, the LDPC engine counted twice). The units were run in groups with ``SYNTH_UNITS``, each group from a copy of the repository with the same ``syn/config.mk`` and ``syn/asap7.sdc``, and ``syn/synth_report.py`` read the figures from the groups' run folders. Cells include the macros, and the area includes the macro area. Slack is the worst setup slack at the slow corner, first on the synthesized netlist and then after ``repair_design -pre_placement`` has buffered the high-fanout nets, with no wire parasitics. Hold slack is at the fast corner after buffering, with ideal clocks. Synthesis time is wall-clock time on a machine whose load stood between 5 and 55 on eight cores, so it says little about the unit.

The column Sources says ``current`` where the unit's run read its files as they are in this revision, and ``changed`` where they changed after the run. The scheduler row comes from a run before its job, codeword and pass tables and the round robin were finished (a run of the current scheduler was in ABC after 90 minutes). The back substitution row comes from a run after its multiplies were split (below). The Gram row comes from a run after its accumulator was restructured (see Margin). The weight ring and symbol store gave the same figures as in their runs before. The QR row comes from a run with the former ``i_advance`` exception in the SDC, which matched no port of the unit (see Constraints), and a run without it was stopped after 48 minutes in Yosys to free memory and a core for the Gram unit. Changes under way elsewhere touch the channel estimator, the ingress, the detector and the shared package, so those rows and the estimator's parts will be out of date once the changes are merged.

===================== ====== ======= =========== ====== =================== ==================== ================= ============= ============== =======
Unit                  Copies Cells   Area (um^2) Macros Slack, netlist (ps) Slack, buffered (ps) Failing endpoints Hold, BC (ps) Synthesis time Sources
===================== ====== ======= =========== ====== =================== ==================== ================= ============= ============== =======
``bnc_ldpc_engine``   2      245,551 83,434      172    +80                 +959                 0                 -30           1:22:05        current
``bnc_weight_ring``   1      41,909  197,593     70     +1153               +1830                0                 +9            1:54           current
``bnc_detector``      1      191,858 103,076     120    +62                 +249                 0                 -30           1:49:58        changed
``bnc_ingress``       1      136,079 52,387      26     +737                +580                 0                 +11           12:10          changed
``bnc_demapper``      1      118,219 15,743      0      +906                +533                 0                 +33           1:15:18        changed
``bnc_scheduler``     1      113,732 15,460      4      +1252               +1132                0                 -30           11:17          changed
``bnc_host``          1      70,592  9,624       12     +1339               +1219                0                 -30           10:58          current
``bnc_gram``          1      107,270 14,598      2      +597                +349                 0                 +11           16:48          current
``bnc_dma``           1      23,082  2,708       0      +1790               +1701                0                 +25           1:27           current
``bnc_channel_ring``  1      25,709  59,688      208    -103779             +1994                0                 -30           2:36           changed
``bnc_symbol_store``  1      6,076   215,210     64     +2153               +2079                0                 -30           0:45           current
``bnc_remapper``      1      60,945  19,599      8      +435                +872                 0                 -30           12:13          current
``bnc_soft_store``    1      5,702   335,913     100    -1099               +1841                0                 -30           0:54           current
``bnc_rate_recovery`` 1      298,218 150,197     204    -1301               +445                 0                 -30           38:38          changed
``bnc_qr``            1      487,384 66,268      24     +678                +430                 0                 +25           1:14:13        current
``bnc_backsub``       1      439,534 57,546      28     +497                +249                 0                 +12           2:13:57        current
===================== ====== ======= =========== ====== =================== ==================== ================= ============= ============== =======

The 16 units, with the LDPC engine counted twice, hold 2,617,411 cells and 1,482,479 um^2, of which 1,151,305 um^2 are macros. They use 1,214 macros with 26,657,664 bits:

======================== =======
Macro                    Count
======================== =======
``fakeram7_2048x39``     190
``fakeram7_256x256``     74
``fakeram7_64x256``      32
``fakeram_256x128``      16
``fakeram_256x64``       118
``fakeram7_128x64``      2
``fakeregfile_128x64``   250
``fakeregfile_64x64``    306
``fakeregfile_32x46``    226
======================== =======

Rate recovery, the QR and the channel estimator are mapped hierarchically. The LDPC engine needed the most memory of a finished unit, 1.6 GB, and a hierarchical run of the channel estimator about 4 GB.

Failing paths
~~~~~~~~~~~~~

The back substitution was the only unit with failing setup endpoints after buffering, 17 of them, at worst -76 ps and -512 ps in total. They lie in two multiplies whose operand register drives many loads, so that about 300 ps of the path is the buffer tree of the operand: W times H for G in ``bnc_backsub_post`` (-76 ps, ``g_w_r`` to ``g_product_im_r``), the row of r x in ``bnc_backsub_cell`` from the boundary cell's x (-74 ps, ``u_b3.o_x`` to ``u_c03.ri_xr_r``), and one noise square of the post (-25 ps). Each of these multiplies now forms two registered products over the halves of one operand, each about half as deep, and the next stage, which already adds, joins them. The noise square gained a joining stage in four spare ticks of its path. Every latency is unchanged and the results are bit-exact (``make unit-weights_backsub``, ``make unit-weights_chain``, ``top_small``, ``top_corner_zero_element``, ``top_corner_dead_antenna``), and the changed unit now has +249 ps after buffering with no failing endpoint.

Four units have negative slack on the netlist, all on unbuffered nets to many loads that buffering repairs. In the channel ring the low write address bit selects the half-word mask of all 208 fakeregfile macros through one net of 13,312 pins (+1994 ps after buffering). In the soft store the read slot input drives the address of all 100 macros (-1099 ps, and +1841 ps after buffering). In rate recovery 7,377 endpoints fail on the netlist, at worst -1301 ps from the codeword number that the flush stage reports to the per-codeword flags of the loader (``reported_r``), and 5,052 of them from the gather stage's beat register to the prefetch of its record queue (+445 ps after buffering, from the gather stage's job register into the record queue).

Margin
~~~~~~

Every unit's worst setup slack at the slow corner after buffering must be at least +200 ps, so that layout can close with wire delay and clock skew. The back substitution and the detector (+249 ps each) have the smallest margins that meet it.

The Gram unit had +85 ps, from its exponent register to the normalized off-diagonal elements of A. The exponent's six bits set the shift of 16 elements of A, of sigma^2 and of 32 elements of H through the scaling function, which works on 64-bit values with a 32-bit shift amount and checks a left shift for overflow by shifting back. Each exponent bit therefore reached thousands of multiplexer inputs, and buffering took about 400 ps of the path. The shifts of A (``MANT_FRAC`` - 2m) and of H (``MANT_FRAC`` - m) are now formed from the leading-zero count and registered beside the exponent in the same cycle, and A and H are normalized by shifters as narrow as their ranges. The exponent m lies between -4 and 17, so A is shifted by -13 to 29 bits and H by 4 to 25. A left shift takes its saturation from the bits of the value above the result, and a right shift adds the rounding bit to the shifted value. The H pass registers its shift in the cycle before its normalization in the same way. sigma^2 keeps the former scaling. Every latency is unchanged. Bit-exactness was checked in three ways: a Yosys SAT proof showed the new functions equal to the former one for every 35-bit value and every shift in range (run once, not kept as a make target), and ``make unit-weights_chain`` (which compares A, H^H and the H pass with the model bit for bit) and the top-level test ``top_small`` pass. That run gave 112,499 cells instead of 173,414 and +545 ps instead of +490 ps on the netlist. After buffering the normalization paths had between +468 ps (sigma^2) and +903 ps (off-diagonal elements of A), read by hand from the netlist of that run, after ``repair_design``, with one timing query per register group.

The worst path of that run after buffering was the accumulator of the multiply-accumulate lanes, at +191 ps from ``product_step_r`` to ``acc_im_r``. Each lane added into one of two entries, which ``product_step_r`` chose for the read, the clear and the write of the sum, so one of its bits drove about 1,050 selects and enables, and ``repair_design`` placed about 1.9 ns of buffers in front of the adder. Each lane now keeps one running sum, which is cleared behind its adder in the cycle that completes an entry. The completed sums are registered straight into A, entries 0 to 4 and entries 5 to 9 each in the cycle that completes them, so the clear and the write enables reach register inputs only, and the stage that copied the accumulators into A is gone. A run with this change alone gave +203 ps after buffering, on the three-input addition of the running sum (``product_re_a_r`` to ``partial_re_r``), and +251 ps from the diagonal of A to ``total_r``. The two real products of each complex product are therefore added in a register stage of their own (``term_re_r`` and ``term_im_r``), and the largest diagonal element, which is complete three cycles before ``total_r`` takes it, is found over two free-running register stages. The operand selection of the multipliers reads a step counter of its own instead of the phase counter minus three. Every latency at the ports is unchanged. ``make unit-weights_chain`` measures 521 cycles from the first channel read to the first weight write and 8.000 cycles per subcarrier, as before, and compares A, H^H and the H pass with the model bit for bit. ``top_small``, ``top_corner_dead_antenna`` and ``top_corner_zero_element`` pass, and ``top_small`` reports its completion in the same cycle as before the change.

The run of the current Gram unit (the Results table) has +349 ps after buffering, from ``step_r`` through the operand selection and a 16 x 16 multiply to ``product_re_a_r``. Every endpoint other than the product registers has at least +537 ps, the accumulator paths included.

The detector's data-slot guard forms the ring-read valid in the cycle of the read, from a 16-to-1 selection of the slot marks and a compare of sequence numbers, in the pass (``bnc_detect_pass``) and in the sweep (``bnc_detect_sequencer``). The detector row of Results predates the guard. Both modules were synthesized alone from the same ``syn/config.mk`` and ``syn/asap7.sdc``, so their ports carry the 100 ps budgets of a unit, and the figures below are those of the sub-blocks, not of the detector. The guard paths were read by hand from each netlist after ``repair_design``.

============================================== ====================== ========================
Figure                                         ``bnc_detect_pass``    ``bnc_detect_sequencer``
============================================== ====================== ========================
Cells                                          21,950                 21,728
Worst slack, netlist                           +1474 ps               +1147 ps
Worst slack, buffered                          +1330 ps               +779 ps
Slot marks to the read valid, buffered         +1986 ps               +2016 ps
Registers to the read valid, buffered          +1844 ps               +1827 ps
Slot marks to a register, buffered             +2036 ps               +2104 ps
============================================== ====================== ========================

Neither module's worst path runs through the guard. In the detector the pass's read valid also selects the read addresses of the symbol store and the weight ring before the output ports, which the sub-block runs leave out.

Hold slack at the fast corner is at worst -30 ps in ten units. It is measured with ideal clocks and without hold buffers, which the layout flow inserts after clock tree synthesis. In rate recovery it is the path from the ``i_llr`` port (20 ps minimum input delay) to the read address of the gather macros (50 ps macro hold time), because a group's read is issued as its last column arrives.

Channel estimator
~~~~~~~~~~~~~~~~~

A run of the whole ``bnc_chest`` has not finished on this machine (see Not finished), so the estimator is synthesized in parts, each from the same ``syn/config.mk`` and ``syn/asap7.sdc``, and the parts are added up. Each of the two lanes (``bnc_chest_lane``, with ``LANE`` 0 and 1) holds a bridge (``bnc_chest_bridge``), the layer transforms (``bnc_chest_layers``), the inverse FFT, the tap window (``bnc_chest_taps``), the deficit table and the lane's own sequencing. The bridge and the layer transforms have no parameters, and the lane instantiates them without overrides, so their runs build exactly the lane's instances. The rest is synthesized as shells (see Flow): ``bnc_chest_lane.shell0`` and ``bnc_chest_lane.shell1`` are the two lanes with the bridge and the layer transforms as black boxes, and ``bnc_chest.shell`` is the estimator with its lanes as black boxes, which leaves the input stage with the Zadoff-Chu generator, the interval table, the noise sum and the despread and end-value stores.

A shell cannot be timed in the flow. OpenSTA's Verilog reader rejects the parameter list that Yosys writes on a black-box instance, and the flow's database needs a LEF master for every instance, which a black box does not have. ``make synth`` therefore reports a shell as failed after its synthesis, and the table gives its cells and area from the flow's statistics, without the black boxes. Paths into and out of a black box are not timed in any run.

========================= ========= ========= =========== ====== =================== ==================== ============= ============== =======
Part                      Instances Cells     Area (um^2) Macros Slack, netlist (ps) Slack, buffered (ps) Hold, BC (ps) Synthesis time Sources
========================= ========= ========= =========== ====== =================== ==================== ============= ============== =======
``bnc_chest_bridge``      2         144,093   18,199      0      +561                +263                 +12           52:29          current
``bnc_chest_layers``      2         290,434   51,258      28     -8223               +442                 -30           1:50:35        changed
``bnc_chest_lane.shell0`` 1         127,421   19,851      4      not timed           not timed            not timed     1:30:20        changed
``bnc_chest_lane.shell1`` 1         125,259   19,573      4      not timed           not timed            not timed     46:05          changed
``bnc_chest.shell``       1         56,418    40,230      120    not timed           not timed            not timed     54:10          changed
Estimator                           1,178,152 218,568     184
========================= ========= ========= =========== ====== =================== ==================== ============= ============== =======

The bridge and layer runs are hierarchical, the shells flat. The layer transforms' netlist slack comes from unbuffered nets with many loads and is +442 ps after buffering, in the twiddle rotation of FFT stage 6. The lane shells hold the inverse FFT, the tap window, the deficit table, the tag queue and the lane's sequencing, and ``LANE`` 1 is smaller because only lane 0 weighs its blocks' noise. The estimator shell's 120 macros are the despread and end-value stores (``fakeregfile_128x64``).

The sum is 1,178,152 cells and 218,568 um^2, with 184 macros. It leaves out the optimization across the black-box boundaries that a whole run would make, and the timing of the paths through them. The estimator's logic (393 multipliers for two lanes) has not been reduced.

Not finished
~~~~~~~~~~~~

The channel estimator has no figures from a run of the whole unit, only the sum of its parts (see Channel estimator). Before its tables were cut, a flat run stopped after 72 minutes in ABC, a second one was ended by the machine's out-of-memory handler at 5.1 GB, and a hierarchical run was ended after two hours in ABC. A hierarchical run of the reduced unit reached ABC after 80 minutes and had mapped three of its 319 kept modules, about seven minutes for each bridge, when it was stopped.

The scheduler was not run again after its admission rules changed. The units marked ``changed`` above were run before the per-interval noise variance (estimator, channel ring and the Gram's noise input), the data-slot guard (ingress, detector, demapper and rate recovery) and the FFT's qualified block start entered their sources, and the estimator's interval-noise module (``bnc_chest_interval_noise``) and the frame table's catch-up charge have not been through synthesis. The rerun of the QR without the ``i_advance`` exception was stopped (see Results).

A complete ``make synth`` therefore takes several hours with three units at a time on a shared machine.

Nothing above is placed or routed, so wire delay, clock skew and the cross-unit paths are timed only by the layout flow (see Layout), which has been run on one unit.

Layout
------

``make pnr`` runs the OpenROAD flow from synthesis to the final database on units of ``bnc_top``, outside CI, with the same ``syn/config.mk`` and ``syn/asap7.sdc`` as synthesis. The design is far past 40,000 cells, so it is laid out unit by unit. ``syn/pnr.sh`` copies ``rtl/`` and ``syn/`` to a run folder (``/tmp/bnc_pnr`` unless ``PNR_WORK`` names another), runs the flow's ``finish`` target for each unit in ``PNR_UNITS`` (``bnc_dma`` and ``bnc_symbol_store`` unless set) on ``PNR_CORES`` cores (2), and then ``syn/sta_layout.tcl`` twice through the flow's ``run`` target: after clock tree synthesis and its hold repair, with placement parasitics, and on the routed design with the parasitics that the flow extracts. ``syn/pnr_check.py`` reads the two timing logs and the detailed router's log and violation report and fails when a figure is missing or cannot be parsed, when a net with two or more pins has no wire, when the router leaves a violation, or when the setup or hold slack at WC or BC is negative at either stage.

==================================== ========================================================================
Setting                              Value
==================================== ========================================================================
``CORE_UTILIZATION``                 45 %
``PLACE_DENSITY``                    0.60
``TNS_END_PERCENT``                  100 (timing repair works on every failing endpoint)
Clock                                propagated after clock tree synthesis
Timing exceptions                    none, the reset is timed
==================================== ========================================================================

Layout results
~~~~~~~~~~~~~~

One unit has been taken through the flow, ``bnc_dma`` (``make pnr`` with ``PNR_UNITS`` as default, two cores), and it did not pass. Placement finished, and clock tree synthesis stopped in its hold repair: after the tree was built 1,463 endpoints failed hold, and the repair inserted 5,011 hold buffers and stopped at the flow's buffer limit with the worst hold slack still at -52 ps (-89 ps before repair, at ``u_write.job_r``). Routing, the router's violation count and the final timing were therefore not reached, and ``bnc_symbol_store`` was not laid out. The run took 1 h 41 min up to the failure on a machine with a load of about 30.

The worst endpoint, ``u_write.job_r``, is loaded straight from the ``i_wr_req`` input. The SDC gives inputs a minimum delay of 20 ps against the clock at the port, while the registers receive the clock after the tree's insertion delay, so every path from an input to a register must make up that delay in buffers. Whether the other failing endpoints are input paths as well was not checked. In ``bnc_top`` the register that drives such an input sits on the same clock tree, so the fix belongs in the constraints (a minimum input delay that includes the source register's clock latency) rather than in the design. It has not been made or run.

The placed database, timed by hand with ``syn/sta_layout.tcl`` and ideal clocks, gives:

==================================== ==========================
Figure                               ``bnc_dma`` after placement
==================================== ==========================
Cells (without taps and fillers)     23,801
Standard-cell area                   2,770 um^2
Core area                            6,009 um^2
Utilization                          46.1 %
Setup slack, WC                      +1305 ps
Setup slack, BC                      +1911 ps
Hold slack, WC                       +60 ps
Hold slack, BC                       +39 ps
Router violations                    not reached
Hold after clock tree synthesis      -52 ps after repair, stopped
==================================== ==========================

