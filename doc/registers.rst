==============================
Registers (jcs_csr)
==============================

.. sectnum::

Design
======

jcs_csr is the APB4 slave of the block. It holds two copies of the
configuration. Firmware writes the shadow copy, and a commit copies the whole
shadow into the active copy in one cycle at a symbol boundary, so no window
ever sees a mix of old and new settings. The active copy drives cfg.cfg and the
pilot banks cfg.pilot of jcs_cfg_if. The unit also holds the continual-pilot
tables, reports the status of the other units, counts their events and raises
the interrupt.

.. code-block:: text

    APB --> jcs_csr (decode, shadow, active, read mux) --> cfg.cfg, cfg.pilot[3], land, restart
              |            |                  |
              |            v                  v
              |       jcs_csr_seq        jcs_csr_tables  <--> cfg.tbl (jcs_pilot)
              |   (checks, landing,     (3 banks packed in 448 words,
              |    bank rotation)        clear, refresh, table writes)
              v
        jcs_csr_events (counters, IRQ_RAW, irq) <-- stat events

The table lists the sub-modules.

================ =============================================================
Module           Contents
================ =============================================================
jcs_csr          APB transfer, address decode, shadow and active registers,
                 pilot configuration banks, read multiplexer
jcs_csr_seq      shadow checks, landing decision, drain interval, bank rotation
jcs_csr_tables   one jcs_ram_sp of 448 x 39 bits holding the three banks,
                 read-modify-write engine for the clear, the refresh and
                 table writes, pilot read port
jcs_csr_events   event counters, interrupt status and enable, irq
================ =============================================================

The table lists the ports. The APB signals follow the interface specification
(interface.rst).

============ ============== ===================================================
Port         Direction      Use
============ ============== ===================================================
clk          in             48 Fs clock
rst_n        in             synchronous reset, active low
psel ..      in             APB4 requester signals (psel, penable, pwrite,
pstrb                       paddr[11:0], pwdata[31:0], pstrb[3:0])
prdata       out            read data, 32 bits
pready       out            transfer completes
pslverr      out            transfer error
irq          out            interrupt, active high
cfg          jcs_cfg_if.csr cfg, pilot, land, restart out, tbl read port in
sync         jcs_sync_if    boundary, collecting (other fields unused)
stat         jcs_stat_if    status levels and event pulses of the units
============ ============== ===================================================

Register map
============

Every register is 32 bits wide at a word-aligned byte address. Bits that no
field occupies read as zero and ignore writes. The table defines the access
types.

====== =========================================================================
Access Meaning
====== =========================================================================
RW     configuration, written into the shadow copy and read back from it; takes
       effect when a commit lands
RWI    written and read directly, takes effect at once
RO     read only, a write answers PSLVERR and changes nothing
W1C    read, a 1 written to a bit clears it
W1P    a 1 written to a bit requests an action, reads as zero
====== =========================================================================

The next table is the map. Any address not in it, and any address whose two
low bits are not zero, answers PSLVERR.

========= ================ ====== ============ ===========================================
Offset    Name             Access Reset        Contents
========= ================ ====== ============ ===========================================
0x000     CTRL             RW     0x0000_0030  enable, branch enables, gain-set force
0x004     CMD              W1P    0x0000_0000  commit, soft restart
0x010     IF_WORD          RW     0x3000_0000  nominal NCO word
0x040     PILOT            RW     0x0555_030C  spacing, shift, boost
0x044     LFSR_POLY        RW     0x0000_0000  pilot sign LFSR polynomial
0x048     CP_LEN_M1        RW     0x0000_0000  mode 1 continual-pilot count
0x04C     CP_LEN_M2        RW     0x0000_0000  mode 2 continual-pilot count
0x050     CP_LEN_M3        RW     0x0000_0000  mode 3 continual-pilot count
0x100     GAIN_ACQ_T       RW     0x2000_3000  acquisition set, timing gains
0x104     GAIN_ACQ_C       RW     0x1000_0400  acquisition set, carrier gains
0x108     GAIN_ACQ_R       RW     0x0000_2000  acquisition set, guard-centering gain
0x110     GAIN_TRK_T       RW     0x1000_2000  tracking set, timing gains
0x114     GAIN_TRK_C       RW     0x0C00_0200  tracking set, carrier gains
0x118     GAIN_TRK_R       RW     0x0000_0400  tracking set, guard-centering gain
0x120     DELAY            RW     0x00AA_AAAA  Smith predictor delay of the 12 pairs
0x130     LOCK_ERR         RW     0x2000_2000  timing and carrier lock thresholds
0x134     LOCK_PATTERN     RW     0x0802_1400  pattern threshold, lock and loss counts
0x140     ACQ              RW     0x0000_1380  acquisition threshold, confirm, average
0x144     GUARD_CENTER     RW     0x0000_0010  significant-path threshold
0x148     BRANCH_LOSS      RW     0x0000_0004  missed strobes before a branch is lost
0x14C     COHERENCE        RW     0x0000_0040  branch pilot coherence threshold
0x150     CSI_SCALE        RW     0x0000_0100  CSI per unit of combined SNR
0x200     SYNC_STATUS      RO     input        state, mode, guard, lock flags, branches
0x204     CARRIER_OFFSET   RO     input        NCO correction of the carrier loop
0x208     TIMING_RATE      RO     input        Farrow rate word
0x20C     WINDOW_OFFSET    RO     input        accumulated correction A(n)
0x210     GUARD_OFFSET     RO     input        guard-centering offset r
0x214     CFG_STATUS       RO     0x0002_0000  generation, active bank, pending, busy
0x218     COMMIT_ERROR     RO     0x0000_0000  reasons of the last refused commit
0x300     CNT_WINDOWS      RO     0x0000_0000  windows collected
0x304     CNT_SYMBOLS      RO     0x0000_0000  symbols output
0x308     CNT_DROP_UNLOCK  RO     0x0000_0000  symbols dropped while not locked
0x30C     CNT_DROP_BUSY    RO     0x0000_0000  symbols dropped, output buffer busy
0x310     CNT_DROP_FLUSH   RO     0x0000_0000  symbols dropped by a flush
0x314     CNT_LOCK_LOSSES  RO     0x0000_0000  losses of lock
0x318     CNT_COMMITS      RO     0x0000_0000  commits landed
0x31C     CNT_REFUSED      RO     0x0000_0000  commits refused
0x380     IRQ_RAW          W1C    0x0000_0000  interrupt status before the enable
0x384     IRQ_ENABLE       RWI    0x0000_0000  interrupt enables
0x388     IRQ_STATUS       RO     0x0000_0000  IRQ_RAW and IRQ_ENABLE
0x400     SEED[m][s]       RW     0x0000_0000  LFSR seed of mode m (0 to 2) and
                                               segment s (0 to 12) at
                                               0x400 + 0x40 m + 4 s
0x800     CP_TABLE[0..447] RW     0x0000_0000  continual-pilot tables, word i at
                                               0x800 + 4 i
========= ================ ====== ============ ===========================================

The reset value of a status register marked input is the value of its inputs,
which are at their own reset values (zero) from the first cycle after reset.
CFG_STATUS reads 0x0002_0000 while the tables are cleared after reset and
0x0000_0000 afterwards. The C header sw/jcs_regs.h gives every offset, shift
and mask of this section.

Fields
======

Control and front end
---------------------

The table lists the control fields. The cfg column names the field of jcs_cfg_t
that the active copy drives.

============== ======= ===== ======= ===================== ====================================
Register       Bits    Acc.  Reset   cfg                   Meaning
============== ======= ===== ======= ===================== ====================================
CTRL           0       RW    0       enable                block enabled
CTRL           5:4     RW    0b11    branch_en             branch b in use when bit b is set,
                                                           bit 1 has no effect in variant S
CTRL           9:8     RW    0       gain_force            0 automatic, 1 acquisition set,
                                                           2 tracking set, 3 acts as 0,
                                                           TRACK keeps gain_acq.r_k
CMD            0       W1P   0       (land)                commit request
CMD            1       W1P   0       (restart)             soft restart, one pulse on
                                                           cfg.restart
IF_WORD        31:0    RW    0x3000  if_word               NCO word per 8 Fs sample, reset
                             _0000                         1.5 Fs
============== ======= ===== ======= ===================== ====================================

Pilots
------

The pilot fields go to the pilot bank named by cfg.cfg.bank (section
`Pilot banks and tables`_). The table lists them.

============== ======= ===== ======= ===================== ====================================
Register       Bits    Acc.  Reset   pilot_cfg_t           Meaning
============== ======= ===== ======= ===================== ====================================
PILOT          4:0     RW    12      spacing               scattered-pilot spacing
PILOT          11:8    RW    3       shift                 per-symbol pilot shift
PILOT          27:16   RW    1365    boost                 pilot amplitude, unsigned Q2.10
LFSR_POLY      10:0    RW    0       poly                  LFSR feedback mask
SEED[m][s]     10:0    RW    0       seeds[m][s]           LFSR state at the first carrier of
                                                           segment s in mode m + 1
CP_LEN_M1      8:0     RW    0       cp_len[0]             words used at table index 0
CP_LEN_M2      8:0     RW    0       cp_len[1]             words used at table index 64
CP_LEN_M3      8:0     RW    0       cp_len[2]             words used at table index 192
CP_TABLE[i]    12:0    RW    0       (table RAM)           carrier index of a continual pilot
============== ======= ===== ======= ===================== ====================================

jcs_pilot takes the seed set of the mode in the symbol's descriptor. Each mode
needs its own set because the sign sequence runs across the whole band, so its
state at a segment start differs by mode.

The polynomial, the seeds and the tables reset to zero because none of the
standard's values is built in. Firmware loads them before it enables the block.

Loops and acquisition
---------------------

Every gain is an unsigned Q2.14 number (16384 is 1.0), and the reset values are
those of the loop specification (loop.rst, section "Reset values"). The table
lists the fields.

============== ======= ===== ======= ===================== ====================================
Register       Bits    Acc.  Reset   cfg                   Meaning
============== ======= ===== ======= ===================== ====================================
GAIN_ACQ_T     15:0    RW    12288   gain_acq.t_kp         timing proportional, 0.75
GAIN_ACQ_T     31:16   RW    8192    gain_acq.t_kd         timing differential, 0.5
GAIN_ACQ_C     15:0    RW    1024    gain_acq.c_kp         carrier proportional, 0.0625
GAIN_ACQ_C     31:16   RW    4096    gain_acq.c_ki         carrier integral, 0.25
GAIN_ACQ_R     15:0    RW    8192    gain_acq.r_k          guard-centering step, 0.5
GAIN_TRK_T     15:0    RW    8192    gain_trk.t_kp         0.5
GAIN_TRK_T     31:16   RW    4096    gain_trk.t_kd         0.25
GAIN_TRK_C     15:0    RW    512     gain_trk.c_kp         0.03125
GAIN_TRK_C     31:16   RW    3072    gain_trk.c_ki         0.1875
GAIN_TRK_R     15:0    RW    1024    gain_trk.r_k          0.0625
DELAY          2p+1:2p RW    2       delay[p]              model delay in symbols of pair
                                                           p = 4 mode + guard, 1 to 3
LOCK_ERR       15:0    RW    8192    lock.terr_thr         timing threshold, Q4.12 samples (2)
LOCK_ERR       31:16   RW    8192    lock.cerr_thr         carrier threshold, 2^-18 turn (1/32)
LOCK_PATTERN   15:0    RW    5120    lock.energy_thr       pattern energy ratio, Q4.12 (1.25)
LOCK_PATTERN   19:16   RW    2       lock.lock_count       good symbols to lock
LOCK_PATTERN   27:24   RW    8       lock.loss_count       bad symbols to lose lock
ACQ            7:0     RW    128     acq.threshold         adaptive threshold factor, Q0.8
ACQ            11:8    RW    3       acq.confirm           peaks to confirm a pair
ACQ            15:12   RW    1       acq.average           log2 of the pulse centers averaged
GUARD_CENTER   7:0     RW    16      gc_threshold          significant path, Q0.8 of the
                                                           strongest (0.0625)
BRANCH_LOSS    7:0     RW    4       loss_strobes          missed strobes before a branch is
                                                           declared lost
COHERENCE      7:0     RW    64      coh_threshold         pilot coherence below which a
                                                           branch gets no loop weight, Q0.8
                                                           (0.25)
CSI_SCALE      15:0    RW    256     csi_scale             CSI per unit of combined SNR,
                                                           in 1/256 (eq.rst)
============== ======= ===== ======= ===================== ====================================

Status
------

The status registers show the stat inputs of the cycle in which the read is
decoded (interface.rst, section "APB4 transfers"). Signed fields are sign
extended to 32 bits. After a soft restart jcs_loop reports SEARCH one cycle
before jcs_acq clears the pair, so SYNC_STATUS bits 15:0 read zero in the
second cycle after the write to CMD is decoded. A read decoded right after the
CMD write therefore sees state SEARCH, no pair, mode and guard zero and no lock
flags. The table lists the fields.

============== ======= ========================================================
Register       Bits    Field
============== ======= ========================================================
SYNC_STATUS    2:0     state (0 SEARCH, 1 FREQ, 2 PHASE, 3 TRACK, 4 LOCKED)
SYNC_STATUS    5:4     mode of the confirmed pair
SYNC_STATUS    7:6     guard of the confirmed pair
SYNC_STATUS    8       pair_valid
SYNC_STATUS    12      lock_timing
SYNC_STATUS    13      lock_carrier
SYNC_STATUS    14      lock_pattern
SYNC_STATUS    17:16   branch_active
CARRIER_OFFSET 31:0    carrier_offset, signed NCO LSB
TIMING_RATE    31:0    timing_rate, signed, 2^-32 of the nominal Farrow step
WINDOW_OFFSET  24:0    window_offset, A(n) in 1/4096 sample
GUARD_OFFSET   31:0    guard_offset r, signed Q11.12 samples
CFG_STATUS     7:0     configuration generation of the active copy
CFG_STATUS     9:8     active bank (cfg.cfg.bank)
CFG_STATUS     16      a commit request is pending
CFG_STATUS     17      the table RAM is being cleared, refreshed or written
COMMIT_ERROR   0       spacing is not P times shift with P from 1 to 4
COMMIT_ERROR   1       shift below 3
COMMIT_ERROR   2       CP_LEN_M1 above 64
COMMIT_ERROR   3       CP_LEN_M2 above 128
COMMIT_ERROR   4       CP_LEN_M3 above 256
COMMIT_ERROR   5       a model delay in DELAY is zero
============== ======= ========================================================

COMMIT_ERROR holds the reasons of the most recent refusal and is cleared when a
commit lands.

Counters and interrupts
-----------------------

Each counter is 32 bits wide, counts one per cycle in which its event is high
(CNT_DROP_FLUSH can count more, as given below), wraps from 0xFFFF_FFFF to 0,
and is cleared only by rst_n. The table gives the event of every counter and
interrupt bit. An interrupt bit of IRQ_RAW is set in the cycle after its event
and stays set until it is cleared by W1C.

===== ================ ===================================== =================
Bit   IRQ_RAW name     Event                                 Counter
===== ================ ===================================== =================
0     LOCK             stat.ev_lock
1     UNLOCK           stat.ev_unlock                        CNT_LOCK_LOSSES
2     PAIR_CHANGE      stat.ev_pair_change
3     COMMIT_LANDED    a commit lands                        CNT_COMMITS
4     COMMIT_REFUSED   a commit is refused                   CNT_REFUSED
5     DROP             stat.ev_drop_unlocked, ev_drop_busy,  CNT_DROP_UNLOCK,
                       ev_drop_flush, ev_window_cut or a     CNT_DROP_BUSY,
                       window flushed in flight              CNT_DROP_FLUSH
6     BRANCH_LOST      any bit of stat.ev_branch_lost
7     OVERRUN          stat.ev_overrun
\-    \-               stat.ev_window or ev_window_cut       CNT_WINDOWS
\-    \-               stat.ev_symbol_out                    CNT_SYMBOLS
===== ================ ===================================== =================

ev_window and ev_window_cut never come together. A cut window (acq.rst,
section "Window port and descriptor") is therefore counted once as a window
and once as a flushed drop.

A window counted by stat.ev_window is in flight until jcs_eq accepts the first
beat of its pass, which jcs_pilot reports on stat.ev_pass in that cycle. A soft
restart empties jcs_fft and jcs_pilot, so every window in flight at the
restart is counted in CNT_DROP_FLUSH. These are the windows whose sync.boundary
came in or before the cycle of the cfg.restart pulse, less the passes accepted
before that cycle. stat.ev_window follows sync.boundary by one cycle, so the
last of them can reach CNT_WINDOWS in the cycle after the pulse. A pass
accepted before the restart is settled by jcs_eq (eq.rst, section "Symbol
handling"), and a restart with no window in flight counts nothing. A window
that jcs_fft refuses at an overrun and reads out from no branch (fft.rst,
section "Collection, aborts and overrun") makes no pass, so it stays in
flight until the next soft restart and is counted as flushed there. The
count of windows in flight holds at 15.

CNT_DROP_FLUSH adds, in one cycle, one for ev_drop_flush, one for
ev_window_cut and the windows in flight, which are counted two cycles after
the cfg.restart pulse. IRQ_RAW.DROP is set one cycle later when that sum is
not zero.

IRQ_STATUS is IRQ_RAW AND IRQ_ENABLE, and irq is the OR of IRQ_STATUS taken
through one register.

Commits
=======

A commit request (CMD.COMMIT) is held pending until the sequencer decides on
it. The decision is taken in the first cycle in which a request is pending,
CFG_STATUS.TABLE_BUSY is low, and one of these holds:

- sync.boundary is high (the end of a window);
- sync.collecting is low, and the retiring bank has drained.

The retiring bank has drained when 491,520 cycles have passed since the last
boundary at or before the previous landing, or when a reset or soft restart
has occurred since that boundary. The 491,520 cycles are the longest symbol
period (mode 3, guard 1/4). A landing overwrites the retiring bank (section
`Pilot banks and tables`_), and the last window that used it ended at that
boundary. Its symbol is read by jcs_pilot and jcs_eq until at most one symbol
period after the boundary. Windows that ended after the previous landing used
the active bank, which the landing keeps as the new retiring bank, so they do
not hold a landing back. A request made after lock is lost or the block is
disabled therefore lands in the cycle after it is written, unless a commit
landed less than a symbol period before collection stopped. The same holds
after reset and after a soft restart. A second request before the decision
merges with the first.

Collection also stops when the run ends because no branch remains in use
(acq.rst, section "Branches and timeline"). sync.collecting is low from the
second cycle after acq.dropout at the latest, so a request pending then, or
made later, is decided by the second rule. The two commits that bring a lost branch back
(CTRL.branch_en cleared, then set) are therefore decided while no window runs.
Each one is decided at the latest 491,520 cycles after the last boundary
before the loss, or when CFG_STATUS.TABLE_BUSY falls after the landing before
it, whichever comes later.

In the decision cycle the sequencer checks the shadow pilot configuration. The
spacing must equal P times the shift with P from 1 to 4, the shift must be at
least 3, each continual-pilot count must fit its table (64, 128 and 256), and
every model delay of DELAY must lie from 1 to 3 symbols.
When the checks pass, the commit lands at the end of the decision cycle:

- the active copy takes the shadow copy, and the generation increments by one
  (modulo 256);
- the pilot banks rotate (next section);
- cfg.land is high for exactly one cycle, the first in which cfg.cfg holds the
  new values;
- CNT_COMMITS increments and IRQ_RAW.COMMIT_LANDED is set.

When a check fails, the commit is refused. The active copy, the banks and the
generation stay as they were, the shadow copy keeps what firmware wrote,
COMMIT_ERROR holds the failed checks, CNT_REFUSED increments and
IRQ_RAW.COMMIT_REFUSED is set. In both cases the request is no longer pending.

A landing at a boundary therefore changes cfg.cfg in the cycle after
sync.boundary, before the first sample of the next window.

Pilot banks and tables
======================

The pilot configuration (pilot_cfg_t, in flops) and the continual-pilot tables
(RAM) exist in three banks, numbered 0 to 2. One bank is active and is named by
cfg.cfg.bank, one is the shadow that the pilot registers and CP_TABLE address,
and one is retiring. At reset bank 0 is active, 1 is shadow and 2 is retiring.
At each landing the shadow bank becomes active, the active bank becomes
retiring, and the retiring bank becomes the new shadow. The pilot registers of
the new shadow take the values of the new active bank in the landing cycle, so
reads return the same configuration as before the landing.

The three table banks share one jcs_ram_sp of 448 words of 39 bits, which maps
to a single fakeram7_2048x39 macro. Bank b occupies bits 13 b + 12 to 13 b of
every word, and the tables of mode 1, 2 and 3 start at word 0, 64 and 192. The
macro has no write mask, so every write that changes one bank is a
read-modify-write of the packed word. It is carried out by a small engine that
takes one job at a time and spends three cycles on each word (read, capture,
write). The table lists the jobs of the engine.

=================== ========================================================
Job                 Work
=================== ========================================================
clear after reset   every word written to zero, 448 cycles from the first
                    cycle after reset
refresh             after a landing, the active lane of each word copied into
                    the shadow lane, 1344 cycles from the cycle after the
                    landing plus one for each pilot read that takes the port
table write         the shadow lane of one word replaced, 3 cycles plus one
                    for each pilot read that takes the port, only for a
                    write with PSTRB[1:0] 0b11
table read          the shadow lane of one word read for the APB, 2 cycles
                    plus the same
=================== ========================================================

CFG_STATUS.TABLE_BUSY is high while the engine is clearing or holds a job. In
that time a new APB table access waits and a commit is not decided, so a table
write has always reached the RAM before the shadow it belongs to can land.

jcs_pilot reads a table through cfg.tbl. A request (tbl_rd, tbl_bank,
tbl_addr) in cycle t returns the word on tbl_data in cycle t + 2. tbl_data holds
its value until the next read returns. Pilot reads are never delayed. They take
the RAM port in the cycle they are requested, and the engine holds its read or
write phase for that cycle. The pilot unit reads only the bank of its symbol
(desc.bank), which is the active or the retiring bank, never the shadow, and it
must not read during the clear after reset.

A pilot read and the engine can therefore meet on one word in any order. The
outcome does not depend on the order, because the engine changes only the
shadow lane and writes the other two lanes back exactly as it read them, and no
other write reaches the RAM between the read and the write of one word. A
refresh can also run while jcs_pilot is still reading the retiring or the new
active bank.

The refresh writes the shadow lane, which was the retiring bank before the
landing. That bank is named only by windows that started before the previous
landing. With landings at boundaries, those symbols were read before the
boundary of the landing that starts this refresh, because the work for symbol n
ends before window n + 1 ends. A landing without a boundary waits until the
retiring bank has drained (previous section) for the same reason. A second landing waits
until the refresh has ended.

The bound checker asserts that no pilot read addresses the shadow bank or any
bank during the clear.

Verification
============

The unit testbench (dv/unit/csr/tb_csr.sv) drives the APB port through a task
bus-functional model, drives every stat and sync input, and compares reads,
cfg.cfg, cfg.pilot and the table port with its own model of the register map
written from this section. It starts from random initial state with fixed
seeds, and the checker dv/checkers/jcs_csr_chk.sv is bound throughout. The table
lists the tests, each run by make run-<test>. All six passed in the build of
this revision.

============== ===============================================================
Test           Checks
============== ===============================================================
csr_regs       reset value and access type of every register, the 16 PSTRB
               patterns on every RW register, PSLVERR and zero data on 31
               unmapped or misaligned addresses, 64 random ones and 64 random
               addresses among the seeds, writes to every RO register, random
               writes read back
csr_commit     shadow readback, landing at a boundary, landing without a
               boundary after the drain interval (to the cycle), at once and
               after a soft restart, merged requests, nine refused
               configurations and three with a zero model delay (shift 1 and
               2, spacings that are not P times the shift, each table too
               long, delay of pair 0, of pair 11 and of every pair) with
               COMMIT_ERROR,
               CNT_REFUSED, IRQ_RAW and irq, a write and a request in the
               landing cycle
csr_events     all counters under random event traffic, a counter read in its
               counting cycle, every interrupt source through raw, enable,
               status and irq, W1C with PSTRB 0, a W1C in the cycle the bit
               sets, every status field
csr_tables     clear after reset, write and readback of all 448 words, partial
               PSTRB, the refresh wait, the copy in the new shadow, the active
               and retiring banks through the pilot port, a table write in the
               landing cycle, three rotations, 240 table reads and writes
               among pilot reads every 2 to 5 cycles, a commit right after a
               table write, pilot reads of the
               retiring and the new active bank during a refresh, a table
               write and read during a burst of 448 pilot reads
csr_reset      soft restart alone (registers and counters kept, one pulse),
               the windows in flight at a restart counted in CNT_DROP_FLUSH
               with IRQ_RAW.DROP (none in flight, two, stat.ev_pass in the
               restart cycle, stat.ev_window one and two cycles after the
               pulse), a soft restart with a commit pending, restart and
               commit in one write, reset in mid-access with the transfer held and abandoned,
               a commit and accesses in the first cycle after reset, a
               transfer completing in the cycle reset is asserted, SYNC_STATUS
               read right after a soft restart with the units' latencies
csr_random     8000 random register writes, commits, soft restarts and reads
               against random collection periods and boundaries, with a cycle
               model of the decision rules checking every decision cycle, every
               landed configuration and pilot bank, and finally the shadow,
               the counters and CNT_COMMITS and CNT_REFUSED (24 landings and
               7 refusals with the fixed seed)
============== ===============================================================

The checker asserts PREADY low in every cycle after a reset edge, PSLVERR only with
PREADY, PREADY only in an access phase, landings only at a boundary or without
collection and never during a refresh, one-cycle cfg.land and cfg.restart
pulses, a generation step of one per landing, an active configuration and
active pilot bank that change only with cfg.land, a valid pilot configuration in
every landed bank, no zero model delay in a landed configuration, pilot and
APB table reads against reference contents of the three banks, distinct
bank roles, the table-port rules of the previous
section and the registered irq.
