Synthesis
=========

The design is synthesized for ASAP7 with the synthesis step of the OpenROAD flow (Yosys with the slang front end), at 384 MHz against the slow corner, and timed in OpenROAD before placement. ``make synth`` runs it outside CI. Every unit instance of ``bnc_top`` is synthesized on its own from the same ``syn/config.mk`` and ``syn/asap7.sdc``. ``syn/units.txt`` lists the 18 instances, and both ``make synth`` and ``make pnr`` take it as their default. The two LDPC engines differ only in their ``ENGINE`` bit, and the second is the variant ``bnc_ldpc_engine.engine1``. The Results below come from runs that synthesized engine 0 only and count it twice, and ``syn/synth_report.py`` still counts engine 0 twice when a run leaves out engine 1. The whole design in one run was not attempted. The units measured add up to about 3.8 million cells, and a flat run of that size would exceed both the memory and the time this build may use. ``bnc_top`` holds nothing but its 18 unit instances and their wiring (a trial run with the units as black boxes left no standard cells), so it is not synthesized separately.

Flow
----

``syn/synth.sh`` copies ``rtl/`` and ``syn/`` to a run folder outside the repository (``/tmp/bnc_synth`` unless ``SYNTH_WORK`` names another), lints the macro build with Verilator ``-Wall`` and slang, runs the flow's ``synth`` target for each unit, up to three units at a time on one core each, and then ``syn/sta_synth.tcl`` through the flow's ``run`` target. ``syn/synth_report.py`` reads the flow's cell statistics, its list of inferred memories and the timing log of every unit and prints the tables below. It fails when a unit's cell count, area or slack is missing or cannot be parsed, and when an array of a RAM wrapper, recognized by its source file, is held in flip-flops above 4,096 bits or outside the wrapper's flip-flop branch (which catches a build without the macro define), and when a shell was not timed with its black-box abstracts (see Channel estimator). ``make synth`` also fails when the flow or the timing step of any unit failed. After a unit's synthesis the script writes a SHA-256 hash of the copied ``rtl/`` and ``syn/`` into the unit's results folder (``sources.sha256``), which ``make pnr`` compares with its own copy (see Layout). A timing-only run removes the hash when ``syn/`` has changed since the netlist was made.

A name in ``SYNTH_UNITS`` is a module name, or a module name and a variant of ``syn/config.mk`` after a dot (``bnc_chest.shell``). The variants are the parts of the channel estimator, a shell of its interval-noise module (see Channel estimator) and a shell of the scheduler (see Scheduler), and the report reads each one's figures under its full name.

==================================== ========================================================================
Setting                              Value
==================================== ========================================================================
Front end                            slang, with ``BNC_ASAP7_MACROS`` defined
``SYNTH_ARGS``                       ``-noabc -noshare`` (the flow maps the netlist with its own ABC script)
``ADDER_MAP_FILE``                   empty
ABC delay target                     ``-D 2604`` from ``clk_period`` in ``syn/asap7.sdc``, which the flow's ABC script does not use (see Delay target)
Corners                              WC (SS, 0.63 V, 100 C) for setup and BC (FF, 0.77 V, 25 C) for hold
Macros                               ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` list the nine shapes below
``SYNTH_MEMORY_MAX_BITS``            32,768
``SYNTH_HIERARCHICAL``               1 for ``bnc_chest``, ``bnc_qr``, ``bnc_rate_recovery`` and ``bnc_scheduler``, with the flow's keep size of 1,000 NAND2 equivalents, 1 with every module kept for ``bnc_scheduler.shell``, and 0 for every other unit and the estimator's shells
==================================== ========================================================================

Yosys's SAT-based resource sharing ran for more than ten minutes on the Gram unit without finishing, so it is turned off with ``-noshare``. The sine tables of the FFTs and the channel estimator are ROMs of up to 30,720 bits that become logic. The flow's memory limit is therefore set above them, and the report script applies the 4,096-bit limit to the RAM wrappers instead.

Mapping time
~~~~~~~~~~~~

A flat unit is mapped by one run of the flow's ABC speed script, whose run time grows faster than the netlist. The coarse netlist that the flow writes before mapping (``mem.json`` in the unit's results folder) shows where the size of a unit comes from.

In rate recovery most of it was wide selects. The column output took each of its 128 values from a 256-value window at the lane number plus the column offset, which the flow built as 128 selects of 256 ways, although the offset has only 16 values. Together with the 16-way bank rotation in front of it, the column output held 331,000 of the unit's 874,000 select bits (multiplexer inputs). Both steps are now log shifters of four stages, over the first word and over the offset, and the unit holds 577,000 select bits. Its combine banks and write-combining buffers are now in macros (see RAM macros).

In the QR the pipelines of the CORDIC cores, the pivot history and the diagonal files were written as arrays indexed by stage, and the flow inferred them as 26 memories with many ports (the angle pipeline of one CORDIC had 32 words with 65 read and 48 write ports). Turned back into flip-flops with address decoders, they folded away one stage per round of gate-level clean-up, which ran 47 times before ABC. The stages are now packed registers written by one process, a micro-rotation adds or subtracts with one adder and the direction as carry-in, the diagonal of R travels in a 56-tick delay line that also serves the pivot history, and a complex product of the row multipliers takes three real products. The coarse netlist went from 3,235 to 2,579 cells, from 26 to 7 memories and from 49,982 to 28,966 multiplier select bits, with every latency unchanged. The clean-up still runs 23 times, so the QR is mapped hierarchically.

The channel estimator had 49 copies of the octant sine table, each a 1024-entry ROM of 29 bits that decoded the full angle, although most FFT stages resolve only a few angles. Each table now keeps only the angles that its stage resolves, and the four layer transforms, the four replica rotations and the four ramp rotations of a lane share one table each, so the estimator holds 44,010 ROM bits in 19 tables instead of 1,455,104 bits in 49. The layer transforms of a lane run in step, so each FFT stage keeps their lanes in one delay line. That cuts the FFT stage instances from 84 to 36 and the storage in flip-flops from 93,696 to 16,896 bits, for 8 more ``fakeram7_64x256`` macros. The unit still has 393 multipliers, all at the widths of their operands.

The flat run of rate recovery before the change had not finished after 117 minutes in ABC. Rate recovery, the estimator and the QR are therefore synthesized hierarchically. Every module instance above the keep size stays a module of its own, and ABC maps each of them in a run of its own, which is much shorter than one run over the whole unit. The slang front end makes a separate module of every instance, so repeated instances are still mapped once each. No optimization crosses a kept module boundary, so cells and area can come out somewhat higher than in a flat run. The timing step links the hierarchical netlist flat, as for every other unit.

Delay target
~~~~~~~~~~~~

The flow gives ABC the clock period as its delay target (``-D``) when it finds the period in the SDC. It takes the first value of a line ``set clk_period`` or of a ``-period`` option, writes it to ``clock_period.txt`` in the unit's results folder, and adds ``-D`` to the ABC command only when that file is not empty. The SDC used to set the period in a variable named ``clock_period`` and to give ``-period $clock_period``, so the flow captured the text ``$clock_period``, which the shell expanded to nothing. ``clock_period.txt`` held an empty line, the synthesis log had no line ``Setting clock period``, and ABC ran without a delay target (checked in the logs of the back substitution's run at commit ``89f11bb``). The variable is now named ``clk_period``. ``clock_period.txt`` holds 2604, the log says ``Setting clock period to 2604``, and the ABC command ends in ``-D 2604``.

The target still changes nothing in the mapping. Yosys puts a delay target only into its own ABC scripts, and the flow's ``abc_speed.script`` is a file that ABC reads as it is, with no command that takes a target. Two runs of the flow's ``synth`` target on ``bnc_backsub_cell`` alone, one with the period and one with ``ABC_CLOCK_PERIOD_IN_PS`` set empty, wrote the same netlist byte for byte (2,428 um^2), and the back substitution's netlist after the change differs from the one before it only in the run folder named in its source attributes (see Failing paths). Every other row of Results and of the part tables below comes from a run before the SDC was changed, so ABC mapped those units without a delay target, and their figures stand for that setting until the units are run again. The back substitution's row comes from a run after the change, which passed ``-D 2604`` without effect (see Failing paths). A delay target that reaches ABC needs a change of the flow's ABC script, which has not been made.

Constraints
-----------

``syn/asap7.sdc`` defines one 2,604 ps clock on ``i_clk`` and the port budgets of the architecture (Timing between units), which every unit shares. No unit has a combinational path from an input to an output other than its reset, so a path between units starts at a register of one unit and ends at a register of the next, and the budgets of the two units cover it whole.

==================================== ======================= =====================================================
Port                                 Delay                   Meaning
==================================== ======================= =====================================================
Output, maximum                      2,204 ps                the output settles within 400 ps of the edge
Output, minimum                      -70 ps                  the output changes no earlier than 70 ps after the edge
Input other than the reset, maximum  800 ps                  350 ps of wiring and 50 ps of skew after 400 ps
Input, minimum                       20 ps                   70 ps less the skew between units
``i_rst_n``, maximum                 200 ps                  from the system's reset register
Input drive                          ``BUFx2_ASAP7_75t_R``
Output load                          10 fF
==================================== ======================= =====================================================

The reset input of a unit goes to its reset stage (``bnc_reset_stage``), whose register drives every other register of the unit, and to the handshakes of the block's ports in the units that hold them. The delays count from the clock at the clock pin of one register of the unit (``-reference_pin``), which is the clock edge itself while the clock is ideal. After clock tree synthesis the outside register is thereby clocked by the unit's own tree (see Layout). Synthesis and layout read the same file. Its one exception is ``o_ant_tready``, which must settle within 2,400 ps instead of 400 ps, because the antenna sources ignore it (interface specification, Antenna streams) and the ingress's own drop decision uses the same logic inside the unit. The reset is timed like any other path, because every register must leave reset in the same cycle. The stage's net reaches every register of the unit, so the timing before placement (``syn/sta_synth.tcl``) reports the netlist as written, then after ``buffer_ports`` and ``repair_design -pre_placement`` have buffered the ports and the high-fanout nets, and then after ``repair_timing -setup`` has sized, buffered and cloned cells on the failing paths, as the placement steps of the flow do. The third figure is a unit's result. It has no wires, so it leaves layout only the margin it shows. The timing run also counts the paths from an input other than the reset to an output, and ``syn/synth_report.py`` fails a unit that has one. It then lists every endpoint below the margin of +200 ps (see Margin) after the repair, grouped by start and end with the bit indices dropped (``bnc_group``), and the report repeats the groups.

Parts of a unit that are synthesized on their own (the estimator's bridge, layer transforms and lane shells, and the scheduler's codeword table) have their ports inside the unit, so they take the boundary budgets of ``syn/asap7_part.sdc`` (100 ps on each side, as if a register sat outside every port), and the black boxes of a shell are modelled with the same budgets. Paths between the parts of a unit therefore stay timed in halves, as before.

The paths that the budgets cover at the block's own ports are those of the units that own the ports: the antenna inputs and ``o_ant_tready`` (ingress), the AXI4-Lite port and the interrupts (host) and the AXI4 master (DMA). The register outside such a port belongs to the system, which must meet the same budgets.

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
``u_channel_ring.u_noise`` (noise bank)                       1     ``fakeregfile_128x64`` 13
``u_qr.g_row_ram[*].u_ram``                                   4     ``fakeregfile_64x64``  6
``u_backsub.u_out_ram``                                       1     ``fakeregfile_32x46``  28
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
``u_soft_store.g_bank[*].g_group[0:5].u_bank`` (8192 x 22)     24    ``fakeram7_2048x39``   4
``u_soft_store.g_bank[*].g_group[6].u_bank`` (2048 x 22)       4     ``fakeram7_2048x39``   1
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

The tables give the figures of ``make synth`` for every unit of this revision, with the port budgets of Constraints. The units were run alone or in groups with ``SYNTH_UNITS``, each from the commit named in its row, whose sources of the unit are those of this revision (later commits change other units, testbenches, documents, or only the unit's assertions, which synthesis drops), except where Results says otherwise. The runs went side by side on a machine whose load stood between 7 and 15 on eight cores, so synthesis time says little about the unit. The rows of units whose sources did not change in this revision come from earlier runs, timed again with the present budgets and timing script. Cells include the macros, and the area includes the macro area. Slack is the worst setup slack at the slow corner after buffering and after the setup repair (see Constraints), with no wire parasitics, and the failing endpoints are counted after the repair. Hold slack is at the fast corner after the repair, with ideal clocks and without the hold buffers that layout inserts. Every unit's timing log counts no path from an input other than the reset to an output (``bnc_feedthrough 0``).

===================== ====== ======= =========== ====== ==================== ==================== ================= ============= ============== ===========
Unit                  Copies Cells   Area (um^2) Macros Slack, buffered (ps) Slack, repaired (ps) Failing endpoints Hold, BC (ps) Synthesis time Commit
===================== ====== ======= =========== ====== ==================== ==================== ================= ============= ============== ===========
``bnc_channel_ring``  1      26,673  63,402      221    +242.2               +242.2               0                 -1.3          4:20           ``23671ac``
``bnc_symbol_store``  1      13,262  216,651     64     +242.1               +242.1               0                 -1.1          2:00           ``23671ac``
``bnc_qr``            1      488,190 66,320      24     +216.3               +216.3               0                 -1.2          34:10          ``65766dc``
``bnc_detector``      1      200,663 104,580     120    +215.6               +215.6               0                 -1.8          16:12          ``920787e``
``bnc_soft_store``    1      12,365  337,054     100    +217.5               +217.5               0                 -1.2          0:25           ``2d33d5e``
``bnc_backsub``       1      419,697 55,606      28     +167.0               +167.0               0                 +10.3         24:25          ``4aad5f9``
``bnc_ingress``       1      137,798 52,759      26     +220.9               +220.9               0                 -1.8          6:14           ``2d33d5e``
``bnc_dma``           1      23,726  2,859       0      +50.5                +50.5                0                 -1.8          0:40           ``cad9857``
``bnc_weight_ring``   1      55,183  199,726     70     +209.3               +209.3               0                 -1.2          3:30           ``37ba7ae``
``bnc_gram``          1      117,321 16,067      2      +216.3               +216.3               0                 -1.8          10:12          ``65766dc``
``bnc_ldpc_engine``   2      247,090 83,663      172    +210.0               +210.0               0                 -1.8          6:16           ``7d42c01``
``bnc_demapper``      1      120,462 16,077      0      +216.3               +216.3               0                 -1.2          8:48           ``2d33d5e``
``bnc_host``          1      75,950  10,389      12     +46.4                +46.4                0                 -1.8          3:09           ``cad9857``
``bnc_remapper``      1      70,342  20,988      8      +212.7               +212.7               0                 -1.3          3:32           ``2d33d5e``
``bnc_rate_recovery`` 1      308,168 151,663     204    +206.9               +206.9               0                 -1.8          11:02          ``5adc749``
===================== ====== ======= =========== ====== ==================== ==================== ================= ============= ============== ===========

``make synth`` was not run again on this revision. The soft store's write-group decode of this revision is not in its row, and its layout runs synthesized it again (Layout results). The channel estimator and the scheduler are synthesized in parts, as before (see Channel estimator and Scheduler), and their parts are timed with the part budgets of ``syn/asap7_part.sdc``, except the shells ``bnc_chest.shell`` and ``bnc_scheduler.shell``, whose ports are the units' ports and take the unit budgets. The bridge and the layer transforms are instantiated once in each lane:

========================= ====== ======= =========== ====== ==================== ==================== ================= ============= ============== ===========
Part                      Copies Cells   Area (um^2) Macros Slack, buffered (ps) Slack, repaired (ps) Failing endpoints Hold, BC (ps) Synthesis time Commit
========================= ====== ======= =========== ====== ==================== ==================== ================= ============= ============== ===========
``bnc_chest_lane.shell1`` 1      132,500 20,289      4      +302.0               +302.0               0                 +12.3         24:33          ``23671ac``
``bnc_chest.shell``       1      69,732  42,443      122    +219.1               +219.1               0                 -30.0         5:48           ``d6168f8``
``bnc_cw_table``          1      160,870 18,154      0      +1084.3              +1084.3              0                 +51.6         25:32          ``d6168f8``
``bnc_scheduler.shell``   1      329,218 38,422      4      +205.2               +205.2               0                 -27.1         12:53          ``5f02af5``
``bnc_chest_bridge``      2      137,551 17,491      0      +338.4               +338.4               0                 +24.0         28:12          ``77810a7``
``bnc_chest_lane.shell0`` 1      134,729 20,584      4      +307.3               +307.3               0                 +11.4         19:00          ``77810a7``
``bnc_chest_layers``      2      262,048 48,266      28     +263.8               +263.8               0                 +11.1         56:16          ``77810a7``
========================= ====== ======= =========== ====== ==================== ==================== ================= ============= ============== ===========

The units and parts hold 4,190,227 cells, 1,752,873 um^2 and 1,413 macros, the LDPC engine, the bridge and the layer transforms counted twice.

Every unit meets its port budgets after the repair, with no failing endpoint. A unit whose outputs leave registers with nothing after them reaches about +210 to +220 ps, because the register's clock-to-output delay (about 100 ps at the slow corner) and the output buffer of ``buffer_ports`` (about 60 ps) take the rest of the 400 ps. A gate after the register, even one driven by a port reset copy with a few loads, leaves about +180 ps at best. Three units stay below the margin of +200 ps (see Margin):

* the host (+46.4 ps) and the DMA (+50.5 ps), only on the block's own handshake outputs, which are gated by ``i_rst_n`` itself because the interface specification (Clock and reset) holds them low from the first cycle of a reset. Such a path starts at the reset's arrival at 200 ps and must settle by 400 ps, so it cannot reach the margin. Their outputs to other units are above +200 ps. They take ``i_rst_n`` into their registers through a kept buffer (``bnc_reset_copy``), so that the reset input itself drives only the port gates and the reset stages, because a buffer that ABC placed on the shared net had taken the port gates' margin;
* the back substitution (+167.0 ps), on the products of a cell's r x from a boundary cell's x (``u_b1.o_x`` to ``u_c01.ri_xi_r``), an operand register with many loads of the kind described under Failing paths. Three runs of this revision each left one such multiply below the margin, a different one each time (+193.0 ps and +173.2 ps in the other two).

The handshake outputs that pass the margin leave registers of their own whose next state also takes ``i_rst_n`` (the detector, QR and Gram unit, for example), which keeps the cycles of a gate by the reset copy (architecture, Timing between units). The scheduler's shell reached +205.2 ps, with its grant closing a job on the registered release flag and the per-job page report formed from registers. Rate recovery and the scheduler's shell reached the margin that way as well. In several runs Yosys merged a register with a copy that had the same inputs, unless both carried the keep attribute and sometimes even then, so a copy made for a port has to be checked in the netlist.

Failing paths
~~~~~~~~~~~~~

This subsection and the ones that follow up to Layout give figures of earlier revisions, each with the commit it came from, under the former budgets of 100 ps at every port, and none of them has been measured again with the present budgets.

The scheduler failed setup after buffering in the run of its sources before the round robin's commit input was added, at 548 endpoints, at worst -996 ps and -197 ns in total. Every listed path started at the frame table's ``ring_next_r``, the slot that the next data symbol will take, and ended at the quota holds of ``bnc_pass_control`` (``user_held_r``). In one cycle the table formed each record's slot distance from ``ring_next_r``, the commit step compared the distance of the committing job's record with the pass's bound and catch-up charge, selected the job through a 512-way read of the codeword table, and the result decided whether the grant's pages entered the hold of its user, which adds up to four other changes for each of the 16 users. The RTL now cuts that path in three places (Control units, Passes beyond the first and Release and slot reuse). Each record's distance is a register, loaded from the data symbol's event in the same cycle as ``ring_next_r``. Each job's two slot tests are registered, and the commit step waits four cycles after a data symbol instead of three. The chosen codeword's job and user are registered when it is found, and the grant's pages are added as a select between two sums formed without it. ``make unit-scheduler``, ``make formal-ci`` and the top-level tests ``top_slot_reuse``, ``top_slot_reuse_short``, ``top_quota_admission``, ``top_fair_short``, ``top_release``, ``top_small`` and ``top_abort_publish_m2`` pass with the change. The scheduler's parts from this revision's sources have no failing endpoint, and the worst path after buffering has +379 ps (see Scheduler).

In the runs before this revision, the back substitution was the only unit with failing setup endpoints after buffering, 17 of them, at worst -76 ps and -512 ps in total. They lie in two multiplies whose operand register drives many loads, so that about 300 ps of the path is the buffer tree of the operand: W times H for G in ``bnc_backsub_post`` (-76 ps, ``g_w_r`` to ``g_product_im_r``), the row of r x in ``bnc_backsub_cell`` from the boundary cell's x (-74 ps, ``u_b3.o_x`` to ``u_c03.ri_xr_r``), and one noise square of the post (-25 ps). Each of these multiplies now forms two registered products over the halves of one operand, each about half as deep, and the next stage, which already adds, joins them. The noise square gained a joining stage in four spare ticks of its path. Every latency is unchanged and the results are bit-exact (``make unit-weights_backsub``, ``make unit-weights_chain``, ``top_small``, ``top_corner_zero_element``, ``top_corner_dead_antenna``), and a run after that change had +249 ps after buffering with no failing endpoint. That run was made before later changes of the flow and the file lists, and it did not match the run of the same RTL at commit ``89f11bb``, which gives the figures below.

The run at commit ``89f11bb`` fails setup after buffering at 6 endpoints, at worst -172 ps and -490 ps in total. Five of them are bits 50 to 54 of one cell's real sum (``u_c12.rr_xr_r`` to ``u_c12.sum_re_r``, at worst -172 ps), and the sixth is a noise square of the post (``u_post.noise_row_r`` to ``u_post.half_square_r``, -7 ps). The sums of ``u_c01`` (+57 ps), ``u_c23`` (+60 ps) and ``u_c02`` (+109 ps) pass but stay below the margin of +200 ps (see Margin). In its sum cycle a cell added five 55-bit terms, p shifted by the 21 fraction bits of r and the four half products of r x, two of them shifted by 14 bits. The failing path has +118 ps on the netlist. After buffering it runs through 65 cells, 16 of them buffers, and has lost 290 ps. The same RTL synthesized as a unit of its own (``bnc_backsub_cell``, same flow and SDC) has +1272 ps at the sum registers on the netlist (read with one timing query that is not kept as a make target), so the depth in the unit is not set by the arithmetic. It points to ABC's area recovery, which in a flat unit can slow every path up to the delay of the unit's worst one.

The cell now reduces its five terms to a sum and a carry vector by three levels of full adders, and the sum cycle resolves only the carry out of the 21 fraction bits. The rounding half and the ones that complete the negated terms are placed in the clear low bits of the shifted p. The round cycle adds the upper 34 bits of the two vectors and that carry, and then saturates as before. The post's noise square is formed from h^2, l^2 and hl, where h and l are the upper and lower halves of x, instead of x times each half. Each product is at most 15 by 15 bits instead of 28 by 15. h^2 and l^2 share one register word, and the next stage adds 2hl to it as it joined the two products before. With the change the cell alone has +1360 ps at the sum registers on the netlist. Every latency is unchanged.

The change was compared with the former RTL by two Verilator testbenches, which are not kept as make targets. One drove the former and the new cell with the same 4 million input sets, random and at the extremes of every input, and found no difference. With the folded constant of the real sum off by one it found one. The other compared the new noise square with the former one and with x^2 for 3 million values of x. A Yosys SAT proof of the two cells over six cycles was stopped after 12 minutes without a result. ``make lint``, ``make elab``, ``make unit-weights_backsub``, ``make unit-weights_chain`` and ``top_small`` pass, and ``top_small`` writes the same completion, at cycle 12,965, and the same pass log, write log and buffer report as at the commit before the change.

The back substitution was synthesized with ``make synth`` and ``SYNTH_UNITS`` set to ``bnc_backsub`` at three commits: before the SDC change, after it, and after the change of the cell and the post. The second and third ran at the same time, each on one core. The first two wrote the same netlist apart from the run folder named in its source attributes, so the delay target changed nothing there either.

=================== ========== ======== ======= =========== =================== ==================== ================= ========= ============= ==============
Commit              Cell sum   ABC -D   Cells   Area (um^2) Slack, netlist (ps) Slack, buffered (ps) Failing endpoints TNS (ps)  Hold, BC (ps) Synthesis time
=================== ========== ======== ======= =========== =================== ==================== ================= ========= ============= ==============
``89f11bb``         five terms none     419,368 55,264      +118                -172                 6                 -490      +12           51:29
``2e678bb``         five terms 2604     419,368 55,264      +118                -172                 6                 -490      +12           1:15:10
``258beab``         carry-save 2604     412,622 54,563      +426                +149                 0                 0         +12           1:01:36
=================== ========== ======== ======= =========== =================== ==================== ================= ========= ============= ==============

With the change the unit has no failing endpoint, and no path into a cell sum or the noise square is among the 40 worst after buffering. Four endpoints stay below +200 ps after buffering, so the unit still misses the margin: the boundary cell's products from the phase counter (``phase_r`` to ``u_b3.product_im_r`` and ``u_b3.product_re_r``, +149 ps, +165 ps and +190 ps) and one product of W times H in the post (``u_post.g_w_r`` to ``u_post.g_product_re_r``, +192 ps). These paths have not been changed.

Four units have negative slack on the netlist, all on unbuffered nets to many loads that buffering repairs. In the channel ring the low write address bit selects the half-word mask of the 208 fakeregfile macros of its banks through one net of 13,312 pins, as read in the run before the noise bank was added (+2014 ps after buffering in this revision's run). In the soft store the read slot input drives the address of all 100 macros (-1099 ps, and +1841 ps after buffering). In rate recovery 7,377 endpoints fail on the netlist, at worst -1301 ps from the codeword number that the flush stage reports to the per-codeword flags of the loader (``reported_r``), and 5,052 of them from the gather stage's beat register to the prefetch of its record queue (+445 ps after buffering, from the gather stage's job register into the record queue).

Margin
~~~~~~

Every unit's worst setup slack at the slow corner after the setup repair must be at least +200 ps, so that layout can close with wire delay and clock skew. The units that miss it in this revision are listed under Results, and the rest of this subsection gives earlier runs.

The Gram unit had +85 ps, from its exponent register to the normalized off-diagonal elements of A. The exponent's six bits set the shift of 16 elements of A, of sigma^2 and of 32 elements of H through the scaling function, which works on 64-bit values with a 32-bit shift amount and checks a left shift for overflow by shifting back. Each exponent bit therefore reached thousands of multiplexer inputs, and buffering took about 400 ps of the path. The shifts of A (``MANT_FRAC`` - 2m) and of H (``MANT_FRAC`` - m) are now formed from the leading-zero count and registered beside the exponent in the same cycle, and A and H are normalized by shifters as narrow as their ranges. The exponent m lies between -4 and 17, so A is shifted by -13 to 29 bits and H by 4 to 25. A left shift takes its saturation from the bits of the value above the result, and a right shift adds the rounding bit to the shifted value. The H pass registers its shift in the cycle before its normalization in the same way. sigma^2 keeps the former scaling. Every latency is unchanged. Bit-exactness was checked in three ways: a Yosys SAT proof showed the new functions equal to the former one for every 35-bit value and every shift in range (run once, not kept as a make target), and ``make unit-weights_chain`` (which compares A, H^H and the H pass with the model bit for bit) and the top-level test ``top_small`` pass. That run gave 112,499 cells instead of 173,414 and +545 ps instead of +490 ps on the netlist. After buffering the normalization paths had between +468 ps (sigma^2) and +903 ps (off-diagonal elements of A), read by hand from the netlist of that run, after ``repair_design``, with one timing query per register group.

The worst path of that run after buffering was the accumulator of the multiply-accumulate lanes, at +191 ps from ``product_step_r`` to ``acc_im_r``. Each lane added into one of two entries, which ``product_step_r`` chose for the read, the clear and the write of the sum, so one of its bits drove about 1,050 selects and enables, and ``repair_design`` placed about 1.9 ns of buffers in front of the adder. Each lane now keeps one running sum, which is cleared behind its adder in the cycle that completes an entry. The completed sums are registered straight into A, entries 0 to 4 and entries 5 to 9 each in the cycle that completes them, so the clear and the write enables reach register inputs only, and the stage that copied the accumulators into A is gone. A run with this change alone gave +203 ps after buffering, on the three-input addition of the running sum (``product_re_a_r`` to ``partial_re_r``), and +251 ps from the diagonal of A to ``total_r``. The two real products of each complex product are therefore added in a register stage of their own (``term_re_r`` and ``term_im_r``), and the largest diagonal element, which is complete three cycles before ``total_r`` takes it, is found over two free-running register stages. The operand selection of the multipliers reads a step counter of its own instead of the phase counter minus three. Every latency at the ports is unchanged. ``make unit-weights_chain`` measures 521 cycles from the first channel read to the first weight write and 8.000 cycles per subcarrier, as before, and compares A, H^H and the H pass with the model bit for bit. ``top_small``, ``top_corner_dead_antenna`` and ``top_corner_zero_element`` pass, and ``top_small`` reports its completion in the same cycle as before the change.

The run of the Gram unit after that change had +349 ps after buffering, from ``step_r`` through the operand selection and a 16 x 16 multiply to ``product_re_a_r``. Every endpoint other than the product registers has at least +537 ps, the accumulator paths included.

The detector's data-slot guard forms the ring-read valid in the cycle of the read, from a 16-to-1 selection of the slot marks and a compare of sequence numbers, in the pass (``bnc_detect_pass``) and in the sweep (``bnc_detect_sequencer``). The detector's run in Results contains the guard, and its worst path (+427 ps) lies elsewhere, from the datapath's ``half_r`` to its cancellation products (``cancel_ri_r``). Before that run finished, both modules were synthesized alone from the same ``syn/config.mk`` and ``syn/asap7.sdc``, so their ports carry the 100 ps budgets of a unit, and the figures below are those of the sub-blocks, not of the detector. The guard paths were read by hand from each netlist after ``repair_design``.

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

A shell is timed with an abstract in place of each black box. The flow cannot time the netlist as Yosys writes it, because OpenSTA's Verilog reader rejects the parameter list on a black-box instance and the flow's database needs a LEF master for every instance. For a variant with ``SYNTH_BLACKBOXES``, ``syn/config.mk`` therefore adds a step between the netlist and the database. ``syn/blackbox_abstract.py`` reads the black-box instances from the flow's coarse netlist (``mem.json``), with their parameters and the direction and width of every port, and gives each module and parameter set a cell of its own (``bnc_chest_lane_abstract0`` and ``bnc_chest_lane_abstract1`` for the two lanes). It renames the instances in ``1_2_yosys.v`` to these cells and drops their parameter lists, which changes no logic, and writes a LEF macro and a Liberty cell for each into the run folder (``objects/asap7/bancroft/<variant>/abstract``). The abstracts are generated at run time and are not part of the repository. ``syn/config.mk`` adds the LEF file to ``ADDITIONAL_LEFS`` and the Liberty files to the libraries of the two corners. Synthesis reads neither, so the synthesized netlist is exactly that of a run without them.

The Liberty cell models a black box as a unit of its own behind the part budgets of ``syn/asap7_part.sdc`` (see Constraints), whose four delays the script reads from that file:

==================== =================================================== ============= =============
Abstract pin         Model                                               WC            BC
==================== =================================================== ============= =============
Black-box input      D pin of a register clocked by ``i_clk``, 0.5 fF    setup 100 ps, setup 100 ps,
                                                                         hold 0 ps     hold 0 ps
Black-box output     Q pin of a register, delay from ``i_clk``           100 ps        20 ps
``i_clk``            clock pin, 0.5 fF
==================== =================================================== ============= =============

The setup time is the maximum output delay and the hold time the negated minimum output delay. The clock-to-output delay is the maximum input delay in the slow-corner file and the minimum input delay in the fast-corner file. A path from the shell into a black box must therefore arrive 100 ps before the clock edge, and a path out of it starts 100 ps after the edge, as at the ports of a unit. The other half of each such path lies inside the black box and is timed in the black box's own run against the same budget. An abstract output drives its load with a fixed delay and zero transition, as an input port does without a driving cell, so a black-box output with many loads is buffered and timed as an input port of a unit would be. The LEF macro carries the pins and nothing that timing before placement reads.

Slang declares a black box once, with the port widths of its first instance, and Yosys resizes the ports of any instance with other widths to match. That would change the netlist, so the script fails when a synthesis log reports a resized port on a black-box instance. None of the estimator's shells has one, as both lanes have the same ports. The script also fails when a listed black box has no instance, a port has no direction, or the SDC lacks one of its delays. A resize line added to a copy of a log, a black box with no instance and an SDC without its maximum output delay each made it fail, and a second run on a renamed netlist left the netlist unchanged. ``syn/synth_report.py`` fails when a shell's timing log does not count exactly the abstract instances listed for it, or lists no path into or out of them, and it prints the three worst paths each way. On a copy of the interval-noise run folder below, the report failed on each of these cuts: a hold figure, a slack made unreadable, the abstract count or a wrong count, the paths into the black box, the abstract listing, a whole timing log, and a netlist slack of a unit without black boxes.

The step was first run on the per-interval noise path (``make synth`` with ``SYNTH_UNITS`` set to the three runs below, from this revision's sources), as ``bnc_chest_interval_noise.shell`` with its divider (``bnc_chest_noise``) as a black box, next to runs of the whole module and of the divider as units:

================================== ====== =========== ====== =================== ==================== =============
Run                                Cells  Area (um^2) Macros Slack, netlist (ps) Slack, buffered (ps) Hold, BC (ps)
================================== ====== =========== ====== =================== ==================== =============
``bnc_chest_interval_noise``       12,985 2,180       2      +1824               +1709                +12
``bnc_chest_interval_noise.shell`` 11,749 2,004       2      +1807               +1706                +12
``bnc_chest_noise``                1,229  177         0      +1985               +1910                +36
================================== ====== =========== ====== =================== ==================== =============

The shell and the divider add up to 12,978 cells against 12,985 for the whole module, and the shell's worst slack is within 4 ps of the module's. The module's worst path is the 80-bit interval sum (``stage_first_r`` to ``total_r``) and the divider's is its remainder step (``divisor_r`` to ``remainder_r``). In the shell the paths into and out of the divider have +2169 ps and +2232 ps after buffering.

========================= ========= ========= =========== ====== =================== ==================== ============= ============== =======
Part                      Instances Cells     Area (um^2) Macros Slack, netlist (ps) Slack, buffered (ps) Hold, BC (ps) Synthesis time Sources
========================= ========= ========= =========== ====== =================== ==================== ============= ============== =======
``bnc_chest_bridge``      2         137,551   17,491      0      +549                +338                 +12           19:48          current
``bnc_chest_layers``      2         262,048   48,266      28     -8223               +264                 -30           2:55:24        current
``bnc_chest_lane.shell0`` 1         130,669   20,149      4      +574                +260                 +11           11:41          current
``bnc_chest_lane.shell1`` 1         126,332   19,707      4      +567                +335                 +12           12:12          current
``bnc_chest.shell``       1         69,408    42,393      122    -29560              +826                 -30           5:29           current
Estimator                           1,125,607 213,763     186
========================= ========= ========= =========== ====== =================== ==================== ============= ============== =======

The bridge and layer runs are hierarchical, the shells flat. The bridge row comes from a run after its step fractions were given a registered set (below), and its worst path is now in the coefficient arithmetic of the preparation (``v1_r`` to ``coef_r``). The lane shells and the estimator shell read the bridge only inside black boxes, so that change leaves their netlists as they were, and their runs from this revision gave the same figures as the runs before it. The layer transforms' netlist slack comes from unbuffered nets with many loads and is +264 ps after buffering, from the ramp rotation's ``first_r`` into its first product register (``re_first_r``). The former run, from sources before the last changes of the estimator, had +442 ps in the twiddle rotation of FFT stage 6. The lane shells hold the inverse FFT, the tap window, the deficit table, the tag queue and the lane's sequencing, and ``LANE`` 1 is smaller because only lane 0 weighs its blocks' noise. The estimator shell's 122 macros are the despread and end-value stores and the interval sums (``fakeregfile_128x64``). It has 12,990 more cells than in the former run, about the size of the interval-noise module (12,985 cells as a unit), which has entered it since.

The shell rows were timed with their abstracts, on copies of their run folders, by the flow's ``synth`` target (which ran only the abstract step and the database) and ``syn/sta_synth.tcl``:

============================ ===================================================================== ==============
Shell                        Worst path after buffering                                            Slack (ps)
============================ ===================================================================== ==============
``bnc_chest_lane.shell0``    frame select of the sequencing (``seq_frame_r``, named                +260
                             ``o_busy_frame`` in the netlist) through the frame's configuration
                             to the prepared interval (``prepared_r``: tap-window width, noise
                             bounds and bin phase)
``bnc_chest_lane.shell0``    into a black box: ``stream_set_r`` to the bridge's ``i_bridge``       +1133
``bnc_chest_lane.shell0``    out of a black box: the bridge's ``o_fill`` to the first stage of     +1267
                             the inverse FFT
``bnc_chest_lane.shell1``    frame select of the sequencing to ``prepared_r``, as in lane 0        +335
``bnc_chest_lane.shell1``    into a black box: ``stream_set_r`` to the bridge's ``i_bridge``       +1102
``bnc_chest_lane.shell1``    out of a black box: the bridge's ``o_fill`` to the first stage of     +1214
                             the inverse FFT
``bnc_chest.shell``          despread of the input stage (``re_r`` to ``re_first_r``)              +826
``bnc_chest.shell``          into a black box: ``arrived_r`` to lane 0's ``i_arrived``             +2371
``bnc_chest.shell``          out of a black box: lane 0's ``o_noise_energy`` to the noise sum      +878
                             (``energy_r``)
============================ ===================================================================== ==============

Every shell meets the +200 ps target after buffering. Lane 0's worst endpoints have +574 ps on the unbuffered netlist, so about 300 ps of the path is the buffering of nets with many loads. The estimator shell's netlist slack comes from the interval table's offset register, which reaches the write masks of the end-value store macros before the nets with many loads are buffered. Its hold slack of -30 ps is lane 0's despread read address, 20 ps after the edge at the fast corner, into the read address of a despread macro (50 ps hold time), which is the same port-to-macro case as in the other units (see Margin).

The budget holds only where a black box's outputs come from registers and its inputs reach registers without much logic. The lane breaks that rule at its despread read port: the read, select and address are chosen, and the address added, in the cycle of the stream start (``o_despread_addr`` has +1015 ps inside lane 0's shell, where a registered output has about +2400 ps). For lane 0 the two halves of every path across the lane's ports were therefore added up, once, from the slack at each port after buffering in ``bnc_chest_lane.shell0`` and at the matching abstract pin in ``bnc_chest.shell``. Since each half was given the other's 100 ps budget, the whole path has the sum of the two slacks less 2,404 ps. The worst sums are +856 ps (the noise energy, registered in the lane) and +877 ps (the despread address), so no path across lane 0's ports falls below +200 ps. This was read by hand with one timing query per pin (88 bits of ``i_frames`` that the lane does not use have no path) and is not part of ``make synth``.

Each lane's bridge was added up in the same way, from the bridge's own run in the table and the bridge's abstract pins in the lane's shell, after buffering in both runs. The lane decides its stream start in the cycle, from ``ready_r``, ``stream_set_r`` and the window reservation (``reserved_r`` plus the prepared width against the window), and the start selects the set at the bridge's ``i_set``. The bridge registers that set at the block's start (``block_set_r``) and reads the step fractions (``recip_r``) for the step adder (``t_r``) with the registered copy. A block's bridge samples begin a cycle after its start and keep its set, which an assertion checks for every bridge sample, so the fills are unchanged. Before this change the set went on from ``i_set`` through the selection of ``recip_r`` into the adder, with +1273 ps at ``i_set`` in the bridge's run, and the path had +140 ps across lane 0's bridge and +144 ps across lane 1's, below the +200 ps target. ``i_set`` now reaches registers only. Every latency is unchanged. The estimator's unit tests compare every estimate with the model bit for bit, and ``front_chest``, ``front_chest_boundary``, ``front_chest_isolation``, ``front_chest_layers``, ``front_chest_noise``, ``front_chest_sizes`` and ``front_chest_spread_n64`` pass with the change, as do ``top_small`` and ``top_iso_pilot_root``. ``front_chest_spread`` fails on the same three intervals and figures as before (see the README's known issues).

The table gives the worst setup slack through each pin of the bridge after buffering, in the bridge's run and in each lane's shell, and each sum is the two slacks less 2,404 ps.

==================== =============== ================= ================= ================ ================
Bridge pin           Bridge run (ps) Lane 0 shell (ps) Lane 1 shell (ps) Sum, lane 0 (ps) Sum, lane 1 (ps)
==================== =============== ================= ================= ================ ================
``i_set``            +2400           +1271             +1275             +1267            +1271
``i_class``          +1275           +1540             +1576             +411             +447
``i_valid``          +2202           +1330             +1285             +1128            +1083
``i_start``          +2202           +1263             +1313             +1061            +1111
``i_bridge``         +2262           +1133             +1102             +991             +960
``i_end_data``       +485            +2240             +2240             +321             +321
``i_prep_start``     +2241           +1593             +1810             +1430            +1648
``i_prep_set``       +2436           +2370             +2370             +2402            +2401
``i_prep_slot``      +2440           +2368             +2367             +2404            +2404
``i_prep_length``    +1814           +2402             +2403             +1812            +1813
``i_prep_log2_size`` +1865           +2369             +2368             +1830            +1829
``o_fill``           +2406           +1267             +1214             +1269            +1216
``o_end_addr``       +1656           +2404             +2404             +1656            +1656
``o_end_read``       +2405           +2404             +2404             +2405            +2405
``o_prep_busy``      +2405           +2117             +2045             +2118            +2046
``o_prep_done``      +2405           +2390             +2390             +2392            +2392
==================== =============== ================= ================= ================ ================

The worst sums are the end-value read data into the bridge's end sums (``running_r``, +321 ps in both lanes) and the bridge's class, through the selection of ``t_r`` and ``recip_r`` into the step adder (+411 ps in lane 0 and +447 ps in lane 1). With the bridge's run before the change they had +350 ps and +454 ps in lane 0. Every figure in the table was read by hand with one timing query per pin in the run folders of ``make synth`` and is not part of ``make synth``. The ports of the layer transforms were not added up, so a path across them is known only to meet the budget on each side. The bridge's end-value read address is formed from ``slot_r`` and the read position without a register, and it leaves the lane without one, as does the read enable, so their paths run on into the estimator shell. The read data come from the end-value store's output register there. These paths were added up across both boundaries, as the three slacks (the bridge's pin, the lane shell and the lane's abstract pin in ``bnc_chest.shell``) less 4,808 ps: the read address has +1527 ps in lane 0 and +1479 ps in lane 1, the read enable +2236 ps and +2241 ps, and the read data +320 ps in both lanes.

The sum is 1,125,607 cells and 213,763 um^2, with 186 macros. It leaves out the optimization across the black-box boundaries that a whole run would make, and it times the paths through them in two halves against the port budget (see above). The estimator's logic (393 multipliers for two lanes) has not been reduced.

Scheduler
~~~~~~~~~

A run of the whole scheduler does not fit the time this build may use (the last one took 3 hours 21 minutes, see Not finished), so the scheduler is synthesized in two parts, each from the same ``syn/config.mk`` and ``syn/asap7.sdc``, and the parts are added up. ``bnc_cw_table`` is the codeword table, whose 512 entries are registers, as a unit. The scheduler sets none of its parameters, so its run builds exactly the scheduler's instance. ``bnc_scheduler.shell`` is the scheduler with the codeword table as a black box, timed with the table's abstract as the estimator's shells are (see Channel estimator). A flat run of the shell reached ABC with 357,761 gates in one netlist, almost three times the codeword table's 127,190, and was stopped there. The shell therefore keeps every module (``SYNTH_HIERARCHICAL`` 1 with no keep size, so the black box needs no cost), and ABC maps each module in a run of its own. No optimization crosses a kept module, as in the hierarchical units. The timing step links the shell flat and finds the abstract inside ``u_pass_control``. Both runs are ``make synth`` with ``SYNTH_UNITS`` set to the part, from this revision's sources. The codeword table's run read its sources before the last changes to the frame table, the pass selection and control and the frame records, none of which it contains, and its own sources have not changed since. The shell was run again after those changes.

======================= ========= ======= =========== ====== =================== ==================== ============= ============== =======
Part                    Instances Cells   Area (um^2) Macros Slack, netlist (ps) Slack, buffered (ps) Hold, BC (ps) Synthesis time Sources
======================= ========= ======= =========== ====== =================== ==================== ============= ============== =======
``bnc_cw_table``        1         160,870 18,154      0      +1385               +1185                +43           37:34          current
``bnc_scheduler.shell`` 1         321,476 37,571      4      +338                +379                 -30           27:02          current
Scheduler                         482,346 55,725      4
======================= ========= ======= =========== ====== =================== ==================== ============= ============== =======

Neither part has a failing endpoint. The shell's four macros are the job parameter RAM of the dispatcher (``fakeregfile_32x46``), and its hold slack of -30 ps is the path from the ``i_job`` port, 20 ps after the edge at the fast corner, to that RAM's write data (50 ps hold time), the port-to-macro case of the other units (see Margin).

======================= ============================================================================ ==========
Part                    Worst path after buffering                                                   Slack (ps)
======================= ============================================================================ ==========
``bnc_scheduler.shell`` a job table register (``o_jobs``) through the job's open flags and the       +379
                        commit into the quota holds (``user_held_r``), the former failing path
``bnc_scheduler.shell`` a decode result's valid (``i_result_valid``) into the quota holds            +403
``bnc_scheduler.shell`` a frame record's sweep count (``records_r``, swept against expected)         +417
                        through the job's sweeping flag and the user's reserve of 2 n_max into
                        the user's quota room (``room_r``)
``bnc_scheduler.shell`` into the black box: the commit to the table's ``i_grant_valid``              +1028
``bnc_scheduler.shell`` out of the black box: ``o_wait_extra`` through the commit step into          +1241
                        the quota holds
``bnc_cw_table``        a decode result's codeword number (``i_result``) through the reads of        +1185
                        the codeword's CRC, flip, pass count and job to the end of its pass
                        (``o_end_final``)
======================= ============================================================================ ==========

The table's outputs are registers, except ``o_end_valid``, ``o_end_job``, ``o_end_final``, ``o_ready_pass``, ``o_grant_pass`` and ``o_result_pass``, which it forms in the cycle from its inputs through 512-way reads. The port budget therefore does not hold for them, and the halves of every path across the table's ports were added up from the slack after buffering at each port in ``bnc_cw_table`` and at the matching abstract pin in ``bnc_scheduler.shell``. A path into or out of a register of the table has the sum of its two slacks less 2,404 ps. A path through a combinational port has the sum of the slack into the input pin in the shell, the slack from the input to the output port in the table and the slack out of the output pin in the shell, less 4,808 ps. The worst path into a register of the table is the commit at +476 ps (``i_grant_valid``, +901 ps in the shell and +1979 ps in the table), and the worst path out of one is ``o_wait_extra`` at +1259 ps.

Paths through the table miss the +200 ps target. In the shell run before the frame-record changes, 22 pairs of an input bit and an ``o_end_final`` bit fell below it, at worst +106 ps from ``i_result[17]``, a bit of the decode result's codeword number, and from +120 ps from the job stop flags (``i_stopping``). The frame-record changes made the stop flags slower into the table, and in the shell run of this revision's sources 34 pairs fall below it, all ending at ``o_end_final`` and from there at the final counts of ``bnc_job_account`` (+1620 ps out of ``o_end_final[0]`` in the shell): the 32 stop flags, decided in the cycle from the frame events at the scheduler's ports (+1337 to +1396 ps into the table in the shell), give +40 ps at worst (``i_stopping[7]``, +1354 ps in the shell and +1874 ps to ``o_end_final[0]`` in the table), and ``i_result[17]`` and ``i_result[18]`` give +158 ps and +167 ps through the table's reads. The pass-end valid (``o_end_valid``) has +434 ps and more. These sums were read by hand with one timing query per input bit and output group in the codeword table's run and per pin in the shell's run, after buffering, and are not part of ``make synth``. Cutting the path would register the pass end or the stop flags, which moves the cycle in which a publish report counts as not flipped (Control units, Passes beyond the first), and that has not been done.

The sum is 482,346 cells and 55,725 um^2, with 4 macros. It leaves out the optimization across the black box that a whole run would make, and it times the paths through the table in halves against the port budget.

Not finished
~~~~~~~~~~~~

The channel estimator has no figures from a run of the whole unit, only the sum of its parts (see Channel estimator). Before its tables were cut, a flat run stopped after 72 minutes in ABC, a second one was ended by the machine's out-of-memory handler at 5.1 GB, and a hierarchical run was ended after two hours in ABC. A hierarchical run of the reduced unit reached ABC after 80 minutes and had mapped three of its 319 kept modules, about seven minutes for each bridge, when it was stopped.

Every unit has figures from this revision's sources, the estimator and the scheduler as the sums of their parts. A run of the whole scheduler was not made, because the last one, from the sources before the round robin's commit input was added, took 3 hours 21 minutes (hierarchical). The runs of this revision were made in groups on a machine shared with other work, five units at a time, and took between 3 and 212 minutes each.

A complete ``make synth`` therefore takes several hours with three units at a time on a shared machine.

Nothing above is placed or routed, so wire delay and clock skew are timed only by the layout flow (see Layout), and the paths between units only against the port budgets.

Layout
------

``make pnr`` runs the OpenROAD flow from synthesis to the final database on every unit of ``bnc_top``, outside CI, with the same ``syn/config.mk`` and ``syn/asap7.sdc`` as synthesis. The design has about 4.2 million cells (Results), so it is laid out unit by unit, and every unit is laid out whole: the 18 instances of ``syn/units.txt`` (both LDPC engines, and the channel estimator and the scheduler as whole units), one after another. ``syn/pnr.sh`` copies ``rtl/`` and ``syn/`` to a run folder (``/tmp/bnc_pnr`` unless ``PNR_WORK`` names another). Where the results folder of ``make synth`` (``SYNTH_WORK``, ``/tmp/bnc_synth``) holds a unit whose ``sources.sha256`` matches the hash of this copy, its netlist and database are copied into the run folder and dated after the sources, so the flow starts at the floorplan. Any other unit is synthesized again by the flow. Any change under ``rtl/`` or ``syn/``, floorplan settings included, therefore needs a new ``make synth`` before ``make pnr`` can reuse its netlists. The script runs the flow's ``finish`` target (or the stage named by ``PNR_TARGET``, such as ``cts``) for each unit in ``PNR_UNITS`` (all of ``syn/units.txt`` unless set) on ``PNR_CORES`` cores (2), and then ``syn/sta_layout.tcl`` twice through the flow's ``run`` target: after clock tree synthesis and its hold repair, with placement parasitics, and on the routed design with the parasitics that the flow extracts. A unit whose run fails does not stop the later units, and ``make pnr`` fails when any flow or timing step failed or ``syn/pnr_check.py`` fails. A run that stopped after clock tree synthesis is still timed there. ``syn/pnr_check.py`` reads the two timing logs and the detailed router's log and violation report and fails when a figure is missing or cannot be parsed, when a net with two or more pins has no wire, when the router leaves a violation, or when the setup or hold slack at WC or BC is negative at either stage. It prints the figures of every stage that a unit reached, so a unit that stopped after clock tree synthesis is listed with those figures and fails on the missing routing and final timing.
It also prints each unit's last flow step that finished, its wall time as the sum of the flow's steps and its peak memory as the largest of them, all read from the flow's step logs, and it fails when a step did not finish, which its log shows by a missing closing time and memory line or by a kill or a non-zero exit.

A sub-block is laid out only when ``PNR_UNITS`` names it. A name in ``PNR_UNITS`` can be any module of ``bnc_top``, which the flow builds with its default parameters, and the sub-block is laid out as a unit of its own from the same ``syn/config.mk`` and ``syn/asap7.sdc``. Its ports therefore get the port budget of a unit (see Constraints), and its paths to the rest of its unit are timed only against that budget. The sub-blocks of Earlier runs were chosen below about 40,000 cells, by their size in an earlier run of the flow's synthesis on the module where one existed and otherwise in a generic Yosys synthesis (``synth -flatten`` and ABC to simple gates), run by hand and not kept as a make target. The back substitution's post stage was started before it was sized (Not laid out).

==================================== ========================================================================
Setting                              Value
==================================== ========================================================================
``CORE_UTILIZATION``                 45 %, 28 % for ``bnc_host`` (pins), and a die drawn for the macros (below) for the four stores
``PLACE_DENSITY``                    0.60
``TNS_END_PERCENT``                  100 (timing repair works on every failing endpoint)
``MACRO_PLACE_HALO``                 5 um on each side
Clock                                propagated after clock tree synthesis
Port delays                          from the clock at the clock pin of one register of the unit
Timing exceptions                    none, the reset is timed
Sub-blocks                           as units, with ``CORE_UTILIZATION`` 12 % for ``bnc_detect_sequencer``, whose pins need the perimeter
==================================== ========================================================================

``HOLD_SLACK_MARGIN`` and ``SETUP_SLACK_MARGIN`` make the flow's repairs aim above zero for the units named in ``syn/config.mk``, with the reason at each. They tighten the repair and ease no check.

Floorplans of the stores
~~~~~~~~~~~~~~~~~~~~~~~~

An output must settle within 400 ps of the edge, and an ASAP7 signal wire (32 ohm and 0.17 fF per um in the flow) costs about 70 ps per 100 um even when buffered, so the register that drives an output port must sit within about 100 um of its pin. In a store whose die the macros fill, the placer set those registers among the macros that feed them, hundreds of microns from the pins. The four stores therefore have floorplans drawn in ``syn/floorplan/``: the macros are placed by a script (``MACRO_PLACEMENT_TCL``) in a compact array with channels of rows, the pins are placed on the edges beside a band of rows (``IO_CONSTRAINTS`` or a script before pin placement), and after global placement a script moves each output port's driving register, with the buffers or inverters between it and the pin, beside its pin before legalization. The long wire then lands on the path into that register, which has a whole cycle. ``syn/port_registers.tcl`` does this for the symbol store, ``syn/floorplan/bnc_soft_store_outputs.tcl`` for the soft store and ``syn/floorplan/bnc_weight_ring_outputs.tcl`` for the weight ring (which also follows ``o_wr_ready`` through its gate). The channel ring keeps each bank's macros in one row with the bank's output registers and pins at its end, and a script after global placement rebuilds the buffering of each port's write mask (one net to 3,328 macro pins) as one buffer per macro and one per bank row.

=================== ========================== ================================================================================
Store               Die (um)                   Floorplan
=================== ========================== ================================================================================
bnc_symbol_store    522.72 x 740.88            macro array above a band of rows that holds every pin, rows 5 um from a macro (``MACRO_ROWS_HALO_X``)
bnc_soft_store      826.5 x 752.5              each group's macros together, a layer bank to a row, a band of rows across the middle with the pins at its end, clock tree without sink clustering
bnc_weight_ring     465.06 x 709.56            macro columns per slice between a band for the read data along the bottom edge and one for the write data along the top, pins in bit order, placement neither timing nor routability driven
bnc_channel_ring    514.62 x 414.72            one row per bank in two mirrored columns, pins beside their bank, fanout limit of 16
=================== ========================== ================================================================================

The soft store also decodes a write's group from the queue head alone, because a write is issued only in a cycle without a read. The group registers' write enables and write data loads then no longer wait for the read inputs, which arrive late and crossed the die to the far groups. Its ports behave as before.

Port delays and the clock tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After clock tree synthesis the registers of ``bnc_dma`` receive the clock 114 to 227 ps after its edge at ``i_clk`` (across both corners, with four buffer levels to 2,216 sinks). While the port delays counted from the edge at the port, every path from an input to a register had to make up that insertion delay in hold buffers, although in ``bnc_top`` the register that drives the input hangs on the same tree. The first layout of ``bnc_dma`` stopped there. After the tree was built 1,463 endpoints failed hold, and the repair stopped at the flow's buffer limit with 5,011 hold buffers inserted and -52 ps left.

The SDC therefore gives the input and output delays with ``-reference_pin`` at the clock pin of one register of the unit, the first edge-triggered flip-flop that OpenSTA lists (see Constraints). Macros are left out, because OpenSTA counts them as registers and the flow builds a clock subtree of their own. Its clock arrival stands for that of the register outside the port, at both corners. The table compares the two forms on the placed database of the first run, with the clock tree built by the flow's ``clock_tree_synthesis`` command and placement parasitics, before any hold repair. The comparison was run by hand with one OpenROAD script that is not kept as a make target.

==================================== ====================== ==========================
``bnc_dma`` after clock tree         Delays from the edge   Delays from a register pin
==================================== ====================== ==========================
Setup slack, WC                      +1084.9 ps             +1295.8 ps
Setup slack, BC                      +1771.7 ps             +1905.0 ps
Hold slack, WC                       -171.3 ps              +24.9 ps
Hold slack, BC                       -109.4 ps              +15.2 ps
Endpoints failing hold               1,465                  0
==================================== ====================== ==========================

The worst hold path at BC is the same in both, from ``i_m_axi_bresp[1]`` to a register of the write response skid buffer (``u_write.u_b_skid.skid_data_r``), whose clock arrives after 145 ps. With the delay counted from the edge the data arrived 46 ps after the edge, and with the delay counted from the reference register's clock at 125 ps it arrived after 170 ps. In the flow's own run with the changed SDC the hold repair after clock tree synthesis found no violation. With ideal clocks both forms give the same slack (placed ``bnc_dma``, +1442.8 ps setup and +55.7 ps hold at WC, +1993.9 ps and +36.5 ps at BC), so synthesis and placement timing are unchanged.

The reference register stands for every register outside the unit, so the model holds for a driver with the same clock arrival. The skew within one unit's tree was 40 ps for setup in ``bnc_dma``, and the 20 ps minimum input delay covers only part of it. The skew between units is not timed by any run.

Macro placement
~~~~~~~~~~~~~~~

The platform starts its standard-cell rows 2 um from every macro (``MACRO_ROWS_HALO_X`` and ``MACRO_ROWS_HALO_Y``). With the former halo of 2 um the macro placer could set neighbouring macros 4 um apart, which leaves no row between them, so no buffer can be placed inside an array of macros. The first run of ``bnc_symbol_store`` (commit ``9f1e8da``, 64 macros of 20 x 167 um in a core 697 um square at 45 %) showed the result. The clock tree left the leaf nets to the macros with slews of 2 to 4 ns, so the clock reached the macros about 5.5 ns after the edge and the flip-flops about 1.3 ns after it. The address nets had slews of up to 2.7 ns, and the unit missed by -3654 ps of setup and -1990 ps of hold at WC after clock tree synthesis. That run also took its port reference from a macro clock pin, which the SDC no longer allows (see Port delays and the clock tree).

The halo is now 5 um, so the macro placer leaves channels 10 um wide with 6 um of rows. The stores' drawn floorplans set their own channels (Floorplans of the stores). With 5 um halos the symbol store's macros cover 342,802 um^2, which leaves too little of a 45 % core for the placer, so the symbol store and the soft store had a 35 % core in the runs under Earlier runs, except the symbol store's run at ``470866f`` (below). In the run at commit ``696cf0c`` the macro placer set the macros in four rows with 10 um channels in a core 790 um square. Clock tree synthesis gave the macros a tree of their own with 16 leaf buffers and 5 to 6 buffer levels, balanced against the 140 flip-flops, and on the worst setup path the clock reached the reference flip-flop after 1559 ps and the macro after 1564 ps at WC. The clock tree no longer limits the unit.

In that run the data paths still missed. Every input of the symbol store reached all 64 macros in one cycle (the write data, both addresses and the slot selects), and the read data of every macro reached the output register in the next. The former budget of 100 ps at each port left about 2.45 ns for each of these at WC, across a core that the macros fill. After placement, with ideal clocks, the worst path ran from ``i_rd_sc[8]`` through 32 buffers and the address select of its macro to the macro's address pin in 3.36 ns (-908 ps). Its cells lay along 3,216 um of Manhattan distance in the 790 um core, and the select sat 370 um from the address pin of its macro. The repair after clock tree synthesis ended at -502 ps after 4,200 iterations, and the timing step gives -476 ps at WC on ``i_wr_data[24]`` to one macro's write data.

A second run (commit ``470866f``) shaped the core to the macro array, at 50 % and an aspect ratio of 1.5 (540 x 809 um). It improved the slack after placement to -722 ps. After clock tree synthesis the worst path was the read data instead, from a macro to the output register of ``o_rd_data[25]``, with 2,866 ps of data path and a clock that reached the macro 303 ps after the flip-flop, for -573 ps at WC and -290 ps at BC. The hold repair added 1,114 buffers.

Neither change of the floorplan closed the unit, so the three large one-port stores have a register stage on each side of their macros. The macros of a store are split into groups, and every group has its own copy of the request registers: the read and write enables, the address and the write data. A copy drives only its own group's macros, so the placer can set it beside them. The path from the ports to a copy still crosses the core within the port budget, but it no longer ends at a macro pin behind an address select, and each input drives one register per group instead of every macro. The read data of each group is registered after the group's own bank select, beside its macros, in the output register of the group's RAM wrappers (``OUT_REG``). That register is a flip-flop in both builds, behind the macro's own read register, which stands for the RAM read. The data of the group that was read then passes one more register before the output port, so the long path from the group to the port also starts at a register.

A copy loads its address and data only in a cycle in which a request addresses its group, and its enables are decoded per group before the register. The copies therefore have different inputs, and synthesis cannot merge them into one register.

==================== ================================= ========================= ========================================= ==========================
Store                Group                             Macros per group          Request registers per group               Read data register
==================== ================================= ========================= ========================================= ==========================
``bnc_symbol_store`` one slot, its four antennas       4 ``fakeram7_2048x39``    read, four write enables, 11-bit address, 4 x 32 bits
                                                                                 32-bit write data
``bnc_soft_store``   8192 words of one layer bank      4 ``fakeram7_2048x39``,   enable, write, 13-bit address, 22-bit     22 bits
                                                       1 in the seventh group    write data
``bnc_weight_ring``  one parity bank                   35 ``fakeram7_256x256``   enable, write, 11-bit address, 1232-bit   1232 bits
                                                                                 write data
==================== ================================= ========================= ========================================= ==========================

Every store's read latency is 4 cycles (request register, macro read, group read data register, output register), where it was 2. A write reaches its macros one cycle after it is taken at the port. Reads and writes pass the same request stage, so they reach the macros in the order and with the spacing in which they were taken at the ports, and every rule of a store's specification that is stated in port cycles holds as before.

The soft store forms its word address (version x 25,600 + slot x 1600 + k) before the request registers, and bits [15:13] of it select one of a layer's seven groups, so that adder and the wire to the 28 groups share one cycle. The weight ring keeps one group per parity bank, 35 macros in a block at least 377 um square with their halos, because groups of 10 macros would need eight copies of the 1232-bit write data and read data registers, 14,784 flip-flops more than the two copies of each in a unit of about 55,000 cells. Its write data is copied into the bank's request register at the commit, so the pending register is free again after the commit as before. The channel ring keeps its structure, in which a read reaches all of its 221 macros in one cycle (see Floorplans of the stores). Where the paths from the ports to the copies still fail in layout, one register at the ports ahead of the copies takes the wire across the core off them, at the cost of one more cycle on every store latency. With the stages and the drawn floorplans, the symbol store and the soft store meet setup and hold at WC and BC after clock tree synthesis, and the weight ring misses setup at WC (see Layout results).

Layout results
~~~~~~~~~~~~~~

Runs of this revision
^^^^^^^^^^^^^^^^^^^^^

The table gives the layouts run on this revision's sources, each with ``syn/pnr.sh`` (``PNR_TARGET`` set to ``cts`` where the table says so, continued with the flow's own targets in the same folder), on 1 to 3 cores beside five other layouts on eight cores, with the figures of ``syn/pnr_check.py``. The settings of each run were those of the commit named, and a later commit of the same unit's floorplan was not laid out again unless the table says so. No unit of this revision has been routed to the end, so ``make pnr`` fails, and no run covered ``bnc_dma`` again (its routed pass at ``1e82c0c`` is under Earlier runs). Cells leave out physical-only cells.

==================== =========== ======= ====== =========== ====== ======== ======== ======= ======= ============================== ==============
Unit                 Commit      Cells   Macros Area (um^2) Util % Setup WC Setup BC Hold WC Hold BC Reached                        Peak memory
==================== =========== ======= ====== =========== ====== ======== ======== ======= ======= ============================== ==============
``bnc_symbol_store`` ``359226d`` 23,188  64     219,771     57.6   +104.0   +288.6   +15.1   +11.5   CTS, detailed routing stopped  11.1 GB
``bnc_symbol_store`` ``16b55ec`` 22,990  64     219,778     57.6   +117.8   +280.5   +17.1   +1.0    detailed routing, unfinished   11.7 GB
``bnc_soft_store``   ``912494d`` 23,485  100    341,553     55.5   +0.9     +261.7   +67.5   +21.4   global routing                 5.9 GB
``bnc_weight_ring``  ``a99cccb`` 110,949 70     212,475     65.4   +68.9    +263.1   +15.1   +13.1   CTS, global routing stopped    5.6 GB
``bnc_weight_ring``  ``d282253`` 111,113 70     212,176     65.3   -64.7    +48.7    +15.2   +12.6   CTS                            2.1 GB
``bnc_channel_ring`` ``564a7fd`` 39,704  221    66,072      31.3   -125.8   +215.4   +64.9   -0.1    CTS                            2.1 GB
``bnc_remapper``     ``af5cb35`` 79,422  8      22,213      47.2   +25.5    +164.5   +45.6   +15.3   CTS, global routing stopped    2.2 GB
``bnc_host``         ``b0936d7`` 83,689  12     11,509      30.4   +19.7    +114.9   +49.5   +14.9   global routing                 2.5 GB
``bnc_gram``         ``855f45f`` 118,858 2      16,621      46.6   +148.3   +260.9   +44.9   +14.9   global routing                 2.8 GB
==================== =========== ======= ====== =========== ====== ======== ======== ======= ======= ============================== ==============

The slacks are in ps after clock tree synthesis. No run has figures after routing.

* The symbol store's floorplan takes the output paths off the far side of the die: after clock tree synthesis every slack is positive, where the run of ``1e82c0c`` under Earlier runs had -396.2 ps, and global routing had no overflow. With rows in every gap between macros (``359226d``) its detailed routing passed 11 GB in its first iteration and was stopped after 2 h 25 min. With the rows 5 um from a macro and the legalizer's reach of 60 um that ``syn/config.mk`` holds (``16b55ec``, continued from detailed placement with the flow's ``finish`` target because the run of ``7e227c8`` failed there), the first iteration of detailed routing took 2 h 7 min, left 5,660 violations and peaked at 11.7 GB. Its second iteration was running when this revision was submitted, without a result.
* The soft store meets every figure after clock tree synthesis, with +0.9 ps of setup at WC on the read inputs to the far groups' request registers. Its global routing, run with the setup margin of ``bc5f0fc``, finished in 10 minutes at 5.7 GB with +18.0 ps of setup at WC and +30.1 ps of hold in the flow's own report. It was not detail-routed.
* The weight ring met every figure after clock tree synthesis with the two banks side by side (``a99cccb``), but its global routing still overflowed in 7,922 routing cells, 97 % of them horizontal, between the banks' read-data selects, and was stopped. With the banks' columns interleaved against that (``2418b73``, held in ``syn/config.mk``) the clock reached the output registers along the bottom edge up to 288 ps after the port reference register by the top edge, and setup misses by -64.7 ps at WC. That floorplan was not globally routed.
* The channel ring missed setup after clock tree synthesis on 1,813 write-mask pins (-125.8 ps), which the flow had buffered as one chain of 30 and more buffers. The mask tree of ``7199abd`` gave +442 ps on the mask and +143 ps at worst with ideal clocks on a copy of that run's placement, and that run had not finished clock tree synthesis when this revision was submitted.
* The remapper met every figure after clock tree synthesis with repair margins, and its global routing was stopped. The host, in a 28 % core whose perimeter holds its 7,723 port bits and with its reset-gated outputs placed beside ``i_rst_n``, met every figure after clock tree synthesis and finished global routing. Neither was detail-routed.
* The Gram unit (116,257 cells before its hold buffers) met every figure after clock tree synthesis and after global routing (flow's own report: no overflow, +149.1 ps setup at WC, +14.6 ps hold at BC). Its global routing took 1 h 19 min, 64 minutes of it pin access, at 2.8 GB. Its detailed routing was not run, because by the DMA's 7.2 GB for about 24,000 nets and the symbol store's 11 GB in its first iteration it would need about 20 to 35 GB and 8 to 12 hours on one core, more memory than this machine has.

Earlier runs
^^^^^^^^^^^^

A plain ``make pnr`` of commit ``1e82c0c`` on eight cores laid out ``bnc_dma``, whose sources and layout settings are unchanged since, and passed it: 24,615 cells at 47.4 % after clock tree synthesis, setup +58.6 ps at WC and +132.4 ps at BC, hold +46.5 ps at WC and +0.1 ps at BC, and after routing (24,622 cells) +65.3, +136.9, +47.9 and +1.3 ps, with no unrouted net and no router violation, in 0:56 h with a peak of 7.5 GB in detailed routing. The same run's symbol store missed (-396.2 ps of setup at WC after clock tree synthesis, as in the run of ``fbefdb3`` below).

``make pnr`` laid out ``bnc_dma`` from commit ``a0608cf``, before the DMA's outputs were registered (``5266e4c`` and the commits after it), with the present budgets, on two cores beside synthesis, test and load runs: 24,350 cells at 47.5 %, every net routed with no router violation, setup +6.8 ps at WC and +124.0 ps at BC, hold +39.3 ps at WC and +4.1 ps at BC after routing (+12.5, +116.8, +41.7 and +2.0 ps after clock tree synthesis), in 1:27 h with a peak of 7.2 GB in detailed routing. It passes, but its setup margin at WC is far below the +200 ps of synthesis, because its reset-gated and logic-formed outputs of that commit lay close to their 400 ps budget. The symbol store below is the only other unit laid out from these sources, which are the same from ``a0608cf`` to ``fbefdb3``. The table below gives the runs of earlier revisions under the former budgets.

``make pnr`` laid out ``bnc_symbol_store`` with the present budgets from commit ``fbefdb3``, whose symbol store is this revision's, on two cores beside synthesis and test runs: 29,287 cells with 64 macros at 35.5 % of a 624,772 um^2 core. After clock tree synthesis setup fails by -396.2 ps at WC and -306.2 ps at BC (128 endpoints, -35.3 ns in total at WC), and hold passes (+9.6 and +32.8 ps). The failing paths run from the read-data registers to the output pins, for example 116 ps in the register, 53 ps in a buffer and 623 ps of wire to ``o_rd_data[9]``, because the placer puts the registers among the macros that feed them, far from the pins. Detailed routing was stopped by the out-of-memory handler at 20.1 GB after 46 min. The budgets leave no room for wires of that length inside a unit. The floorplan of Floorplans of the stores therefore places each output register beside its pin. The earlier runs below used the former budgets of 100 ps at every port.

The table gives earlier revisions' runs of ``make pnr``, each on two cores under a machine load of about 14 on eight cores, from ``syn/sta_layout.tcl`` and the flow's logs. ``bnc_dma`` was laid out from commit ``5d117d8``, which holds the DMA reader with ``done_valid_r`` read through the reset. The DMA's layout settings there are those of ``syn/config.mk`` now. The symbol store runs are at the commits named, and none of their cores is the die that ``syn/config.mk`` now draws. The third has the register stages of Macro placement. Cells leave out taps, fillers and other physical-only cells, and the area holds the cells and macros. Wall time is the sum of the flow's steps and peak memory the largest of them.

==================================== ============================== ============================== ============================== ==============================
Figure                               ``bnc_dma``                    ``bnc_symbol_store``,          ``bnc_symbol_store``,          ``bnc_symbol_store``,
                                                                    ``696cf0c``                    ``470866f``                    ``b511c04``
==================================== ============================== ============================== ============================== ==============================
Cells                                23,673                         18,002                         27,885                         28,785
Macros                               0                              64                             64                             64
Area                                 2,836 um^2                     219,439 um^2                   221,173 um^2                   220,894 um^2
Core area                            5,975 um^2                     620,808 um^2                   434,547 um^2                   624,772 um^2
Utilization                          47.5 %                         35.3 %                         50.9 %                         35.4 %
Setup slack after CTS, WC            +1202.7 ps                     -476.4 ps                      -573.0 ps                      +1051.2 ps
Setup slack after CTS, BC            +1930.3 ps                     +430.5 ps                      -289.5 ps                      +1461.6 ps
Hold slack after CTS, WC             +47.3 ps                       +145.4 ps                      +146.7 ps                      +55.6 ps
Hold slack after CTS, BC             +31.1 ps                       -3.0 ps                        -0.3 ps                        -1.0 ps
Setup slack after routing, WC        +1182.3 ps                     not reached                    not reached                    not reached
Setup slack after routing, BC        +1947.1 ps                     not reached                    not reached                    not reached
Hold slack after routing, WC         +42.0 ps                       not reached                    not reached                    not reached
Hold slack after routing, BC         +29.7 ps                       not reached                    not reached                    not reached
Unrouted nets                        0                              not reached                    not reached                    not reached
Router violations                    0                              not reached                    not reached                    not reached
Wall time                            1 h 52 min                     44 min to the end of CTS       28 min to the end of CTS       23 min to the end of CTS
Peak memory                          7.1 GB (detailed routing)      3.4 GB                         2.7 GB                         11.8 GB (detailed routing)
Result                               pass                           miss                           miss                           miss
==================================== ============================== ============================== ============================== ==============================

``bnc_dma`` passed ``make pnr`` (``syn/pnr_check.py`` exited with 0): every net is routed, the detailed router ended with no violation after five iterations (6,249, 778, 514, 6 and 0 violations), and setup and hold slack are positive at WC and BC after clock tree synthesis and after routing. The flow's hold repair after clock tree synthesis and the global router's repair found no violation. The figures are for this unit alone, with the port budget standing in for its neighbours.

Both symbol store runs were stopped at the start of global routing, once their figures after clock tree synthesis showed the miss, to leave the machine to the other runs. Their timing after clock tree synthesis was taken with ``syn/sta_layout.tcl`` through the flow's ``run`` target, as ``syn/pnr.sh`` does, and ``syn/pnr_check.py`` lists it and fails on the negative slack and on the missing routing. The flow's own hold repair had ended at +0.2 ps (first run) and +0.1 ps (second run), before the detailed placement that follows it, and the timing step finds the small negative hold slack at BC in the table on the placed result.

The run at commit ``b511c04``, the first with the register stages, meets setup after clock tree synthesis with +1051.2 ps at WC (from +1128.8 ps after placement with ideal clocks, where the earlier runs had -908 ps and -722 ps). Its worst setup path runs from ``i_rst_n`` to the load enable of the output register, and no path into or out of a macro is critical any more. Hold misses at BC by 1.0 ps, from the request data register of slot 12 to the data pin of its antenna-0 macro, which sits beside it. The macros' own clock subtree reaches that macro 1523 ps after the edge, and the flow's hold repair made up the difference with 626 buffers, up to 14 on this path, and ended just short of it. That run had no hold margin for the repair, and ``syn/config.mk`` now gives the symbol store one of 20 ps.

The run did not reach the end of routing, because the machine ran out of memory while other builds ran beside it. Global routing was ended by the kernel (signal 9) after 12 minutes at 6.8 GB. It was then continued from the run's clock tree database through the flow's own ``finish`` target, with the same settings, and completed in 16.5 minutes at 6.7 GB with no setup violation and 14 hold endpoints repaired. Detailed routing was then ended the same way in its first iteration, at 11.8 GB. The DMA's detailed routing took 7.1 GB, so the symbol store's router needed more memory than the machine had free beside the other builds, and it was not started again. ``syn/pnr_check.py`` fails the run on the negative hold slack at BC and on the missing routing and final timing.

``bnc_soft_store`` was laid out from the same sources (commit ``b511c04``) and stopped at the start of global routing, 30 minutes after it started, to keep the last minutes of the machine for other work. The timing step was then run on its clock tree database as ``syn/pnr.sh`` does.

==================================== ================================
Figure                               ``bnc_soft_store``, ``b511c04``
==================================== ================================
Cells                                47,823
Macros                               100
Area                                 346,392 um^2
Core area                            971,796 um^2
Utilization                          35.6 %
Setup slack after CTS, WC            -431.3 ps
Setup slack after CTS, BC            +71.0 ps
Hold slack after CTS, WC             +5.3 ps
Hold slack after CTS, BC             -199.7 ps
Routing                              not reached
Wall time                            30 min to the end of CTS
Peak memory                          5.1 GB
Result                               miss
==================================== ================================

The soft store missed in that run. Its worst setup path ran from a macro of a group to the group's read data register through the group's four-way bank select. The macro placer does not keep a group's four macros together, so the read data of one macro crossed the core with 1281 ps of wire delay before its first buffer (after placement, with ideal clocks). The worst hold path at BC ran from a group's request data register to its macro, which received the clock from the macros' own subtree, as in the symbol store. A group of one macro, with the bank select behind the group registers as in the symbol store, would remove the first path and needs 100 request register copies instead of 28. It has not been built.

A run of ``bnc_weight_ring`` (42,038 instances after synthesis, 70 of them macros, core 635 um square at 50 %) from commit ``5d117d8`` with the ``syn/config.mk`` of that commit was stopped after 50 minutes of timing-driven global placement, 66 minutes after it started, because it could not have reached routing in the time left and the DMA's detailed routing needed the cores. It has no timing figures.

The second table gives the runs of sub-blocks (see Not laid out for the choice), each a ``make pnr`` with ``PNR_UNITS`` set to the sub-block and ``PNR_CORES`` 2, under a machine load of about 14 to 17 on eight cores. The sequencer was run with ``PNR_TARGET`` set to ``cts``, and then on to global routing by the flow's ``grt`` target in the same run folder, because its detailed routing could not have finished in the time left, and the post stage's run was stopped by hand after synthesis (see Not laid out). The figures are read by ``syn/pnr_check.py`` in the same way as in the first table, and a sub-block's ports carry the port budget of a unit.

==================================== ============================== ============================== ==============================
Figure                               ``bnc_ldpc_drain``,            ``bnc_detect_sequencer``,      ``bnc_backsub_post``,
                                     ``576c05f``                    ``97ec418``                    ``89f11bb``
==================================== ============================== ============================== ==============================
Cells                                32,927                         25,660                         229,291 after synthesis
Macros                               0                              0                              0
Area                                 4,083 um^2                     2,825 um^2                     27,955 um^2 after synthesis
Core area                            8,582 um^2                     20,671 um^2                    not reached
Utilization                          47.6 %                         13.7 %                         not reached
Setup slack after CTS, WC            +501.3 ps                      +336.0 ps                      not reached
Setup slack after CTS, BC            +1536.3 ps                     +1475.9 ps                     not reached
Hold slack after CTS, WC             +36.5 ps                       +52.2 ps                       not reached
Hold slack after CTS, BC             +18.5 ps                       +31.3 ps                       not reached
Setup slack after routing, WC        not reached                    not reached                    not reached
Setup slack after routing, BC        not reached                    not reached                    not reached
Hold slack after routing, WC         not reached                    not reached                    not reached
Hold slack after routing, BC         not reached                    not reached                    not reached
Unrouted nets                        not reached                    not reached                    not reached
Router violations                    not reached                    not reached                    not reached
Wall time                            61 min to the stop in routing  34 min to the end of GRT       31 min to the end of synthesis
Peak memory                          6.6 GB (detailed routing)      1.1 GB (global routing)        1.2 GB (synthesis)
Result                               stopped                        stopped after GRT              stopped
==================================== ============================== ============================== ==============================

The drain was laid out in a core about 93 um square at the default 45 %. After clock tree synthesis its worst setup path at WC runs from the CRC polynomial input (``i_crc_poly[21]``) through the 16-bit step of the CRC into ``u_crc.o_remainder[1]``, at +501.3 ps. In the engine that input comes from the engine's own port, so the port budget stands for the register that drives it. The register path of the same step, from ``o_remainder[23]``, which is the engine's worst path after buffering in synthesis (+959 ps), has +603.7 ps in the flow's report after clock tree synthesis. The worst hold path at BC runs from ``i_start_cmd[31]`` to the write request register ``o_wr_req[48]`` (+18.5 ps). The flow's repair after clock tree synthesis found no setup or hold violation.

The drain's detailed routing was ended by the machine's out-of-memory handler at 6.6 GB, in its first iteration at 20 % with no violation so far, while other work on the machine also needed memory. Global routing had finished with no overflow, and the flow's own report after it, with global-route parasitics, gives +433.8 ps of setup slack at WC on the same path from ``i_crc_poly[21]`` and +22.4 ps of hold slack at BC, after a repair that found no violation. These figures are not part of ``syn/pnr_check.py``. The drain has no routed result and ``syn/pnr_check.py`` fails on the missing routing and final timing. A new run of the routing alone would have taken about an hour, as the DMA's did, and was not made.

The detector's sweep sequencer has 5,788 port bits, whose pins did not fit the die of a 45 % core. Its first run stopped in pin placement, and it is laid out in a 12 % core (``syn/config.mk``), about 144 um square. After clock tree synthesis its worst setup path at WC runs from the sweep state (``state_r[3]``) to the codeword register ``codeword_r[37]``, at +336.0 ps. That is the state register that starts the detector's second worst path in synthesis (+478 ps, to ``column_r``). The worst hold path at BC runs from ``done_r[24]`` to the output register ``o_sweep_done[8]`` (+31.3 ps). The flow's repair after clock tree synthesis found no setup or hold violation. Global routing finished with no overflow, and the flow's own report after it, with global-route parasitics, gives +215.7 ps of setup slack at WC on the same path and +32.5 ps of hold slack at BC, after a repair that found no violation. These figures are not part of ``syn/pnr_check.py``, and the sequencer has no routed result. Its cells are spread over a core more than three times the size of a 45 % core, so its wires are longer than they would be inside the detector.

Not laid out
~~~~~~~~~~~~

No run of this revision has laid out the LDPC engines (``bnc_ldpc_engine`` and ``bnc_ldpc_engine.engine1``), rate recovery, the detector, the channel estimator, the ingress, the back substitution, the QR, the demapper or the scheduler, so none of them has a layout figure as a whole unit. ``make pnr`` lays each of them out whole. By the Gram unit's measures (Runs of this revision) a unit of 117,000 cells or more needs about 20 to 35 GB and 8 to 12 hours in detailed routing, more memory than this machine has.

Sub-blocks were laid out in earlier revisions, before ``make pnr`` laid out every unit whole, and their runs under Earlier runs are records of the commits named. The table gives, for four units, the sub-block that holds the unit's tightest synthesized paths and its size. No sub-block of the scheduler, the ingress, the channel estimator, the QR, rate recovery or the demapper was sized or laid out.

====================== ========================= ======================================== ==================================
Unit                   Sub-block                 Cells                                    Layout
====================== ========================= ======================================== ==================================
Back substitution      ``bnc_backsub_post``      229,291 (synthesis step of ``make pnr``) stopped after synthesis
LDPC engine            ``bnc_ldpc_core``         22,426 flip-flops in the unit's netlist  not run
LDPC engine            ``bnc_ldpc_drain``        31,419 (synthesis step of ``make pnr``)  see Layout results
Gram unit              none                      107,270 (the whole unit, Results)        whole unit, Runs of this revision
Detector               ``bnc_detect_datapath``   134,774 (generic synthesis)              not run
Detector               ``bnc_detect_sequencer``  21,728 (synthesized alone, Margin)       see Layout results
====================== ========================= ======================================== ==================================

The post stage of the back substitution forms G = W H with 64 multiplies over the halves of W, and the noise gains with 16 more. These are the multiplies that held the unit's failing paths before they were split (see Failing paths). Its run of ``make pnr`` (commit ``89f11bb``, ``PNR_CORES`` 2) was started before it was sized. It spent 30 minutes in synthesis, at 1.2 GB, and gave 229,291 cells (7,649 flip-flops, no macros) and 27,955 um^2. The run was stopped at the start of floorplanning, and the post stage has no layout figure.

The check-node core holds the LDPC engine's worst path on the netlist (``read_valid_r`` to the syndrome flags ``unsatisfied_r``, +80 ps before buffering) and its own worst path after buffering (``entry_r`` to ``changed_r``, +1066 ps). It holds 22,426 of the engine's 30,689 flip-flops, with the check-node state of 128 lanes and both shifters, and no parameter narrows it, because its lanes are the package's maximum lift. It was therefore not laid out. The drain holds the engine's worst path after buffering, the 16-bit step of the CRC (``u_crc``, ``o_remainder[23]`` to ``o_remainder[13]``, +959 ps), and it was laid out in the core's place (``576c05f``). The generic synthesis counted it at 26,323 cells before its run. Its default ``ENGINE`` of 0 builds engine 0's instance, and engine 1's differs only in that constant bit.

The Gram unit is one module with no parameters, whose only sub-blocks are FIFOs and a leading-zero count. Its worst path (``step_r`` through the operand selection and a 16 x 16 multiply to ``product_re_a_r``, +349 ps) lies in its own logic, so no sub-block holds it.

The detector's worst path (``half_r`` to the cancellation products ``cancel_ri_r``, +427 ps) lies in ``bnc_detect_datapath``, which has no parameters and which a generic synthesis counts at 134,774 cells. Its next worst path (+478 ps) lies in the sweep sequencer, from ``state_r`` to its column registers (``column_r``), and ``bnc_detect_sequencer`` is small enough, so it was laid out in the datapath's place (``97ec418``).

The figures of the core, the Gram unit and the detector are read from their units' runs in Results. The path slacks there are at the slow corner before placement, and the layout of a sub-block times its ports against the port budget instead of the rest of its unit.
