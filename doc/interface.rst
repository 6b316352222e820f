==============================
Interface
==============================

.. sectnum::

Ports
=====

jcs_ofdm has flat ports in the single clock domain of clk. Every output leaves
a register. m_axis_tvalid is also masked by rst_n. The table lists every
port. BRANCHES is 1 in variant S and 2 in variant D.

================ ========= ================= ==================================================
Port             Direction Width             Use
================ ========= ================= ==================================================
clk              in        1                 48 Fs clock, 390.1 MHz
rst_n            in        1                 synchronous reset, active low
adc_data         in        BRANCHES x 12     real IF sample of each branch, two's complement
adc_valid        in        BRANCHES          sample strobe of each branch, one every 6 cycles
m_axis_tdata     out       64                carrier I, Q and CSI (section `Output stream`_)
m_axis_tuser     out       42                symbol, carrier, shift and discontinuity fields
m_axis_tlast     out       1                 last carrier of a symbol
m_axis_tvalid    out       1                 beat valid
m_axis_tready    in        1                 sink ready
psel             in        1                 APB select
penable          in        1                 APB access phase
pwrite           in        1                 APB write
paddr            in        12                APB byte address
pwdata           in        32                APB write data
pstrb            in        4                 APB write byte strobes
prdata           out       32                APB read data
pready           out       1                 APB transfer completes
pslverr          out       1                 APB transfer error
irq              out       1                 interrupt, level, active high
================ ========= ================= ==================================================

In variant D the two adc_valid bits must be asserted in the same cycles. With
any skew between them the acquisition timeline counts every sample twice, and
the block does not lock.

The registers behind the APB port are specified in registers.rst, and the C
header sw/jcs_regs.h gives their offsets and fields.

APB4 transfers
==============

The slave decodes a transfer in its first cycle with psel high, which is the
setup phase. In that cycle a register write takes effect (it is visible from the
next cycle on) and a register read samples its value. PREADY is then high in the
first access cycle, so a register transfer takes two cycles and back-to-back
transfers need no idle cycle. The table lists the wait states.

==================================================== ============================
Transfer                                             Wait states
==================================================== ============================
register read or write, PSLVERR transfers            0
table write (CP_TABLE), tables idle                  0
table read, tables idle                              2
table write set up right after a table write         2
table read set up right after a table write          4
table access in a landing cycle                      until the refresh ends
table access during the clear after reset            until the clear ends
table access during a refresh                        until the refresh ends
each pilot read that takes the table RAM port        1 more
==================================================== ============================

The clear after reset lasts 448 cycles from the first cycle after reset. The
refresh lasts 1344 cycles after a landing, plus one cycle for each pilot read
in that time (registers.rst, section "Pilot banks and tables"). A table access
whose setup phase falls in the clear or a refresh waits with PREADY low and is
performed in the first cycle after it, so its effect and its read data follow
the refresh. A table write is posted. It completes at once, and the
read-modify-write of the packed table word follows in the next three cycles.
A table access set up in that time waits and is performed as if decoded in
the first cycle after it, so each idle cycle between the two transfers saves
one wait state. penable is not needed to decode a transfer. As APB4 requires,
the requester must hold psel, penable, paddr, pwrite, pwdata and pstrb until
PREADY, and the checker asserts this for all but penable. Dropping psel while
PREADY is low breaks APB4 and is flagged by the checker, and the slave then
writes nothing.

Byte strobes act as follows:

- A register write changes the byte lanes whose PSTRB bit is set. With PSTRB
  zero it changes nothing and completes without error.
- CMD and IRQ_RAW act on the bits of byte lane 0 only when PSTRB[0] is set.
- A table word (13 bits) is written only when PSTRB[1:0] is 0b11. Any other
  strobe pattern leaves it unchanged, starts no table job and completes
  without error, so CFG_STATUS.TABLE_BUSY stays low and the next table access
  does not wait.
- Reads ignore PSTRB.

PSLVERR is high with PREADY, with PRDATA zero and nothing changed, for a read
or write of an address that is not in the register map (including 0xF00 to
0xFFC and every address whose two low bits are not zero) and for a write to an
RO register. Every other transfer completes with PSLVERR low.

Interrupt
=========

irq is a level output, the registered OR of IRQ_RAW AND IRQ_ENABLE. An event in
cycle t sets its IRQ_RAW bit at the end of t, and irq rises in cycle t + 2 when
the bit is enabled. A landing decided in cycle t sets COMMIT_LANDED together
with cfg.land in cycle t + 1. After a W1C that clears the last enabled bit in
its setup cycle t, irq is low from cycle t + 2. irq is low from the first clock
edge of reset on and stays low after reset, because IRQ_ENABLE resets to zero.

Reset
=====

rst_n is sampled on the rising edge of clk, and a single low cycle is a full
reset. It returns every register of the block to its reset value, the
configuration included, and discards all data in flight. The table gives what
every port does while rst_n is low and in the first cycle after it rises.

================= ======================================== ==========================================
Port              While rst_n is low                       First cycle after
================= ======================================== ==========================================
adc_data,         ignored                                  a strobe is accepted as sample 0 of the
adc_valid                                                  new run (ddc.rst)
m_axis_tvalid     low, the first reset cycle included      low, and no packet until the pilot store
                                                           has warmed up again (stream.rst)
m_axis_tdata,     hold no meaning                          hold no meaning until TVALID
tuser, tlast
m_axis_tready     ignored                                  ignored until TVALID
psel .. pstrb     no transfer is accepted                  a setup phase in this cycle is decoded
pready            see below                                low, high one cycle after a setup phase
prdata, pslverr   zero from the first edge                 zero until a transfer completes
irq               low from the first edge                  low
================= ======================================== ==========================================

pready is a plain register output with no path from rst_n. In the cycle in
which rst_n is first low it shows the value registered before, so it is high
when that cycle is the access phase of a transfer decoded in the cycle before.
That transfer was performed at its decode, before the reset, and the reset
then returns its register to the reset value. From the first clock edge that
samples rst_n low, pready is low until one cycle after the first setup phase
that follows the reset. Any other transfer that is in progress when rst_n
falls is not accepted. If the requester still presents it after rst_n rises, the slave decodes it in that
first cycle as a new transfer and completes it one cycle later with the reset
register values as its starting point. A commit requested in the first cycles
after reset lands when the table clear has ended, 448 cycles after reset,
because no window is being collected.

Soft restart
============

Writing CMD.RESTART pulses cfg.restart for one cycle, the cycle after the write
is decoded, which is its first access cycle. The soft restart returns
synchronization to SEARCH and empties the data path, and it keeps every
register, counter, interrupt bit and pending commit. The table gives what every
port does.

================= ===============================================================
Port              At and after a soft restart
================= ===============================================================
adc_data,         accepted throughout; samples in flight are discarded, and a
adc_valid         strobe in the cycle of the cfg.restart pulse is the first sample
                  of the new run (ddc.rst)
m_axis_*          no packet is cut; a symbol already in the output buffer is sent
                  to its last beat, and a symbol still being written or still in
                  jcs_fft or jcs_pilot is dropped and counted as flushed
                  (stream.rst)
psel .. pslverr   unaffected, transfers continue with no wait state; SYNC_STATUS
                  reads the restarted values from the first access after the
                  write to CMD (registers.rst, section "Status")
irq               unaffected; events of the restart (drops, loss of lock) set
                  their bits as usual
================= ===============================================================

A soft restart drains the retiring bank for the commit sequencer (registers.rst,
section "Commits"), so a pending commit lands as soon as jcs_acq stops
collecting windows.

Loss of every branch
====================

A branch whose ADC strobes stop is declared lost after BRANCH_LOSS missed
slots (ddc.rst), which sets IRQ_RAW.BRANCH_LOST. When no branch in use
remains, the synchronization run ends (acq.rst, section "Branches and
timeline"). This happens in variant S when its branch is lost, and in variant
D when both branches are lost together or the second one is lost after the
first. The table gives what every port does.

================= ===============================================================
Port              After the last branch in use is declared lost
================= ===============================================================
adc_data,         strobes of a lost branch are ignored until firmware brings it
adc_valid         back with a commit that clears its CTRL.branch_en bit and one
                  that sets it again, or with a soft restart; its next strobe
                  then starts a new timeline, and acquisition starts afresh
m_axis_*          no packet is cut; the window being collected is discarded and
                  counted in CNT_WINDOWS and CNT_DROP_FLUSH (IRQ_RAW.DROP), or,
                  when one branch of variant D had completed it, ends at its
                  boundary as a complete window; complete windows leave as packets
                  or as drops counted in CNT_DROP_UNLOCK; no packet follows until
                  the returning branch is locked again, and the first one is
                  flagged (stream.rst)
psel .. pslverr   unaffected; SYNC_STATUS reads zero in bits 17:0 (state
                  SEARCH, no pair, no lock flag, no branch active) in every
                  read decoded from the cycle after IRQ_RAW.BRANCH_LOST is
                  set; CNT_WINDOWS stops once the window of the cut is
                  counted; a pending commit is decided by the drain rule
                  (registers.rst, section "Commits")
irq               IRQ_RAW.BRANCH_LOST is set; when the state was LOCKED,
                  IRQ_RAW.UNLOCK is set one cycle later and CNT_LOCK_LOSSES
                  counts one, as at any loss of lock; a cut window sets
                  IRQ_RAW.DROP two cycles after IRQ_RAW.BRANCH_LOST
================= ===============================================================

Collisions
==========

Requests that meet on one register, bank or cycle resolve as listed in the
table. Cycle numbers refer to the cycle in which a transfer is decoded.

=========================================== ===================================================
Case                                        Outcome
=========================================== ===================================================
shadow register write in the landing cycle  The landing takes the shadow as it was at the start
                                            of the cycle. The write goes into the new shadow
                                            and lands with the next commit.
commit request in the landing cycle         The landing proceeds, and the new request stays
                                            pending for the next decision.
second commit request before the decision   Merged with the first, one landing.
W1C in the cycle its bit sets               The bit stays set.
counter read in the cycle it counts         The read returns the value before the count.
status read in the cycle it changes         The read returns the value before the change.
table access during a refresh               PREADY stays low until the refresh ends. A write
                                            then goes into the new shadow bank after the copy,
                                            so it lands with the next commit.
table access in the landing cycle           As during a refresh.
table write or read meeting a pilot read    The pilot read takes the RAM port and returns its
(cfg.tbl) on one cycle or one word          word two cycles later as always. The table access
                                            is delayed by one cycle. The order is free, because
                                            a table access changes only the shadow lane and a
                                            pilot read never reads it.
commit request during a table job           Pending until the job ends, then decided.
commit request right after a table write    The posted write reaches the RAM first, so it lands
                                            with the commit.
soft restart with a commit pending          The commit is neither cancelled nor forced. It
                                            lands at the next boundary or, once jcs_acq stops
                                            collecting, at once.
CMD with COMMIT and RESTART set together    Both act. cfg.restart pulses, and the commit lands
                                            as for a restart with a commit pending.
IRQ_ENABLE write                            Takes effect at once, it is not shadowed.
pilot read of the shadow bank, or of any    Not allowed. The checker asserts that it never
bank during the clear after reset           happens (registers.rst, "Pilot banks and tables").
pilot read of the active bank during its    Allowed. The refresh writes the active lane back
refresh                                     unchanged.
=========================================== ===================================================

.. include:: stream.rst
