==============================
Implementation (ASAP7)
==============================

.. sectnum::

Flow
====

The block is synthesized with the OpenROAD flow scripts for the ASAP7
platform and timed with OpenSTA. The settings are in syn/config.mk and the
constraints in syn/constraint.sdc. ``make synth`` runs Yosys synthesis of the
whole design in variant D (``VARIANT=s`` selects variant S) in
$(BUILD)/flow_<variant>/, then times the netlist at the slow corner with
syn/top_sta.tcl and prints the table of scripts/synth_summary. The summary
fails when a section of the timing report is missing or a setup slack is
negative. With UNIT set, ``make synth`` synthesizes that unit alone as
``make pnr`` does and prints its cells and macros from the flow's
synth_stat.txt, and fails when the report has no cell count. The unit is
timed by ``make pnr`` and ``make pnr-sta``. FLOW_HOME must point to the flow scripts, and FLOW_CORES (4 by
default) sets the cores given to the flow.

The whole design is too large for one layout on the 24 GiB machines of the
project, so ``make pnr UNIT=<unit>`` lays out one unit as its own design, from
the same config.mk and SDC, in $(BUILD)/flow_<variant>_<unit>/. Yosys reads the
unit as the top with --allow-toplevel-iface-ports, so that every interface port
becomes a set of flat ports named after the interface and its signal
(cfg.restart), with the direction of its modport. No wrapper is needed. A
unit that has the parameter BRANCHES (jcs_acq, jcs_fft, jcs_pilot, jcs_eq) gets
the branch count of its variant, and the flow stops when UNIT names no file of
the variant's file list. The
flow runs from synthesis to the final report, syn/unit_sta.tcl then times the
routed design with its extracted parasitics at both corners and counts the
unrouted nets, and scripts/pnr_check prints one line per figure. pnr_check
fails when a figure is missing from the reports, a net is unrouted, the router
reports a DRC violation or a setup or hold slack is negative.

The table lists the settings.

====================== =====================================================================
Setting                Value
====================== =====================================================================
Platform               asap7, RVT cells, NLDM libraries
Front end              SYNTH_HDL_FRONTEND = slang, SYNTH_ARGS = -noabc
Hierarchy              SYNTH_HIERARCHICAL = 1, jcs_acq, jcs_fft, jcs_pilot, jcs_loop, jcs_eq
                       and jcs_csr kept by SYNTH_KEEP_MODULES, jcs_ddc kept by size
                       (whole design), SYNTH_HIERARCHICAL = 0 (one unit)
Unit top               DESIGN_NAME = UNIT, SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
Sources                rtl/jcs_<variant>.f and rtl/common/jcs_ram_fakeram.sv
Define                 JCS_ASAP7_MACROS, JCS_ASAP7_REGFILE
Top parameter          BRANCHES = 2 (D, default) or 1 (S), of jcs_ofdm or of a unit that has it
Memory limit           SYNTH_MEMORY_MAX_BITS = 4096 (flow default)
Macros                 fakeram7_2048x39 and fakeregfile_64x64 in ADDITIONAL_LEFS and ADDITIONAL_LIBS
Corners                CORNER = WC (SS libraries), CORNERS = WC BC
Floorplan              CORE_UTILIZATION = 40, or a fixed die for jcs_csr and jcs_fft,
                       PLACE_DENSITY = 0.55, MACRO_PLACE_HALO = 2 2
====================== =====================================================================

A core sized from the cell area at 40% utilization is 121 um wide for
jcs_csr, too small for its macro of 20.3 by 166.6 um, and would leave the
standard cells of jcs_fft at 7% density, because its macros make up 90% of its
area. These two units get a fixed die instead, sized so that the macros fit
with their halo and the standard cells fill about a third of the remaining
core. The core keeps a margin of 1 um inside the die. Every other unit keeps
the utilization setting, which gives jcs_acq, jcs_pilot and jcs_eq a core of
more than 230 um square, taller than the macro. The table gives the fixed dies.

=========== ========= ============= ============= =========================
Unit        Variant   Die (um)      Macros        Standard-cell density
=========== ========= ============= ============= =========================
jcs_csr     S and D   62 x 182      1             36% (S)
jcs_fft     S         302 x 214     12            32%
jcs_fft     D         262 x 392     20            25%
=========== ========= ============= ============= =========================

Standard-cell density is the cell area of synthesis over the core area left
after the macros and their halos.

rtl/common/jcs_ram_fakeram.sv is not in the file lists, so config.mk adds it.
The macro is read from its Liberty view, and the platform's Verilog model of
the macro is not given to the front end, because slang would then pass its
parameters to a cell that has none.

Constraints
===========

One clock (clk) with a period of 2563 ps is defined. Every other port has a
maximum delay of 854 ps (a third of the period) and a minimum delay of 20 ps,
on inputs and outputs alike. At the top level the logic outside registers every
port. A unit laid out on its own gets the same budget on its interface ports,
which face the neighbouring units. The reset is released by a synchronizer
outside the block and gets the data budget too, so its buffer tree to every
flip-flop is timed in layout like any other path.

The SDC holds no timing exception. The timing script of ``make synth`` adds
one: paths from rst_n are not timed before placement, because the reset net
drives every flip-flop and is buffered only during layout. Every other path,
ports included, is timed. Clocks are ideal and wires carry no load at that
stage. The layout is timed with propagated clocks and extracted parasitics,
reset paths included.

Memories
========

With JCS_ASAP7_MACROS defined, jcs_ram_sp places an array of more than 4,096
bits on a grid of fakeram7_2048x39 macros (jcs_ram_fakeram). The grid has
ceil(DEPTH / 2048) rows and ceil(WIDTH / 39) columns. The upper address bits
select the row through ce_in, and the row of the last read is registered to
select the output. Smaller arrays stay in flip-flops.

The flow's memory check passes in both variants. In variant S the largest
array left to Yosys is the 3,840-bit table of the jcs_ddc mixer. The lookahead
FIFO of jcs_eq_est, 7,752 bits in variant D, sits on register-file macros
(jcs_ram_rf below). The check has not been run on variant D since the FIFO
grew.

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

jcs_ram_rf is a two-port register file with one write and one registered
read per cycle. With JCS_ASAP7_REGFILE defined it places the words on
fakeregfile_64x64 macros, ceil(WIDTH / 64) side by side in each of
ceil(DEPTH / 64) rows, with every write mask bit set. The upper address bits
select the row that is written, and the row of the last read is registered to
select the output. Otherwise it is built from flip-flops. The lookahead FIFO
of jcs_eq_est (76 bits, 68 words in variant S and 102 in variant D) takes
four macros, and the residue sums of jcs_pilot_search (46 bits, 32 words)
take one. syn/config.mk sets the define
and lists the macro's LEF and Liberty files. The macro model syn/fakeregfile_64x64.sv
takes the read address and write at the same clock edge, and a read of the
word being written returns the old word, which jcs_eq_wait never uses.
The macro's Liberty view gives no pin functions, so the model takes wen_in
and ren_in as active high and wmask_in as a bit mask, and the gate-level
runs rest on that reading.

Cells and area
==============

The table gives the cells and area of each unit, measured by
``make synth VARIANT=s`` and ``make synth``. The variant S run was made on
commit e705e99 of main, whose RTL is that of commit 8b42f6d, the source of
the layouts below. The variant D run was made earlier in this release, on
older sources without the noise measurement of jcs_eq. Cells include
buffers, inverters and macros, and the area is the Liberty area of the cells.
A macro is 3,354 um\ :sup:`2`. The jcs_ddc figures of variant D count both
instances.

=========== ========= ========= ================= =================
Unit        Cells S   Cells D   Area S            Area D
                                (um\ :sup:`2`)    (um\ :sup:`2`)
=========== ========= ========= ================= =================
jcs_ddc     40,018    80,172    5,053             10,124
jcs_acq     70,754    70,806    26,541            26,571
jcs_fft     34,260    36,761    44,643            71,739
jcs_pilot   87,322    110,613   21,815            24,794
jcs_loop    22,555    21,880    2,892             2,812
jcs_eq      105,447   83,758    37,456            38,184
jcs_csr     18,231    17,577    5,768             5,718
jcs_ofdm    378,587   421,567   144,167           179,942
=========== ========= ========= ================= =================

The top level adds no cells of its own.

jcs_acq was made smaller after these runs by holding its per-pair state in
rings (acq.rst, sections "Running sums" and "Peak trackers"). Its synthesis
as a design of its own, the flow's synth step with UNIT=jcs_acq VARIANT=s as
``make pnr`` runs it, gives 54,329 cells and 24,672 um\ :sup:`2` on commit
dc7d100, against 70,543 cells and 26,511 um\ :sup:`2` for the same step on
the sources of e705e99. Variant D was not synthesized again. On that netlist
the worst setup slack at the slow corner is 437 ps, on a path from the
cfg.cfg input port (854 ps of outside delay) through the threshold multiply
into the tracker ring, and 906 ps between flip-flops, in u_metric u_cordic x.
The same timing of the e705e99 unit netlist gives 404 ps and 968 ps.

The correlator energy was then formed from two squares of the sample
differences instead of four squares (commit b33d788). The same synthesis
gives 54,296 cells and 24,666 um\ :sup:`2`, a worst setup slack of 497 ps
(cfg.cfg input port to u_peak thr_valid) and 1,095 ps between flip-flops, in
u_metric u_cordic. u_corr falls from 15,668 to 14,636 cells, but u_metric,
whose sources did not change, rises from 13,251 to 14,216, so the total moves
by less than the variation of the mapping between runs. That variation also
hides a change that carried the sample time of the metric pipeline in two
registers instead of in every stage, which gave 54,837 cells and was not kept.

In variant D the unit is built with BRANCHES = 2 and the second fs port set.
``make synth UNIT=jcs_acq VARIANT=d`` on f61b4ab gives 66,294 cells and five
fakeram7_2048x39 macros, which is above the size the flow lays out on this
machine. It was not timed.

jcs_pilot was made smaller with its outputs kept bit-exact (pilot.rst). The
offset search adds each magnitude to the candidates it serves from a history
of 17 indices instead of 33, the pattern energies are read from the residue
sums, the six coherence squares of a branch share one multiplier, and the
residual angle of the rotation CORDIC is carried only as wide as its bound.
The flow's synth step with UNIT=jcs_pilot VARIANT=s gives 78,478 cells and
20,713 um\ :sup:`2` on commit c55a35d, against 88,272 cells and 21,913
um\ :sup:`2` for the same step on the sources of a151b17. Variant D was not
synthesized again. On the c55a35d netlist the worst setup slack at the slow
corner is 530 ps, on a path from the cfg.cfg input port (854 ps of outside
delay) into u_scan peak_threshold, and 942 ps between flip-flops, in u_rotate
stage_rot. The same timing of the a151b17 unit netlist gives 444 ps and 930 ps.

The 32 residue sums of the pattern search then moved into jcs_ram_rf, with
the word written in the previous cycle forwarded and a flag per word that
marks it unused at the first carrier. With JCS_ASAP7_REGFILE and the LEF and
Liberty files of fakeregfile_64x64 given on the make command line, the same
synth step gives 70,629 cells and 19,879 um\ :sup:`2` on commit 94e7b61,
with one fakeregfile_64x64 and three fakeram7_2048x39 macros. ``make synth
UNIT=jcs_pilot VARIANT=s`` with the define and the macro in syn/config.mk
gives the same 70,629 cells on the sources of f88f7f4. The worst
setup slack at the slow corner is 310 ps, on the same kind of path from the
cfg.cfg input port into u_scan peak_threshold, and 891 ps between registers,
from u_search read_address to the write data of the register file.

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
jcs_acq     1085   1005   u_metric u_cordic x to y
jcs_fft     1331   1206   u_datapath diff_re to part_high
jcs_pilot   920    826    u_vector stage_vec of one stage to the next
jcs_loop    1330   1277   u_calc u_mul operand_q to part_hl
jcs_eq      622    864    u_comb s14_shift to out_i
jcs_csr     1701   1741   u_seq bank_shadow to cfg
jcs_ofdm    622    826    the jcs_pilot path above
Inputs      965    1011   paddr to u_csr cfg
Outputs     1575   1577   u_eq u_out tvalid_q to m_axis_tvalid
=========== ====== ====== ==============================================

In variant S the worst path of the design runs in the noise
measurement of jcs_eq, from u_noise step to gain_sum. No path has a negative
setup slack, so no path was sent back for pipelining. The worst hold slack at
the slow corner is 22.3 ps in both variants, from the pwdata port to the
restart flag of jcs_csr. Layout adds wire delay, clock
skew and the buffering of large nets, so these slacks are upper bounds.

Layout
======

Units
-----

Each unit is laid out on its own with ``make pnr UNIT=<unit> VARIANT=s`` on a
clean copy of the sources, in the order jcs_loop, jcs_csr, jcs_fft and jcs_ddc
(the units under 60,000 cells). The flow places the unit's macros with
MACRO_PLACE_HALO = 2 2, places and sizes the cells, builds the clock tree,
repairs setup and hold at both corners and routes. scripts/pnr_check prints
the figures of a finished run. Cells are the standard cells without tap,
filler and decap cells, and utilization is the area of cells and macros over
the core area. Wall time is summed and peak memory taken over the steps of the
flow.

jcs_loop, jcs_csr and jcs_ddc have routed results. The table gives the state
of each layout. The jcs_fft run was made on the RTL of commit a151b17, with
FLOW_CORES = 2 on six of the eight cores, the jcs_csr run on 8ff05a4 with
FLOW_CORES = 2 on an otherwise idle machine, and the jcs_ddc run on b8fbd4f
with FLOW_CORES = 2 beside simulations on the other cores.

=========== ========== ==================================================================
Unit        Commit     State
=========== ========== ==================================================================
jcs_loop    5160190    routed, make pnr passed (scripts/pnr_check)
jcs_csr     8ff05a4    routed, make pnr passed (scripts/pnr_check)
jcs_fft     293add7    globally routed, detailed routing not started, for lack of memory
jcs_ddc     b8fbd4f    routed, make pnr passed (scripts/pnr_check)
jcs_acq     ce8a44f    globally routed (54,296 cells after synthesis), detailed routing
                       not started, for lack of memory
=========== ========== ==================================================================

The jcs_loop run started at the flow's synthesis with FLOW_CORES = 2 beside
model runs and simulations on the other cores.

The table gives the jcs_loop figures of ``make pnr UNIT=jcs_loop VARIANT=s``,
as scripts/pnr_check prints them from the routed design with parasitics
estimated by the flow. Wall time and memory come from the flow's logs.

======================================= =====================================================
Figure                                  jcs_loop, variant S, 5160190, routed
======================================= =====================================================
Standard cells (without tap cells)      24,495
Macros                                  0
Cell area                               3,122 um\ :sup:`2`
Utilization                             43.1%
Routed nets                             24,836 of 24,836
Router DRC violations                   0
Setup WNS / TNS, WC                     +378.8 ps / 0 ps, sync.boundary to u_calc.pending[23]
Setup WNS / TNS, BC                     +1,134.2 ps / 0 ps, sync.boundary to u_calc.pending[23]
Hold WNS / TNS, WC                      +63.4 ps / 0 ps, err.valid to terr_abs_q[2]
Hold WNS / TNS, BC                      +22.6 ps / 0 ps, err.valid to terr_abs_q[2]
Wall time                               0.74 h over 19 steps
Peak memory                             7.1 GiB, in detailed routing
======================================= =====================================================

The worst setup paths start at input ports, which carry 854 ps of outside
delay, and have more than 360 ps of margin at the slow corner, so the unit
needs no pipelining. After global routing the estimate had shown -0.2 ps of
hold slack at the fast corner on a path from acq.frac_word (make pnr-sta
UNIT=jcs_loop VARIANT=s STAGE=5_1_grt, with wires then estimated from the
placement). The routed design repairs it, and no hold margin was set in
config.mk. make pnr-sta now estimates the wires of the 5_1_grt stage from the
global routes (route.guide), as the flow's own repair does.

One later change of jcs_loop is not in this layout: guard centering takes the
smaller and the larger of prof_first and prof_last without 0 (two
comparisons in jcs_loop.sv). The unit was not laid out again after it.

The table gives the jcs_csr figures of ``make pnr UNIT=jcs_csr VARIANT=s`` on
8ff05a4, as scripts/pnr_check prints them.

======================================= =====================================================
Figure                                  jcs_csr, variant S, 8ff05a4, routed
======================================= =====================================================
Standard cells (without tap cells)      19,858
Macros                                  1
Cell area                               5,970 um\ :sup:`2`
Utilization                             55.4%
Routed nets                             19,995 of 19,995
Router DRC violations                   0
Setup WNS / TNS, WC                     +286.0 ps / 0 ps, paddr[6] to cfg.pilot[1011]
Setup WNS / TNS, BC                     +1,076.8 ps / 0 ps, paddr[6] to cfg.pilot[1005]
Hold WNS / TNS, WC                      +103.7 ps / 0 ps, u_events.counters[226] to itself
Hold WNS / TNS, BC                      +32.4 ps / 0 ps, rst_n to u_events.counters[162]
Wall time                               0.85 h over 19 steps
Peak memory                             6.8 GiB, in detailed routing
======================================= =====================================================

The hold paths from input ports that showed -3.9 and -6.7 ps after global
routing on 7f810a1 are repaired in the routed design, so no hold margin is
set in config.mk.

The table gives the jcs_ddc figures of ``make pnr UNIT=jcs_ddc VARIANT=s`` on
b8fbd4f, as scripts/pnr_check prints them. The sources of jcs_ddc are the
same in this tree.

======================================= =====================================================
Figure                                  jcs_ddc, variant S, b8fbd4f, routed
======================================= =====================================================
Standard cells (without tap cells)      38,724
Macros                                  0
Cell area                               5,064 um\ :sup:`2`
Utilization                             41.0%
Routed nets                             38,644 of 38,644
Router DRC violations                   0
Setup WNS / TNS, WC                     +29.7 ps / 0 ps, sync.boundary to u_farrow.pending[8]
Setup WNS / TNS, BC                     +967.4 ps / 0 ps, sync.boundary to u_farrow.pending[8]
Hold WNS / TNS, WC                      +66.4 ps / 0 ps, u_mixer.base[6] to u_mixer.address[6]
Hold WNS / TNS, BC                      +31.5 ps / 0 ps, u_mixer.base[6] to u_mixer.address[6]
Wall time                               1.11 h over 19 steps
Peak memory                             10.8 GiB, in detailed routing
======================================= =====================================================

The earlier run on d711e26 failed on one endpoint, bit 31 of the NCO
frequency word, by 6.6 ps of setup slack at WC. That path ran from the IF
word port, with 854 ps of outside delay and 19 hold buffers for the 20 ps
hold budget of the port, through the 32-bit word adder. jcs_ddc_nco now
registers the IF word, the landing, the correction and the update before the
adder, and on b8fbd4f the word has +955.8 ps of setup slack at WC (timed on
the routed design with the flow's STA, outside make pnr). The tightest path
is now sync.boundary into the Farrow pending adder, an input port straight
into an adder like the old one, with 29.7 ps to spare.

The first jcs_csr run stopped at the floorplan, because a core sized from the
cell area was 121 um square and the macro is 166.6 um tall (IFP-0002). With
the fixed die the macro placer put the macro at the lower right corner, and
the run passed floorplan, placement, clock tree and global routing. The first
jcs_fft run with the fixed die stopped at the power grid, because the macro
placer had staggered the macros into two groups and left a sliver of rows
between them that the grid could not reach (PDN-0179). With the macros in one
row from the lower left corner (syn/macro_rows.tcl) the grid was built.

The table gives the figures after global routing, measured by
``make pnr-sta UNIT=<unit> VARIANT=s STAGE=5_1_grt`` with wires estimated from
the global routes. They are not routed results. The flow's own repair after
global routing reported no hold violation in either unit.

======================================= ============================================= =============================================
Figure                                  jcs_csr, 7f810a1                              jcs_fft, 293add7
======================================= ============================================= =============================================
Standard cells (without tap cells)      19,128                                        39,961
Macros                                  1                                             12
Cell and macro area                     5,939 um\ :sup:`2`                            45,694 um\ :sup:`2`
Utilization                             55.1% of a 10,778 um\ :sup:`2` core           72.0% of a 63,499 um\ :sup:`2` core
Setup WNS / TNS, WC                     +772.9 ps / 0 ps, paddr[1] to shadow[161]     +449.8 ps / 0 ps, cfg.restart to u_ctrl ld_data[18]
Setup WNS / TNS, BC                     +1,268.2 ps / 0 ps, paddr[3] to shadow[161]   +1,145.2 ps / 0 ps, cfg.restart to u_ctrl ld_data[18]
Hold WNS / TNS, WC                      -3.9 ps / -3.9 ps, paddr[5] to                +51.7 ps / 0 ps, u_datapath wr_data[71] to the
                                        u_tables.op_addr[3]                           wd_in[35] of macro g_buf[1] g_bank[1]
Hold WNS / TNS, BC                      -6.7 ps / -11.8 ps, cfg.tbl_rd to the         -3.9 ps / -3.9 ps, u_datapath wr_data[71] to the
                                        macro's ce_in                                 wd_in[35] of macro g_buf[1] g_bank[1]
Wall time to global routing             0.98 h over 14 steps                          1.93 h over 14 steps
Peak memory to global routing           0.92 GiB, in global routing                   1.66 GiB, in global routing
======================================= ============================================= =============================================

The negative hold slacks of jcs_csr are on paths from input ports, which carry
20 ps of outside delay against a clock tree of 120 to 180 ps. If the routed
design keeps them, the hold repair needs a margin (HOLD_SLACK_MARGIN in
config.mk) and the run must be repeated from the clock tree. No margin was set
in this release, because the routed result was not in when it was closed.
jcs_fft shows -3.9 ps at the fast corner from a datapath flip-flop to the
write data of a macro, and global routing left no overflow.

Units not laid out
------------------

jcs_pilot and jcs_eq were not laid out, because detailed routing would not
fit in the memory of the machine beside the other work on it. Their unit
synthesis in variant S with their register-file macros gives 70,629 and
79,643 cells (section "Cells and area" and known_issues.rst). jcs_acq, at
54,296 cells, was taken through global routing with FLOW_CORES = 2 (40
minutes for global routing, peak 1.9 GiB over every step). There ``make
pnr-sta UNIT=jcs_acq VARIANT=s STAGE=5_1_grt`` gives a setup slack of +4.4
ps at the slow corner and +925.8 ps at the fast corner, both from the
cfg.cfg input port through the threshold multiply into the tracker ring, and
a hold slack of +41.7 ps and -3.5 ps, from a flip-flop to the write data of
the delay-line macro. The setup path started with 854 ps of outside delay.
jcs_acq_peak now registers the threshold factor before both multiplies, so
that path starts at a flip-flop. The unit was not laid out again with the
register.

Memory is set by detailed routing. Every earlier step of the jcs_ddc run
(38,923 cells after synthesis, FLOW_CORES = 2) stayed below 1.3 GiB, and the
table gives its peak per step from the flow's logs.

=========================== ============= ==============
Step                        Wall time     Peak memory
=========================== ============= ==============
Synthesis (1_1 to 1_synth)  3.2 min       0.36 GiB
Floorplan (2_1 to 2_4)      1.6 min       0.47 GiB
Placement (3_1 to 3_5)      13.6 min      0.82 GiB
Clock tree (4_1)            3.4 min       0.76 GiB
Global routing (5_1)        32.5 min      1.21 GiB
Detailed routing (5_2)      running       8.8 GiB so far
=========================== ============= ==============

Detailed routing of jcs_ddc had reached 50% of its first pass after 70
minutes when the release was closed, with a high-water mark of 8.8 GiB, so
its final peak is not known. The jcs_loop run (23,590 cells, FLOW_CORES = 4)
peaked at 7.3 GiB in detailed routing, 0.32 MiB per cell. At that ratio
jcs_acq, jcs_pilot and jcs_eq would need about 17, 24 and 29 GiB, and a unit
fits in 12 GiB (half of the machine) at about 39,000 cells. The routed cell
count is higher than that of synthesis by the buffers of the hold repair (7%
in jcs_csr).

The table gives the five largest parts of each unit,
measured by ``make contributors VARIANT=s`` on the netlist of
``make synth VARIANT=s`` (commit e705e99).
Every register bit, macro and output port claims the gates of its input cone
that no earlier one has claimed, so each gate is counted once. A part is a
sub-module instance or a register array (the register name without its bit
indices). The jcs_pilot rows come from scripts/cell_contributors, the script
of ``make contributors``, on the unit netlist of commit 94e7b61 above.

=========== =========================== ======== ====== ===========================================
Unit        Part                        Cells    Share  Contents
=========== =========================== ======== ====== ===========================================
jcs_acq     u_peak                      22,659   41.7%  twelve peak trackers and streaks, one pair
                                                        per cycle, state in two rings (tr 9,141
                                                        cells, cs 5,034)
jcs_acq     u_corr                      15,668   28.8%  lag products and the running sums of the
                                                        twelve pairs (acc_re, acc_im, acc_pow:
                                                        5,343 cells)
jcs_acq     u_metric                    13,251   24.4%  normalization, CORDIC (u_cordic.x alone
                                                        4,621 cells), divider
jcs_acq     u_win                       2,036    3.7%   window generator
jcs_acq     unit level                  715      1.3%   branch inputs, state machine, status
jcs_pilot   u_search                    17,234   24.4%  33 candidate scores (score 6,625 cells),
                                                        scan and pattern choice, residue sums in a
                                                        register file
jcs_pilot   u_rotate (stage_rot)        12,919   18.3%  rotation CORDIC unrolled for one carrier
                                                        per cycle (stage_rot 10,713)
jcs_pilot   u_vector (stage_vec)        11,323   16.0%  vectoring CORDIC unrolled for one carrier
                                                        per cycle (stage_vec 10,012)
jcs_pilot   u_slope                     8,977    12.7%  weighted slope, branch coherence
jcs_pilot   u_setup                     6,324    9.0%   symbol parameters (sym 3,565)
jcs_eq      u_comb                      33,393   41.9%  complex products, alignment, reciprocal
                                                        with Newton step, CSI, one carrier per cycle
jcs_eq      u_est                       20,531   25.8%  store rotation CORDIC (u_rotate.x 3,231
                                                        cells), interpolation, head register
jcs_eq      u_noise                     18,067   22.7%  pilot terms on three multipliers, weight
                                                        update
jcs_eq      unit level                  3,461    4.3%   input register, pass rules, events
jcs_eq      u_grid                      2,235    2.8%   grid read sequence
=========== =========================== ======== ====== ===========================================

The plan's throughput rules are that a unit on the sample path finishes each
sample within 24 cycles (12 per branch sample in variant D) or holds an input
FIFO and averages at most 47 (23), and that carrier work fits about 22 to 25
cycles per branch carrier in variant D.

In jcs_acq the work is already shared in time. The trackers, the sums and the
metric pipeline handle one pair per cycle, twelve pairs within the 21-cycle
access schedule of a sample, so the throughput needs one metric pipeline and
one tracker pipeline and no more. The per-pair state turns in rings, one
place per pair visit, so it needs no read multiplexer or write decoder. The
jcs_acq rows of the table come from ``make contributors`` run on the unit's
own netlist of commit dc7d100 (54,329 cells), and the unit is below the
layout limit. Most of its remaining cells are the flip-flops of the 2,988
ring bits of u_peak and the 1,152 of u_corr, each with its shift enable and
synchronous clear, and the unrolled CORDIC, divider and products, which the
throughput needs. The unit has not been laid out.

The throughput of jcs_pilot and jcs_eq does not need the unrolled datapaths,
because the plan leaves 22 to 25 cycles per branch carrier in variant D, but
their input does. jcs_fft reads a symbol out at one carrier per cycle, and the
carrier interface (jcs_car_if) has no ready, so both CORDICs of jcs_pilot, the
store rotation and the combiner of jcs_eq must take one carrier per cycle. A
ready on the carrier interface and a read-out spread over the symbol would let
an iterative CORDIC of nine cycles replace each unrolled one and let the 33
scores of the integer offset search share a few adders. The lookahead FIFO of
jcs_eq is below the 4,096-bit macro limit but is kept in a register file.
These are changes to the units' architecture and were not made here.

The jcs_eq rows of the table come from scripts/cell_contributors (the script
of ``make contributors``) run on the unit's own netlist of ``make synth
UNIT=jcs_eq VARIANT=s`` on the RTL of commit ccaaf16, with JCS_ASAP7_REGFILE
and the LEF and Liberty files of fakeregfile_64x64 given on the make command
line (79,643 cells, two fakeregfile_64x64 and seven fakeram7_2048x39 macros).
``make synth UNIT=jcs_eq VARIANT=s`` with the define and the macro in
syn/config.mk gives the same 79,643 cells on the sources of f88f7f4.
The cells are read from the flow's synth_stat.txt. The unit has two changes
against commit e705e99. The noise unit shares its multipliers in time (eq.rst,
section "Implementation"), which brings u_noise from 29,795 to 18,067 cells,
and the lookahead FIFO sits in register-file macros, which removes the 8,939
cells of u_wait.mem and the read multiplexer that the head register claimed.
With only the first change (commit 214281d, FIFO in flip-flops) the unit has
93,944 cells, and the FIFO in flip-flops behind jcs_ram_rf, which the flow
built before syn/config.mk defined JCS_ASAP7_REGFILE, gives 94,268
(commit 15c832a). The worst setup slack of the three netlists at 2563 ps, in
that order and timed by OpenSTA at the slow corner with syn/constraint.sdc, is
positive (91, 102 and 165 ps, from the cfg.restart port to u_noise, whose
input delay takes a third of the period, and 794, 801 and 836 ps between
registers). The unit stays above 60,000 cells because u_comb, the store
rotation and the interpolation take one carrier per cycle, which the carrier
interface needs.

jcs_pilot stays above 60,000 cells because its two CORDICs and the 33
offset scores, which take one carrier or one magnitude per cycle, hold about
31,000 of its cells, and the carrier interface needs that rate.

Gate-level simulation
=====================

Both runs take the variant S netlist of ``make synth VARIANT=s`` (1_2_yosys.v
of the flow) and model the macro with syn/fakeram7_2048x39.sv. They are
outside CI.

The netlist was synthesized from the RTL of commit a1113e8. Its pilot unit
leaves ctl.profile_symbols unconnected and its loop never reads
acq.peak_branch, while the RTL of e705e99 and later uses both. The changes of
jcs_eq, jcs_loop and jcs_pilot made after a1113e8 have not been simulated at
gate level.

Reset from X
------------

``make gate-reset`` simulates the netlist in Icarus with the platform's cell
models (verilog/stdcell, the RVT files and empty.v), without any random
initialization, so every flip-flop and macro word starts unknown. The
testbench dv/gate/tb_gate_reset.sv holds rst_n low for 4 cycles with the
inputs idle, then checks in every cycle for 2,104 cycles that m_axis_tvalid,
m_axis_tlast, m_axis_tuser, pready, pslverr and irq are known. In that time it
waits out the table clear, reads CTRL and the unmapped address 0xF00, and
strobes the ADC every six cycles.

The run on the netlist of a1113e8 passes, as the table shows. It took 17
minutes of wall time on the loaded machine and 3.7 GiB.

================ ============================== ======================================
Output           Unknown cycles after reset     Note
================ ============================== ======================================
m_axis_tvalid    0 of 2,104
m_axis_tlast     0 of 2,104
m_axis_tuser     0 of 2,104
pready           0 of 2,104                     CTRL read 0x00000030, 0xF00 read with
pslverr          0 of 2,104                     pslverr high, both without wait state
irq              0 of 2,104
================ ============================== ======================================

An earlier netlist (commit 61303a4) left m_axis_tlast and m_axis_tuser
unknown in all 2,104 cycles, because their registers in jcs_eq_out had no
reset. Both are reset in this release.

Top-level test
--------------

``make gate-top`` runs the stimulus of top_pair_m1g1 (mode 1, guard 1/8, 18
symbols, the first symbols after lock checked against the model) through the
unchanged top-level testbench dv/tb/tb_top.sv and its run script, with the
netlist in place of the RTL. syn/gate_flat.tcl reads the cells' functions from
the slow-corner Liberty files, flattens the netlist and exports the buses that
the testbench and the bound checker jcs_top_chk look at as ``obs_`` ports. A
stand-in top (dv/gate/jcs_ofdm.sv) rebuilds those buses under their RTL names
around the netlist.

The exports are taken before any clean-up of the flat netlist. A clean-up
keeps one name per net, and the names it keeps are mostly those of unit
ports, so bus names such as sync_bus.running would be lost. A unit port that
keeps its whole vector under one name (u_farrow.out_i) is exported at the
width of its wire.

Verilator translates the stand-in and the testbench in one step and the
generated files are compiled in the next, each file on its own with a
precompiled class header of 15 MB. The grouped compile units of the RTL
build did not finish at -O2, and parsing the class header alone takes about a
minute. The compile runs at -O0, because one generated file, compiled without
the precompiled header, took 46 s at -O0 and 96 s at -O1. The table gives the
figures of each step on the netlist of a1113e8, measured with /usr/bin/time
under nice 10 with two jobs on a machine with a load average near 30.

=========== ========================== =========== =========== ===========================
Step        Target                     Wall time   Peak memory Result
=========== ========================== =========== =========== ===========================
Flattening  build/gate/jcs_ofdm_gate.v 11 min 46 s 7.1 GiB     80 MB flat netlist
Translation build/gate/top/Vtb_top.mk  8 min 12 s  5.0 GiB     206 C++ files, 203 MB
Compile     build/gate/top/Vtb_top     9 min 34 s  0.6 GiB     simulator of 30 MB
Simulation  make gate-top              not ended   35 MB       251 cycles per CPU second
=========== ========================== =========== =========== ===========================

The test has no verdict in this release and counts as failed. The stimulus
lasts about 2.2 million cycles (6 cycles per ADC sample for 313,937 samples,
then the drain), so the -O0 simulator needs about 2.4 hours of CPU time. On
the loaded machine it got under half a core, and the run started at 00:57 UTC
had not ended at 02:30 UTC, after 49 minutes of CPU time (about 730,000
cycles). A verdict within a working session needs a faster simulator (an -O1
or -O2 build, not tried) or a quieter machine.

The RTL of a1113e8 passes the same stimulus in the same testbench with a
design MER of 51.61 dB against 42.36 dB for the model, over 5 compared
symbols. It was built by hand from that commit's RTL and checkers with the
plusargs of ``make run-top_pair_m1g1``. Against that reference the netlist
has been compared at two points. The carrier dump of jcs_top_chk (fft.txt) of
the unfinished run held the first 1,254 of the 1,405 carriers of window 0 at
02:30 UTC, identical to those of the RTL in value, exponent, state and offset.
The Farrow output was compared in the sample dump of the timing monitor,
which records each sample with its instant. A run of 200,000 cycles with the
same stimulus and seed and a dump of 4,000 samples, stopped at 02:22 UTC, had
put out 2,931 samples up to ADC sample 23,499, identical in instant and value
to those of the RTL.

The flat netlist of the table exported u_farrow.out_i and out_q as one bit
each, so the Farrow comparison was run on a second build of the same netlist
with the export fixed (flattening 21 minutes, translation and compile 30
minutes). The testbench reads those two nets only for the sample dump, which
``make gate-top`` does not request.
