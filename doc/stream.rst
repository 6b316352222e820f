Output stream
=============

The equalized carriers leave on one AXI4-Stream master port in the clock
domain of clk. Every output symbol is one packet, with the carriers in
ascending index from 0 to K - 1, data carriers and pilots alike, and TLAST on
carrier K - 1 (K = 1404 * 2^mode + 1). The stream has no TKEEP, TSTRB, TID or
TDEST. The table lists the ports.

================ ========= ===== ===============================================
Port             Direction Width Use
================ ========= ===== ===============================================
m_axis_tdata     out       64    carrier value and CSI
m_axis_tuser     out       42    symbol and carrier fields
m_axis_tlast     out       1     last carrier of the symbol
m_axis_tvalid    out       1     beat valid
m_axis_tready    in        1     sink ready, any pattern
================ ========= ===== ===============================================

Beat format
-----------

The table gives the fields of TDATA and TUSER. I and Q are two's complement
with 12 fractional bits (Q3.12), so a unit-power constellation has an RMS
amplitude of 4096 LSB per complex carrier and a pilot of boost 4/3 reads
+-5461. CSI is unsigned. The equations behind each field are given in the
equalizer specification (eq.rst).

============== ======== =========================================================
Field          Bits     Content
============== ======== =========================================================
I              [15:0]   in-phase part of the equalized carrier, Q3.12
Q              [31:16]  quadrature part of the equalized carrier, Q3.12
CSI            [43:32]  combined SNR, min(4095, floor(P * S / 2^8))
(zero)         [63:44]  always zero
Symbol         [15:0]   TUSER, symbol number of the window (desc.symbol)
Carrier        [28:16]  TUSER, carrier index 0 to K - 1
Window shift   [40:29]  TUSER, signed window shift applied at this window
                        (desc.shift), whole Fs samples
Discontinuity  [41]     TUSER, set on every beat of a packet that follows a
                        discontinuity
============== ======== =========================================================

P is the combined signal-to-noise ratio of the carrier, the sum over the
branches combined of ``w_b * |H_b|^2``, where w_b is the inverse of the noise power
that each branch measures on its own pilots (eq.rst). S is the register
CSI_SCALE (csi_scale) of the symbol's configuration generation. The reset value
S = 256 gives floor(P), one CSI unit per unit of SNR, and the field saturates at
36.1 dB. P does not depend on the input level, so the CSI of a given channel
quality is the same in both variants and at every gain setting. A symbol whose
generation is neither the active one nor the one before it takes the scale of
the one before it.

The symbol number, window shift and discontinuity flag are the same on every
beat of a packet. Symbol numbers count windows since acquisition, so a dropped
symbol shows as a gap.

Handshake
---------

A beat is transferred in a cycle in which TVALID and TREADY are both high. Once
TVALID is high, TVALID, TDATA, TUSER and TLAST hold their values until that
cycle. TREADY may follow any pattern and may stay low for any time, including
more than one symbol period. While the sink holds TREADY low the output buffer
stays full and the following symbols are dropped whole and counted (section
"Symbol handling" of eq.rst). The stream sends at most one beat per cycle, and
with TREADY held high a packet leaves at one beat per cycle.

A packet starts when the last carrier of its symbol has been written into the
output buffer. The next table gives the latency of the first beat with TREADY
held high in mode 1 at guard 1/32, from the window boundary and from the last
carrier of the symbol leaving jcs_pilot. It was read by a probe bound into
the top level during make run-top_pair_m1g3 and make run-top_d_csi_ioff_pos on
40339e2, outside the test suite, and was the same for every packet of the
runs.

======= ====================== ==================================
Variant From window boundary   From last carrier out of jcs_pilot
======= ====================== ==================================
S       12,947 cycles          104 cycles
D       25,795 cycles          137 cycles
======= ====================== ==================================

Discontinuity flag
------------------

The flag marks every symbol that follows the block's own verdict of a
discontinuity: a window moved by whole samples, a pilot store that spans a
jump of the window or of the channel, the first symbol of a commit, the symbol
after a drop, a restart and a change of the branch set. A jump of the channel
that nothing announces is seen only in the error record of the first window
taken after it, and that window leaves unflagged (see the end of this
section). TUSER[41] is set on the packet of a symbol when at least one of the
following holds:

- any bit of the symbol's desc.disc is set (first symbol after lock, a symbol
  dropped upstream, a restart or reacquisition, a commit, a change of the
  branch set, a jump of the window or of the channel);
- one of the P - 1 windows before it carried desc.disc.timing, where P is the
  pattern period of the pilot bank (spacing / shift, 1 to 4);
- jcs_loop reported a jump of the timing error (ctl.error_jump with
  ctl.error_done) for one of the P - 1 windows before it, counted by symbol
  number from ctl.error_symbol;
- a symbol has been dropped by the equalizer, for any of the three causes,
  since the previous packet;
- a soft restart or a reset has occurred since the previous packet was
  written into the output buffer (a packet written before a soft restart and
  sent after it keeps its own flag);
- the set of branches combined differs from that of the previous packet (in
  variant D, a branch joining after its warm-up or leaving);
- a branch in use brought no carriers in the symbol's pass, which happens when
  it is lost in the middle of the window and the symbol is output from the
  other branch.

The flag is the OR of these reasons. The timing reason is held over P windows
because the channel estimate of a symbol uses pilots from up to P - 1 earlier
windows. The stored pilots are turned by the window movement since their own
symbol (eq.rst, section "Channel estimate"), which removes a jump of the
window, but a jump of the channel itself (an echo that appears, or the step of
use case 4) leaves the store mixed until every grid carrier has been observed
again. Windows count here whether or not their symbols are output. A reset or
soft restart ends the hold. The first packet after a reset always has the
flag set.

At a step of the channel, the flag is carried as follows. Let window m be the
first whose error record shows the jump. jcs_pilot forms that record after the
last carrier of window m, and jcs_loop gives its verdict at most 103 cycles
later, so the packet of window m has already started and leaves without the
flag. Windows m + 1 to m + P - 1 are flagged by the verdict. The command that
answers the jump carries ctl.timing_jump, so jcs_acq sets desc.disc.timing on
the window that starts after the boundary applying it, and that window and
the P - 1 after it are flagged as well. Window m could be flagged only by
holding its packet until the verdict, which the stream does not do. In
top_uc4 (mode 3, P = 4) the jump is first seen in the record of transmitted
symbol 30, so 31 to 33 are flagged by the verdict and 32 to 35 by the window
move, while 30 is not. top_uc4 checks this rule: every symbol from 31 on whose
store spans the step or whose window moved must carry the flag, and 30 may
leave without it.

The window settles within the figure of use case 4, but the MER of the
carriers returns to its static value later, and the packets in between carry
the flag only by the reasons above. The design sets no bound on this
recovery. The table gives it for two runs at 30 dB with a static MER of 27.7
dB, from the MER of each symbol in the stream of the make target. Symbol 0 is
the first transmitted symbol after the step.

===================== ==================== ============ ============ ==============================
Make target           Step                 Window       MER within   Unflagged packets more than
                                           within one   0.5 dB of    0.5 dB below the static MER
                                           sample from  static from
===================== ==================== ============ ============ ==============================
run-top_uc4           mode 3, guard 1/8,   symbol 7     symbol 8     symbol 0 (31.3 dB below) and
                      40 samples                                     symbol 7 (0.54 dB below)
run-top_c_step_m1_pos mode 1, guard 1/32,  symbol 8     symbol 12    symbol 0 (31.6 dB below) and
                      76.8 samples                                   symbols 8 to 11 (2.4 to 0.9
                                                                     dB below)
===================== ==================== ============ ============ ==============================

Nothing announces a change of mode or guard by the broadcaster either. The
windows of the old pair go on until acq.change or a lost lock returns
synchronization to SEARCH (loop.rst, section "Synchronization sequence"), and
every one whose pass starts in LOCKED leaves as a packet of the old pair. Such
a packet holds no valid carriers, its CSI comes from the channel estimate of
before the change, and it is flagged only by the reasons above, so the first
of them can leave unflagged. In top_uc2_guard (mode 1, guard 1/8 to 1/16 at
transmitted symbol 20, make run-top_uc2_guard) three packets of the old pair
left at -3.0 to -6.7 dB MER with the CSI of before, and the first of them was
not flagged.

Output gate
-----------

After LOCKED, a symbol is output only from usable branches, each with a full
pilot store and a measured noise power, and it is dropped while no branch is
usable (eq.rst, section "Symbol handling"). These drops are counted in
CNT_DROP_UNLOCK, and the first packet after them is flagged. A branch that
rejoins is combined only once it is usable.

Loss of every branch
--------------------

When the last branch in use is lost, the run ends and synchronization returns
to SEARCH as at a lost lock (acq.rst, section "Branches and timeline", and
loop.rst, section "Synchronization sequence"). The window being collected is
cut and counted once in CNT_WINDOWS and once in CNT_DROP_FLUSH. In variant D
a window whose last sample one branch had already sent ends at its boundary
instead and is treated as a complete window. A complete window still in the
pipeline leaves as a packet when its pass starts in LOCKED, before the
return, and is dropped and counted in CNT_DROP_UNLOCK otherwise. A packet
that has started is sent to its last beat. Every window counted by
CNT_WINDOWS therefore leaves as one packet or one counted drop across the
loss. No packet follows until the returning branch is locked
again. Symbol numbers count again from 0 at the new confirmation, the first
packet carries the discontinuity flag, and no pilot store entry or noise
power from before the loss enters any packet, because every branch repeats
its warm-up (eq.rst, section "Store rotation").

Reset and soft restart
----------------------

While rst_n is low, TVALID is low, in the first reset cycle as well (the
output register is masked by rst_n). A packet cut by a reset is not
completed, and the next packet starts from carrier 0. TVALID is also low in
the first cycle after rst_n rises, and no packet is presented before the pilot
store of a branch has warmed up again (eq.rst, section "Channel estimate").

A soft restart (cfg.restart) never cuts a packet. A symbol that has been
completely written into the buffer is sent to its last beat and counted as an
output symbol. A symbol that is still being
written into the buffer is discarded and counted as a flushed drop, and no
beat of it appears on the stream. A window whose boundary has passed but whose
pass has not yet started in jcs_eq (in jcs_fft or jcs_pilot) is discarded and
counted as a flushed drop as well (registers.rst, section "Counters and
interrupts"). Every window counted by CNT_WINDOWS therefore leaves as one
packet or one counted drop across a soft restart.
