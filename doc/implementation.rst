==============================
Implementation (ASAP7)
==============================

.. sectnum::

Flow
====

The block is synthesized and laid out with the OpenROAD flow scripts for the
ASAP7 platform. The settings are in syn/config.mk and the constraints in
syn/constraint.sdc. ``make synth VARIANT=s`` (or ``d``) runs synthesis in
build/flow_<variant>/, and ``make pnr VARIANT=s`` runs the whole flow through
routing. Both need FLOW_HOME to point to the flow scripts.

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
Top parameter          BRANCHES = 1 (S) or 2 (D)
Memory limit           SYNTH_MEMORY_MAX_BITS = 4096 (flow default)
Macros                 fakeram7_2048x39 in ADDITIONAL_LEFS and ADDITIONAL_LIBS
Corners                CORNER = WC (SS libraries), CORNERS = WC BC
Clock                  clk, period 2563 ps
Port delays            854 ps maximum, 20 ps minimum, on every port except clk
Floorplan              CORE_UTILIZATION = 40, PLACE_DENSITY = 0.55, MACRO_PLACE_HALO = 2 2
====================== =====================================================================

rtl/common/jcs_ram_fakeram.sv is not in the file lists, so config.mk adds it.
The macro is read from its Liberty view, and the platform's Verilog model of
the macro is not given to the front end, because slang would then pass its
parameters to a cell that has none.

The figures in the following sections were measured on the sources of commit
922c799 together with the jcs_acq and jcs_csr sources and the jcs_pilot and
jcs_eq_est changes that were present in the working tree but not yet committed.
Later RTL changes are not reflected.

Memories
========

With JCS_ASAP7_MACROS defined, jcs_ram_sp places an array of more than 4,096
bits on a grid of fakeram7_2048x39 macros (jcs_ram_fakeram). The grid has
ceil(DEPTH / 2048) rows and ceil(WIDTH / 39) columns. The upper address bits
select the row through ce_in, and the row of the last read is registered to
select the output. Smaller arrays stay in flip-flops.

The memory check of ``make synth`` finds no inferred memory above 4,096 bits
in either variant. The largest one left to Yosys is the 3,840-bit table of the
jcs_ddc mixer. All inferred memories and tables together hold 94,468 bits in
variant S and 113,580 bits in variant D, built from flip-flops and logic.
Every variant D figure in this section comes from a synthesis of the previous
configuration, which lacked SYNTH_KEEP_MODULES and so kept a different
hierarchy inside the units.

The table gives the macros of each unit, counted in the netlist of
``make synth``.

=========== ========= ========= =========================================================
Unit        S         D         Arrays
=========== ========= ========= =========================================================
jcs_acq     5         5         correlator delay line
jcs_fft     12        20        2 * BRANCHES + 1 buffers of four 2048-word banks
jcs_pilot   3         3         continual-pilot store (2), path scanner (1)
jcs_eq      7         8         channel store (1 per branch), output buffer (6)
jcs_csr     3         3         continual-pilot table banks, 448 words of 13 bits each
Total       30        39
=========== ========= ========= =========================================================

Note that each continual-pilot bank of jcs_csr uses 7 % of the bits of its macro.

The tiling is simulated against the flip-flop RAM with the testbench
syn/jcs_ram_map_tb.sv and the macro model syn/fakeram7_2048x39.sv. The
testbench compares the read data in the cycle after every read for five
geometries (8192x32, 2048x36, 448x13, 5617x80 and 3000x40) under random
traffic. Both builds report TEST PASSED, with 490,426 reads compared in the
macro build. The command is::

    verilator --binary --timing -DJCS_ASAP7_MACROS --top-module jcs_ram_map_tb \
      rtl/common/jcs_ram_sp.sv rtl/common/jcs_ram_fakeram.sv \
      syn/fakeram7_2048x39.sv syn/jcs_ram_map_case.sv syn/jcs_ram_map_tb.sv

The platform's own Verilog model ORs the write data into the stored word and
reads unknown data while ce_in is low, so it is not used in simulation (the
same testbench fails with it). The read data of a macro is compared only in
the cycle after the read, because the output of a real macro during idle and
write cycles is not defined by the Liberty view. Users of jcs_ram_sp must
capture rdata in that cycle.

Cells and area
==============

The table gives the cells and area of each unit in variant S. They are
measured by ``syn/unit_timing.sh`` on the netlist of ``make synth VARIANT=s``
(OpenROAD report_cell_usage and report_design_area, cell areas from the LEF).
Cells include buffers, inverters and macros. A macro is 3,387 um\ :sup:`2`.

=========== ======== ========== ======== ================= =================
Unit        Cells    Flip-flops Macros   Standard cells    Total area
                                         (um\ :sup:`2`)     (um\ :sup:`2`)
=========== ======== ========== ======== ================= =================
jcs_ddc     40,620   3,977      0        5,118             5,118
jcs_acq     67,831   10,404     5        9,340             26,275
jcs_fft     28,529   2,868      12       3,636             44,280
jcs_pilot   59,239   7,049      3        8,075             18,235
jcs_loop    18,178   2,018      0        2,365             2,365
jcs_eq      52,092   6,393      7        7,034             30,743
jcs_csr     10,906   1,631      3        1,462             11,623
jcs_ofdm    277,395  34,340     30       37,029            138,638
=========== ======== ========== ======== ================= =================

The top level adds no cells of its own. The flow's own report
(reports/.../synth_stat.txt, Liberty areas) gives 137,645 um\ :sup:`2` for
variant S and 176,619 um\ :sup:`2` for variant D (previous configuration).

Timing at synthesis
===================

Timing is measured at the slow corner (ASAP7 RVT SS NLDM libraries and the
macro's Liberty view) on the netlist of ``make synth VARIANT=s``, before
placement. The clock is ideal, wires carry no load, and the period is 2563 ps.
Only paths that start and end at a flip-flop or macro of the unit are counted.
Layout adds wire delay, clock skew and the buffering of large nets, so these
slacks are upper bounds.

The table gives the worst register-to-register slack of each unit and its
path, measured by ``syn/unit_timing.sh``.

=========== ========== ==================================== ========================================
Unit        Slack (ps) Worst path, start to end              Logic on the path
=========== ========== ==================================== ========================================
jcs_ddc     1097       u_farrow horner to product           operand select, 18x17 multiply
jcs_acq     1097       u_corr dlt_pair to acc_pow           12-way accumulator select, 32-bit add
jcs_fft     1170       u_datapath w_im to part_low          19x10 twiddle multiply
jcs_pilot   1014       u_vector stage_vec to stage_vec      two 24-bit CORDIC iterations
jcs_loop    1352       u_mul gain_q to part_lh              17x9 quarter product
jcs_eq      890        u_comb s14_shift to out_i            variable shift, rounding, saturation
jcs_csr     1672       u_seq bank_shadow to table macro     commit check, bank address select
=========== ========== ==================================== ========================================

No unit has a negative slack. The worst path of the whole design is the
jcs_eq path in the table.

Variant D was timed on its synthesis of the previous configuration with
syn/top_sta.tcl, which times the whole design and selects the flip-flops and
macros of each unit by instance name. The table gives the worst slack of each
unit under the same conditions.

=========== ========== ====================================================
Unit        Slack (ps) Worst path, start to end
=========== ========== ====================================================
jcs_ddc     1099       u_farrow horner to product (each branch)
jcs_acq     1215       u_cordic x to x
jcs_fft     1351       u_datapath diff_re to part_high
jcs_pilot   1168       u_rotate stage_rot to stage_rot
jcs_loop    1267       u_calc step_q to pending
jcs_eq      983        u_est out_h_i to u_comb s1_pow_i
jcs_csr     1579       u_seq bank_shadow to u_events counters
=========== ========== ====================================================

Layout
======

``make pnr VARIANT=s`` was started on the netlist of the previous
configuration, which differs only in SYNTH_KEEP_MODULES (the hierarchy kept
inside the units), with a virtual memory limit of 16 GB on the flow. The
floorplan stage finished with the core sized for 40 % utilization and the 30
macros placed. Its report gives a worst setup slack of 638 ps on the port path
from rst_n to pready (pready is pready_q AND rst_n in jcs_csr) and a worst hold
slack of -1.9 ps at a macro input at the BC corner, before clock tree synthesis
and hold repair. Global placement was still running when this section was
written, so no placed or routed result, post-layout timing or power is given.
Variant D was synthesized but not laid out.
