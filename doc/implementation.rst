==============================
Implementation (ASAP7)
==============================

.. sectnum::

Flow
====

The block is synthesized with the OpenROAD flow scripts for the ASAP7
platform and timed with OpenSTA at the slow corner. The settings are in
syn/config.mk and the constraints in syn/constraint.sdc. ``make synth`` runs
Yosys synthesis of the whole design in variant D (``VARIANT=s`` selects
variant S) in $(BUILD)/flow_<variant>/, then times the netlist with
syn/top_sta.tcl and prints the table of scripts/synth_summary. The summary
fails when a section of the timing report is missing or a setup slack is
negative. FLOW_HOME must point to the flow scripts, and FLOW_CORES (4 by
default) sets the cores given to the flow.

The table lists the settings.

====================== =====================================================================
Setting                Value
====================== =====================================================================
Platform               asap7, RVT cells, NLDM libraries
Front end              SYNTH_HDL_FRONTEND = slang, SYNTH_ARGS = -noabc
Hierarchy              SYNTH_HIERARCHICAL = 1, jcs_acq, jcs_fft, jcs_pilot, jcs_loop, jcs_eq
                       and jcs_csr kept by SYNTH_KEEP_MODULES, jcs_ddc kept by size
Sources                rtl/jcs_<variant>.f and rtl/common/jcs_ram_fakeram.sv
Define                 JCS_ASAP7_MACROS
Top parameter          BRANCHES = 2 (D, default) or 1 (S)
Memory limit           SYNTH_MEMORY_MAX_BITS = 4096 (flow default)
Macros                 fakeram7_2048x39 in ADDITIONAL_LEFS and ADDITIONAL_LIBS
Corners                CORNER = WC (SS libraries), CORNERS = WC BC
Floorplan              CORE_UTILIZATION = 40, PLACE_DENSITY = 0.55, MACRO_PLACE_HALO = 2 2
====================== =====================================================================

rtl/common/jcs_ram_fakeram.sv is not in the file lists, so config.mk adds it.
The macro is read from its Liberty view, and the platform's Verilog model of
the macro is not given to the front end, because slang would then pass its
parameters to a cell that has none.

Constraints
===========

One clock (clk) with a period of 2563 ps is defined. Every other port has a
maximum delay of 854 ps (a third of the period) and a minimum delay of 20 ps,
on inputs and outputs alike, because the logic outside registers every port.

The SDC holds no timing exception. The timing script of ``make synth`` adds
one: paths from rst_n are not timed before placement, because the reset net
drives every flip-flop and is buffered only during layout. Every other path,
ports included, is timed. Clocks are ideal and wires carry no load at this
stage.

Memories
========

With JCS_ASAP7_MACROS defined, jcs_ram_sp places an array of more than 4,096
bits on a grid of fakeram7_2048x39 macros (jcs_ram_fakeram). The grid has
ceil(DEPTH / 2048) rows and ceil(WIDTH / 39) columns. The upper address bits
select the row through ce_in, and the row of the last read is registered to
select the output. Smaller arrays stay in flip-flops.

The flow's memory check passes in both variants. In variant S the largest
array left to Yosys is the 3,840-bit table of the jcs_ddc mixer, and in
variant D the entry FIFO of jcs_eq_est with 3,869 bits.

The table gives the macros of each unit in the netlists of ``make synth``.

=========== ==== ==== =========================================================
Unit        S    D    Arrays
=========== ==== ==== =========================================================
jcs_acq     5    5    correlator delay line
jcs_fft     12   20   2 * BRANCHES + 1 buffers of four 2048-word banks
jcs_pilot   3    3    continual-pilot store (2), path scanner (1)
jcs_eq      7    8    channel store (one per branch), output buffer (6)
jcs_csr     1    1    continual-pilot tables
Total       28   37
=========== ==== ==== =========================================================

``make ram-map`` simulates the tiling against the flip-flop RAM with the
testbench syn/jcs_ram_map_tb.sv and the macro model syn/fakeram7_2048x39.sv.
It compares the read data in the cycle after every read for five geometries
(8192x32, 2048x36, 448x13, 5617x80 and 3000x40) under random traffic, and
reports TEST PASSED with 490,426 reads compared.

The platform's own Verilog model ORs the write data into the stored word and
reads unknown data while ce_in is low, so it is not used in simulation. The
read data of a macro is compared only in the cycle after the read, because the
output of a real macro during idle and write cycles is not defined by the
Liberty view. Users of jcs_ram_sp must capture rdata in that cycle.

Cells and area
==============

The table gives the cells and area of each unit, measured by
``make synth VARIANT=s`` and ``make synth``. The variant S run was made earlier
in this release, before the last changes to jcs_eq, jcs_pilot and jcs_loop.
The variant D run was made on the released sources but for a six-line change
of the jcs_loop lock condition. Cells include
buffers, inverters and macros, and the area is the Liberty area of the cells.
A macro is 3,354 um\ :sup:`2`. The jcs_ddc figures of variant D count both
instances.

=========== ========= ========= ================= =================
Unit        Cells S   Cells D   Area S            Area D
                                (um\ :sup:`2`)    (um\ :sup:`2`)
=========== ========= ========= ================= =================
jcs_ddc     39,901    80,172    5,036             10,124
jcs_acq     70,961    70,806    26,561            26,571
jcs_fft     34,028    36,761    44,624            71,739
jcs_pilot   85,774    110,613   21,560            24,794
jcs_loop    21,449    21,880    2,766             2,812
jcs_eq      73,891    83,758    33,495            38,184
jcs_csr     17,733    17,577    5,720             5,718
jcs_ofdm    343,737   421,567   139,762           179,942
=========== ========= ========= ================= =================

The top level adds no cells of its own.

Timing at synthesis
===================

The table gives the worst setup slack of each unit at the slow corner with a
period of 2563 ps, from the same two runs, and the worst path of variant D. A
unit's slack counts the paths that start and end at one of its flip-flops or
macros. The last three rows cover the whole design, the paths from input ports
and the paths to output ports.

=========== ====== ====== ==============================================
Unit        S (ps) D (ps) Worst path in variant D, start to end
=========== ====== ====== ==============================================
jcs_ddc     1054   1054   u_farrow horner to product
jcs_acq     1009   1005   u_metric u_cordic x to y
jcs_fft     1344   1206   u_datapath diff_re to part_high
jcs_pilot   906    826    u_vector stage_vec of one stage to the next
jcs_loop    1252   1277   u_calc u_mul operand_q to part_hl
jcs_eq      850    864    u_comb s14_shift to out_i
jcs_csr     1758   1741   u_seq bank_shadow to cfg
jcs_ofdm    850    826    the jcs_pilot path above
Inputs      1020   1011   paddr to u_csr cfg
Outputs     1577   1577   u_eq u_out tvalid_q to m_axis_tvalid
=========== ====== ====== ==============================================

No path has a negative setup slack, so no path was sent back for pipelining.
The worst hold slack at the slow corner is 22.3 ps in variant D, from the
pwdata port to the restart flag of jcs_csr. Layout adds wire delay, clock
skew and the buffering of large nets, so these slacks are upper bounds.

Layout
======

``make pnr`` runs the flow through routing, but it was not run in this release.
Variant D has 421,567 cells after synthesis, and at the flow's rate of about
30,000 cells an hour a whole-design layout would take more than ten hours, so
the layout must be made unit by unit or at reduced sizes. No placed or routed
result, post-layout timing, hold repair at the fast corner or gate-level
simulation exists.
