==================================
Jocassee-OFDM Datasheet
==================================

.. sectnum::

Design
======

Jocassee-OFDM is a synchronization and equalization front end for ISDB-T
reception in the 2K, 4K and 8K modes with all four guard intervals. It takes
12-bit real IF samples at 8 Fs from one or two antenna branches and delivers
equalized carriers with channel-state weights on one AXI4-Stream port. Mode and
guard are detected blindly, and the timing and carrier loops are closed in the
time domain through sampling offsets of up to 20 ppm either way.

Each branch has its own down-converter (jcs_ddc). It mixes the IF signal to
baseband with a 32-bit NCO, decimates it from 8 Fs to 2 Fs in two FIR stages and
resamples it onto the corrected Fs timeline with a cubic Farrow interpolator.
The acquisition unit (jcs_acq) finds mode, guard and the coarse symbol position
from the guard-interval autocorrelation, summed over the branches in use, and
generates the FFT windows. One memory-based FFT (jcs_fft) transforms the windows of every
branch in use. The pilot unit (jcs_pilot) measures the timing and carrier
errors and removes the known rotation of the window offset. The loop unit
(jcs_loop) closes the timing and carrier loops back onto the down-converters and
the window generator. The equalizer (jcs_eq) estimates the channel from the
scattered pilots, divides each carrier by it, combines the branches in variant D
and holds one symbol for the output stream. The register unit (jcs_csr) holds
the configuration, commits it at symbol boundaries and reports status.

The block diagram shows the units and the main paths between them.

.. code-block:: text

    adc[b] -> jcs_ddc[b] --Fs samples--> jcs_acq --windows, descriptors--> jcs_fft
                 ^  ^                                                       |
                 |  |                                                       | carriers
                 |  |   NCO word, rate, phase step,         errors          v
                 |  +-- window shift <--------- jcs_loop <---------- jcs_pilot --> jcs_eq --> AXI4-Stream
                 |                                                                   |
                 +-- configuration, commits -- jcs_csr <-> APB4, irq    jcs_fft <----+ grid channel

Every correction acts in the time domain, on the NCO, the Farrow interpolator or
the window position, and every correction and every configuration change takes
effect at a symbol boundary.

The method follows the study "Closed-loop OFDM time and frequency
synchronization for ISDB-T" (guard-interval autocorrelation for the initial
window and mode, the scattered-pilot phase slope with the half-guard reference
for the timing error, continual-pilot phase for the carrier error, a Smith
predictor around the transport delay of the FFT, and time-domain corrections).
Its word widths, averaging order and channel experiments are not used.

Clock, reset and variants
=========================

One clock at 48 Fs (390.095 MHz, period 2563.4 ps, Fs = 8.126984127 MHz) runs
every unit, the APB port and the stream. The block has no other clock domain and
no synchronizer.

The reset input rst_n is synchronous and active low. It resets every control
register of the block, the configuration included. A soft restart, requested
through the control register, returns synchronization to acquisition and empties
the data path while keeping the registers. The behaviour of every port during
each of the two and in the first cycle after is given in the interface
specification (interface.rst).

One source tree builds both variants through the top-level parameter BRANCHES.
The table lists the variants and their file lists.

======= ========== ============== ==============================================
Variant BRANCHES   File list      Contents
======= ========== ============== ==============================================
S       1          rtl/jcs_s.f    one branch
D       2          rtl/jcs_d.f    two branches, one FFT, maximal-ratio combining
======= ========== ============== ==============================================

Data path
=========

The table gives the rate and format at each point of the data path. The
formats and scalings of each unit are stated in its own section.

============================== ======================================= ==========================================
Point                          Rate                                    Format
============================== ======================================= ==========================================
ADC input, per branch          8 Fs, one strobe every 6 cycles         12-bit two's complement, real
Farrow output                  Fs on average, strobes 48 cycles apart, 16-bit I and Q
                               24 or 72 at a repeat or skip
FFT input and output           N words per window and branch           18-bit I and Q, one block exponent per
                                                                       symbol and branch
Output stream                  up to one carrier per cycle             16-bit I, 16-bit Q, 12-bit CSI
============================== ======================================= ==========================================

The mode and guard encodings used in every register, descriptor and TUSER field
are listed in the next table, with N = 2048 * 2^m, Ng = N / 2^(2+g) and
K = 1404 * 2^m + 1 active carriers.

====== ======== ===== =========== ====== ============================
Field  Value    N     K           Guard  Ng (mode 1 / 2 / 3)
====== ======== ===== =========== ====== ============================
mode   0        2048  1405        1/4    512 / 1024 / 2048
mode   1        4096  2809        1/8    256 / 512 / 1024
mode   2        8192  5617        1/16   128 / 256 / 512
guard  0 .. 3                     1/32   64 / 128 / 256
====== ======== ===== =========== ====== ============================

Carrier k, with k from 0 to K - 1 in ascending frequency, lies at
(k - (K - 1)/2) carrier spacings from DC, which is FFT bin
(k - (K - 1)/2) mod N.

Symbol timing
=============

The Farrow interpolator defines the corrected timeline. A window shift of +s
samples moves the start of the next window s samples later on that timeline,
and a Farrow phase step of +p moves every following sampling instant p/4096 of
an Fs sample later. The accumulated correction A(n) is the sum of every shift
(times 4096) and phase step applied since the window generator started, held
modulo 4096 N. The timing error is the window start minus its set-point, in Fs
samples with 12 fractional bits, so a positive error means a late window.

The end of each window is the symbol boundary. Commits land at a boundary, loop
corrections take effect at a boundary, and nothing else changes the timing or
the configuration. A negative window shift is limited to -Ng at one boundary,
and the part that was cut is not carried.

Every window gets a symbol descriptor that travels with it through jcs_fft,
jcs_pilot and jcs_eq. The table lists its fields.

=================== ====== ===============================================================
Field               Bits   Meaning
=================== ====== ===============================================================
symbol              16     window count since acquisition
mode, guard         2, 2   encodings as above
shift               12     signed window shift applied at this window, samples
acc                 25     A(n), 1/4096 sample, modulo 4096 N
generation          8      configuration generation of the window
bank                2      pilot configuration bank (tables, LFSR, spacing, shift)
branches            2      branch set of the window
disc                5      discontinuity causes: lock, drop, restart, commit, branch set
=================== ====== ===============================================================

Downstream units take the parameters of a symbol from its descriptor and from
the pilot bank it names, never from the live registers.

The schedule guarantees that the errors of symbol n are known before window
n + 1 ends in every mode, guard and variant, so the transport delay of the loops
is two symbols and output backpressure never changes it.

Units
=====

The sections below specify each unit.

.. toctree::
   :maxdepth: 1

   ddc
   acq
   fft
   pilot
   loop
   eq
   registers
   interface
   implementation
   verification
   acceptance
   design_review
   known_issues
