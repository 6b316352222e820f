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

The flow's memory check passes in variant D, so no inferred memory is larger
than 4,096 bits. The largest one left to Yosys is the 3,840-bit table of each
jcs_ddc mixer, and the 140 inferred memories together hold 113,768 bits.

The table gives the macros of each unit in the netlist of
``make synth VARIANT=d``.

=========== ======== =========================================================
Unit        Macros   Arrays
=========== ======== =========================================================
jcs_acq     5        correlator delay line
jcs_fft     20       five buffers of four 2048-word banks
jcs_pilot   3        continual-pilot store (2), path scanner (1)
jcs_eq      8        channel store (one per branch), output buffer (6)
jcs_csr     3        continual-pilot table banks, 448 words of 13 bits each
Total       39
=========== ======== =========================================================

Note that each continual-pilot bank of jcs_csr uses 7 % of the bits of its
macro.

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

The table gives the cells and area of each unit in variant D, measured by
``make synth VARIANT=d``. Cells include buffers, inverters and macros, and the
area is the Liberty area of the cells. A macro is 3,354 um\ :sup:`2`. The two
jcs_ddc instances are counted together.

=========== ======== ======== =================
Unit        Cells    Macros   Area (um\ :sup:`2`)
=========== ======== ======== =================
jcs_ddc     80,393   0        10,143
jcs_acq     67,908   5        26,178
jcs_fft     32,173   20       71,098
jcs_pilot   62,436   3        18,552
jcs_loop    18,885   0        2,451
jcs_eq      61,939   8        35,189
jcs_csr     17,087   3        12,373
jcs_ofdm    340,821  39       175,985
=========== ======== ======== =================

The top level adds no cells of its own. The flow's own report (synth_stat.txt)
gives the same total area.

Timing at synthesis
===================

The table gives the worst setup slack of each unit at the slow corner,
measured by ``make synth VARIANT=d`` with a period of 2563 ps. A unit's slack
counts the paths that start and end at one of its flip-flops or macros. The
last three rows cover the whole design, the paths from input ports and the
paths to output ports.

=========== ========== ========================================= ========================================
Unit        Slack (ps) Worst path, start to end                  Logic on the path
=========== ========== ========================================= ========================================
jcs_ddc     1131       u_farrow horner to product                operand select, 18x17 multiply
jcs_acq     921        u_corr dlt_pair to acc_pow                12-way accumulator select, 32-bit add
jcs_fft     1267       u_datapath diff_im to part_low            difference by twiddle, low part
jcs_pilot   920        u_vector stage_vec to stage_vec           two CORDIC iterations
jcs_loop    1251       u_calc step_q to u_value                  state decode, product minus move
jcs_eq      897        u_est out_h_i to u_comb s1_ii             channel by carrier multiply
jcs_csr     1753       u_seq bank_shadow to table macro ce_in    commit check, bank select
jcs_ofdm    897        the jcs_eq path above
Inputs      1032       paddr to u_csr u_seq pending              address decode
Outputs     1578       u_eq u_out tvalid_q to m_axis_tvalid      none
=========== ========== ========================================= ========================================

No path has a negative setup slack, so no path was sent back for pipelining.
The worst hold slack at the slow corner is 28.6 ps, from the pwrite port to the
write enable of a continual-pilot table macro in jcs_csr. Layout
adds wire delay, clock skew and the buffering of large nets, so these slacks
are upper bounds.

Layout
======

``make pnr`` runs the flow through routing, but it was not run in this release.
Variant D has 340,821 cells after synthesis, and at the flow's rate of about
30,000 cells an hour a whole-design layout would take more than ten hours, so
the layout must be made unit by unit or at reduced sizes. No placed or routed
result, post-layout timing, hold repair at the fast corner or gate-level
simulation exists.
