============
Verification
============

.. sectnum::

Method
======

The block has one transaction-level reference model in NumPy (dv/model). It
generates ISDB-T-like test signals and computes what the block should deliver,
from the datasheet alone. Expected values in every test come from that model
or from an independent Python implementation in a unit testbench, never from
the RTL. Where the model and the RTL disagree, the specification decides
which is changed.

The generator follows the pilot rules of the pilot unit (pilot.rst) with an
invented LFSR polynomial, invented segment seeds and invented continual-pilot
tables. Data carriers are QPSK, 16QAM or 64QAM. Channels can have several
paths, AWGN, Doppler, a sampling offset in ppm, an integer and fractional
carrier offset, delay steps and guard changes. The signal leaves the model as
12-bit real IF samples at 8 Fs with an IF of 1.5 Fs, together with a truth
file that gives, per symbol, the guard start, the useful-part start and the
limits of the ISI-free region in ADC samples.

The model holds a floating-point receiver of the same algorithm as the block
(down-converter, acquisition, windowing, pilot measurements, loops and
equalizer, per symbol) and a second receiver that is given perfect timing and
frequency. The second one sets the reference MER. Its self-check requires an
MER above 35 dB on a clean signal.

Testbenches
===========

The testbenches are module-based SystemVerilog with tasks and bus-functional
models. Every simulation starts from random initial state
(+verilator+rand+reset+2) with a fixed seed, runs with assertions on, and has a
cycle watchdog. A test passes only when it exits normally and prints a line
starting with "TEST PASSED".

The table lists the testbenches.

=============== ================================================================
Testbench       Contents
=============== ================================================================
dv/tb           top level jcs_ofdm: ADC model per branch (12-bit samples, a
                strobe every 6 cycles, per-branch mute), APB4 model with PSTRB
                and error checks, AXI4-Stream sink with random TREADY and a
                hold-low mode, scoreboard against the model with MER per symbol
                and per run
dv/unit/ddc     filter responses against the mask (SciPy), NCO, Farrow, reset,
                activity monitor, bit-exact against a Python model
dv/unit/acq     blind detection, cadence, guard change, sampling offset, echo,
                window shifts, branch loss, reset and soft restart, pattern
                count across the symbol wrap, pulse extent of a late and an
                early path, primary branch by quality, mid-window
                reacquisition
dv/unit/fft     all sizes forward and inverse against NumPy, exponent, back-to-
                back windows, reset, drops, in both variants
dv/unit/pilot   CORDIC, timing error at the set-point and over the range, echo
                sweep, offset search, pattern phase, rotator, profile scanner
dv/unit/loop    state machine and every loop equation against a Python
                reference of the same equations, with a plant model
dv/unit/eq      equalization, combining, drops, stream protocol, reset
dv/unit/csr     every register, PSTRB, PSLVERR, commit rules, tables, counters,
                interrupts, reset, random traffic against a cycle model
=============== ================================================================

Checkers
========

Assertions sit in checker modules bound to the units (dv/checkers). The
top-level checker jcs_top_chk carries the three invariants of the block:

- once locked, the window start stays inside the ISI-free region of the
  channel, with significant paths defined by the guard-centering threshold
  (16/256 of the strongest path, the reset value),
- every symbol that enters the FFT leaves as one output packet or one counted
  drop,
- no commit lands while a window is being collected.

The unit checkers cover the handshakes, the FIFOs, RAM bank conflicts and
buffer ownership of the FFT, the correlator's access window (no sample while
the previous one's accesses are pending), the pipeline flushes of the
acquisition unit, actuator changes only at boundaries, APB requester and
completer rules, and the landing rules of the commit sequencer.

Mutants
=======

The mutant table (dv/mutants/mutants.tsv) holds 30 one-line faults drawn once
with shuf by scripts/draw_mutants across the units, half in control logic and
half in the data path, each with an operator from a fixed list. These are
deliberate test bugs, applied only to copies of the repository by
scripts/run_mutants (make mutants), and each copy runs its unit's tests in the
order of dv/mutants/tests.txt until one fails. A survivor gets a new test, an
equivalence proof (dv/mutants/equiv, SAT on the mutated expression against the
original) or one of at most two waivers (dv/mutants/waived.txt). The test
column of the table names the test that killed each fault.

In the run recorded for this release (make mutants), 26 faults were killed,
three survivors were proved equal to their originals (M20, M24 and M29, where
the mutated bits are cut away by the width of the destination) and one was
waived (M18, an extra generate pass whose bank is indexed past the bank array).
Two of the killed faults (M02 and M09, pipeline valid flags of jcs_acq left set
after a reset or flush) survived the first run and are now caught by the flush
checker jcs_acq_pipe_chk, and one (M19, the symbol number cut to 14 bits in the
pattern phase of jcs_pilot) by the test pilot_s_patterns_high.

Formal proofs
=============

make formal runs the SymbiYosys proofs of dv/formal (included from
dv/formal/formal.mk) and fails when a proof fails or is undecided. The proof
of the commit sequencer (csr_seq) takes jcs_csr_seq with free inputs for the
requests, boundaries, collection, table state and every shadow field checked,
and a drain interval shortened to 5 cycles. It shows with abc pdr, without a
depth bound, that no commit lands inside a window except at its boundary, that
a landing without a boundary waits until the symbols of the bank it overwrites
have drained or a restart has occurred, that
no commit lands during a table job, that a configuration failing the shadow
checks (written apart from the RTL) never lands and never becomes active, that
a request is held until it is decided and a boundary decides it, that the
error status follows each decision, and that the bank roles stay a
permutation. Each property is also a concurrent assertion of jcs_csr_chk, run
in every register unit test and every top-level test.

Not run
=======

Line and branch coverage, SymbiYosys proofs other than the commit
sequencer's, the reconfiguration use case
(use case 2) and gate-level simulation were not run for this release. The full
acceptance runs of use cases 1, 3 and 4 are the make target top-acceptance,
outside make test. Their figures and misses are in the known-issues list.
