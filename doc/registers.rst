Register map
============

The block is controlled over APB4 with 32-bit data and a 16-bit byte address
(PADDR[15:0]), on the datapath clock. Every register is one aligned 32-bit
word. A global block at 0x0000 identifies the block and holds the commands
that span channels. Channel c has its own block at 0x1000 + 0x400 * c, for c
from 0 to NUM_CHANNELS - 1. The map window at 0x4000 holds the constellation
maps, and the capture window at 0x8000 reads back the constellation capture.
The C header ``sw/dh_demod_regs.h`` gives every address, field mask and shift
below, and the reset value and access type of every register.

Access types used in the tables:

- RW: read and write.
- RO: read only. A write is ignored and completes without error.
- WO: write only. A read returns zero.
- W1C: sticky, set by hardware, cleared by writing one.
- W1P: write one for a one-cycle pulse, reads as zero.

Bits not named in a table read as zero and ignore writes.

Bus behaviour
-------------

A register access takes no wait state: PREADY is high in the first access
cycle. A table access (constellation map or SRRC set) waits for the datapath
unit that owns the RAM, which serves APB in cycles its own datapath does not
use. A capture window read waits for the capture RAM.

===================== ===================================
Access                Wait states (access cycles minus 1)
===================== ===================================
Register              0
Constellation map     2, at most 3
SRRC coefficient set  2, at most 23
Capture window read   2
Capture window write  0
Refused access        0
===================== ===================================

A read returns the register as it stood in the setup cycle of the transfer.
A write takes effect at the end of the access cycle in which PREADY is high,
so hardware sees the new value from the next cycle. Where a write and a
hardware update of the same register meet in one cycle, the outcome is given
with each register and collected in the table at the end.

PSLVERR is asserted, with no side effect, for:

- an address that no register, table or window occupies, including the channel
  block and the map window of a channel at or above NUM_CHANNELS;
- a table write while the channel is running (RUNNING set in ACTIVE_MODE);
- a table write whose PSTRB does not include every byte lane of the entry
  (PSTRB[0] for a map entry, PSTRB[1:0] for a coefficient);
- a SNAPSHOT or CAPTURE_CTRL write with PSTRB[0] set that names a channel at
  or above NUM_CHANNELS;
- a capture window read while CAPTURE_STATUS.BUSY is set.

PADDR[1:0] is ignored, so an access always reaches the whole word. Register
writes honour PSTRB per byte lane: a lane whose strobe is low keeps
its old bits, and for W1C and W1P fields a lane whose strobe is low clears or
pulses nothing. PPROT is ignored.

While i_rst_n is low PREADY is low, so no transfer completes during reset.
Every register holds its reset value when reset ends, and a transfer whose
setup phase is the first cycle after reset is served normally. A transfer that
the reset cuts off, or whose setup phase falls in it, is answered as the
interface's Reset section gives.

Global block
------------

======= ============== ====== ===========================================
Offset  Name           Access Description
======= ============== ====== ===========================================
0x0000  ID             RO     Fixed identification value 0x44480001
0x0004  CONFIG         RO     Build parameters
0x0008  SNAPSHOT       WO     Latches one channel's counters
0x000C  IRQ_SUMMARY    RO     Pending interrupt per channel
0x0010  CAPTURE_CTRL   RW/W1P Capture channel, trigger and start
0x0014  CAPTURE_STATUS RO     Capture progress
======= ============== ====== ===========================================

CONFIG

======= ============== ===== =========================================
Bits    Field          Reset Description
======= ============== ===== =========================================
[3:0]   NUM_CHANNELS   build Number of channels (2, 4 or 8)
[15:8]  FIFO_DEPTH     64    Input FIFO entries per channel
[23:16] FIFO_WATERMARK 32    Samples held before a channel's first pop
======= ============== ===== =========================================

SNAPSHOT

======= ======= ===== ===========================================
Bits    Field   Reset Description
======= ======= ===== ===========================================
[2:0]   CHANNEL 0     Channel whose counters are latched
[8]     CLEAR   0     Also clears the channel's live counters
======= ======= ===== ===========================================

A write copies the eight live counters of CHANNEL into its counter
registers in one cycle, so they are read back as a consistent set. With
CLEAR set the live counters restart from zero in the same cycle. A write
with PSTRB[0] low does nothing. The counter registers of all channels sit
in one RAM macro, one word per channel, which a CNT read starts to read in
its setup cycle, so CNT reads keep the register timing (no wait state).

IRQ_SUMMARY

================== ======= ===== ===========================================
Bits               Field   Reset Description
================== ======= ===== ===========================================
[NUM_CHANNELS-1:0] PENDING 0     Bit c is set while STATUS & IRQ_ENABLE of
                                 channel c is not zero
================== ======= ===== ===========================================

The interrupt output o_irq is a level, high while any PENDING bit is set. It
follows the status bits with one cycle of delay.

Channel block
-------------

The offsets below are relative to 0x1000 + 0x400 * c.

======= ================= ======= ==========================================
Offset  Name              Access  Description
======= ================= ======= ==========================================
0x000   CTRL              RW/W1P  Enable and restart
0x004   MODE              RW      Staged mode
0x008   RATIO             RW      Staged NCO step
0x00C   ACTIVE_MODE       RO      Mode in use, and the running state
0x010   ACTIVE_RATIO      RO      NCO step in use
0x014   CARRIER_FREQ      RW      Open-loop carrier NCO word, live
0x018   AGC               RW      AGC setpoint and loop gain, live
0x01C   FSYNC             RW      Frame sync hysteresis, live
0x020   CREDIT            RW      Output credit, live
0x024   LOOPCTL           RW      Loop controls and their override, live
0x028   TIMING_GAIN_ACQ   RW      Timing loop gains, acquisition, live
0x02C   TIMING_GAIN_TRK   RW      Timing loop gains, tracking, live
0x030   CARRIER_GAIN_ACQ  RW      Carrier loop gains, acquisition, live
0x034   CARRIER_GAIN_TRK  RW      Carrier loop gains, tracking, live
0x038   EQ_STEP           RW      Equalizer step sizes, live
0x03C   EQ_THRESH         RW      Equalizer mode thresholds, live
0x040   LOS_THRESH        RW      Loss-of-signal and frame timeout, live
0x044   MER_WINDOW        RW      MER window length, live
0x048   PHASE_GAIN_WIDE   RW      Phase loop gains, wide fourth-power gear,
                                  live
0x04C   PHASE_GAIN_NARROW RW      Phase loop gains, narrow fourth-power gear,
                                  live
0x050   PHASE_OFFLOAD     RW      Carrier frequency offload time constant,
                                  live
0x054   LOS_MARGIN        RW      Loss-of-signal gain margin, live
0x058   TIMING_LIMIT      RW      Timing loop integrator limit, live
0x080   STATUS            W1C     Sticky events
0x084   IRQ_ENABLE        RW      Interrupt enables, one per STATUS bit
0x088   LOCK              RO      Lock state per loop and sequencer state
0x08C   AGC_GAIN          RO      Latest AGC gain
0x090   MER               RO      Error power over the last MER window
0x094   MER_INFO          RO      Window length, mode and count of MER
0x098   TIMING_RELOADS    RO      Timing integrator reloads at the limit
0x0A0   CNT_IN_DROPS      RO      Input beats dropped
0x0A4   CNT_FIFO_ERRORS   RO      Input FIFO underflows and overflows
0x0A8   CNT_PKTS_SENT     RO      Packets sent on the output
0x0AC   CNT_CORR_BYTES    RO      Bytes corrected by the RS decoder
0x0B0   CNT_CORR_BITS     RO      Bits corrected by the RS decoder
0x0B4   CNT_UNCORR_PKTS   RO      Packets the RS decoder could not correct
0x0B8   CNT_RING_DROPS    RO      Packets dropped at the packet store
0x0BC   CNT_DEINT_LOST    RO      Packets lost in the deinterleaver
0x100   MAP[0..63]        RW      Constellation map, entries 0 to 63
0x200   SRRC[0..20]       RW      Loaded SRRC coefficient set, 21 words
======= ================= ======= ==========================================

Enable, restart and mode
~~~~~~~~~~~~~~~~~~~~~~~~

CTRL

===== ======= ====== ===== ================================================
Bits  Field   Access Reset Description
===== ======= ====== ===== ================================================
[0]   ENABLE  RW     0     Software enable, reads back as written
[1]   RESTART W1P    0     Restarts the channel if ENABLE is set
===== ======= ====== ===== ================================================

MODE and RATIO are staged. Writing them never changes the running channel.
They are checked and copied into ACTIVE_MODE and ACTIVE_RATIO only by a
software start, which is either a write that takes ENABLE from 0 to 1 or a
RESTART written while ENABLE is set (or in the same write that sets it). A
start with a valid mode copies the staged registers, sets RUNNING and pulses
the channel's restart once, one cycle after the write. A start with an
invalid mode leaves the active registers as they were, clears RUNNING and
sets CONFIG_ERR in STATUS, so the channel does not run until a later start
with a valid mode. Clearing ENABLE clears RUNNING without a restart pulse. A
RESTART written while ENABLE is clear has no effect.

The acquisition sequencer restarts a running channel on its own, for loss of
signal, an acquisition step that runs past its time limit or frame lock lost
for FRAME_TIMEOUT. Its request becomes the channel's restart pulse one cycle
later and sets AUTO_RESTART in STATUS (and LOS when the cause is loss of
signal). An automatic restart keeps ACTIVE_MODE and ACTIVE_RATIO and never
reads MODE or RATIO, so a retune that software has only half written is
never applied by a signal loss. CTRL, RUNNING and the staged registers are
not changed by it.

An automatic request is ignored while RUNNING is clear. If it meets a CTRL
write of the same channel in one cycle, the write decides: a valid software
start gives one restart pulse with the staged mode, a write that clears
RUNNING (ENABLE cleared, or a start with an invalid mode) gives none, and a
write that neither starts nor stops the channel leaves the automatic restart
to proceed. AUTO_RESTART and LOS are set only when the automatic request
gives the pulse.

MODE

======= ============== ===== ==============================================
Bits    Field          Reset Description
======= ============== ===== ==============================================
[2:0]   ORDER          0     0, 1, 2, 3, 4: 16-, 32-, 64-, 128-, 256-QAM.
                             5 is reserved for 1024-QAM, which is not
                             yet built. 6 and 7 are reserved.
[5:4]   DECIM          0     0, 1, 2: decimation by 1, 2, 4. 3 is reserved.
[8]     ROLLOFF_LOADED 0     0: built-in roll-off 0.15 set, 1: the
                             channel's loaded SRRC set
[9]     INVERT         0     Spectral inversion (conjugated input)
[10]    DFE            0     0: linear equalizer, 1: decision feedback
======= ============== ===== ==============================================

RATIO

======= ===== ===== =======================================================
Bits    Field Reset Description
======= ===== ===== =======================================================
[23:0]  STEP  0     Timing NCO step, T/2 output intervals per interpolator
                    input sample, unsigned Q0.24
======= ===== ===== =======================================================

STEP is 2 * Rs * D / 16e6 scaled by 2^24, where Rs is the symbol rate and D
the decimation factor. The reset value is out of range, so a channel enabled
without a programmed RATIO does not start.

A start accepts the mode only if all of these hold:

- ORDER is at most 4, so 1024-QAM (5) is refused for now;
- DECIM is at most 2;
- STEP is at most 16,368,015 (0xF9C18F), the largest step below 2 / 2.05,
  which keeps at least 2.05 input samples per symbol;
- STEP is at least 7,294,442 (0x6F4DEA), the smallest step above 2 / 4.6,
  which keeps at most 4.6 input samples per symbol.

ACTIVE_MODE

======= ============== ===== ==============================================
Bits    Field          Reset Description
======= ============== ===== ==============================================
[10:0]  (as MODE)      0     Fields of the mode in use, laid out as in MODE
[31]    RUNNING        0     The channel runs (the block's o_enable)
======= ============== ===== ==============================================

ACTIVE_RATIO holds the step in use in [23:0], reset 0.

Live settings
~~~~~~~~~~~~~

Live settings reach the datapath in the cycle after the write and apply
whether or not the channel runs. Each stage samples them at its own slot
boundary. No hardware writes them.

CARRIER_FREQ

======= ===== ===== =======================================================
Bits    Field Reset Description
======= ===== ===== =======================================================
[23:0]  FREQ  0     Open-loop carrier NCO word, cycles per T/2 sample,
                    signed Q0.24
======= ===== ===== =======================================================

AGC

======= ======== ===== ====================================================
Bits    Field    Reset Description
======= ======== ===== ====================================================
[15:0]  SETPOINT 0     Target mean power at the AGC output, in the AGC
                       unit's scale
[19:16] SHIFT    6     Loop gain 2^-SHIFT
======= ======== ===== ====================================================

A SETPOINT of 0 selects the built-in setpoint of the active order, and the
reset values serve every order, so software need not program AGC.

SETPOINT may be written at any time. A channel start takes it at once. On
a running channel the AGC moves toward a new value in held steps of one
eighth of the value it works to (at most +0.51 dB or -0.58 dB of power),
one step every 17 or more gain updates (at least 1,088 AGC samples), so a
change of 20 dB takes about 40 steps, or about 45,000 AGC samples at D = 1
(AGC note, Setpoint).

FSYNC

======= ====== ===== ======================================================
Bits    Field  Reset Description
======= ====== ===== ======================================================
[3:0]   HITS   3     Sync bytes in a row to declare frame lock
[7:4]   MISSES 3     Sync bytes missed in a row to drop frame lock
======= ====== ===== ======================================================

CREDIT

======= ====== ===== ======================================================
Bits    Field  Reset Description
======= ====== ===== ======================================================
[0]     ENABLE 0     The channel's output waits for credit
======= ====== ===== ======================================================

LOOPCTL

======= ============== ===== ==============================================
Bits    Field          Reset Description
======= ============== ===== ==============================================
[0]     TIMING_ENABLE  0     Timing loop closed
[1]     TIMING_TRACK   0     Timing loop uses its tracking gains
[2]     CARRIER_ENABLE 0     Carrier loop closed
[3]     CARRIER_TRACK  0     Phase detector instead of frequency detector
[5:4]   EQ_MODE        0     0: taps held, 1: constant modulus, 2: LMS.
                             3 reads back as written and acts as 0.
[7]     OVERRIDE       0     1: the stages take their loop controls from
                             [5:0]. 0: the acquisition sequencer drives them.
======= ============== ===== ==============================================

With OVERRIDE set the sequencer neither advances nor restarts the channel.
With OVERRIDE clear the fields [5:0] are kept and read back but have no
effect. The sequencer document gives the controls it drives.

Tuning
~~~~~~

These registers are live settings like those above. Each field is passed
unchanged to the stage that uses it, and the stage's unit document gives its
scale. The reset values are those of the stage packages, chosen so that
software need not write these registers.

================= ======= ============= ============ =======================
Register          Bits    Field         Reset        Used by
================= ======= ============= ============ =======================
TIMING_GAIN_ACQ   [3:0]   KP_MANTISSA   0x09040204   interpolator (timing
                  [12:8]  KP_SHIFT                   loop)
                  [19:16] KI_MANTISSA
                  [28:24] KI_SHIFT
TIMING_GAIN_TRK           as above      0x0D040504   interpolator
CARRIER_GAIN_ACQ          as above      0x0A090000   derotator (frequency
                                                     loop)
CARRIER_GAIN_TRK          as above      0x140B0D0D   equalizer (phase loop,
                                                     decision-directed)
PHASE_GAIN_WIDE           as above      0x0D070706   equalizer (phase loop,
                                                     wide fourth-power gear)
PHASE_GAIN_NARROW         as above      0x130C0A08   equalizer (phase loop,
                                                     narrow fourth-power
                                                     gear)
PHASE_OFFLOAD     [4:0]   SHIFT         0x0000000A   equalizer (frequency
                                                     offload)
EQ_STEP           [4:0]   CMA           0x00000000   equalizer
                  [12:8]  LMS
EQ_THRESH         [15:0]  ENTER_LMS     0x40003000   equalizer
                  [31:16] EXIT_LMS
LOS_THRESH        [15:0]  POWER         0x30000800   AGC (POWER), sequencer
                  [31:16] FRAME_TIMEOUT              (FRAME_TIMEOUT)
MER_WINDOW        [4:0]   LOG2_SYMBOLS  0x0000000A   MER, below
LOS_MARGIN        [15:0]  MARGIN        0x00004519   sequencer
TIMING_LIMIT      [7:0]   BOUND         0x00000062   timing detector
================= ======= ============= ============ =======================

The reset values of PHASE_GAIN_WIDE, PHASE_GAIN_NARROW and PHASE_OFFLOAD
are ``PHASE_GAIN_WIDE_RESET``, ``PHASE_GAIN_NARROW_RESET`` and
``OFFLOAD_SHIFT_RESET`` of ``dh_eq_pkg``, and that of CARRIER_GAIN_TRK is
``CARRIER_GAIN_TRK_RESET`` of the same package, the equalizer's
decision-directed gain. The equalizer note gives their reasons.

LOS_MARGIN is an amplitude gain in the format of AGC_GAIN (Q4.12, base-2
logarithm), unsigned, so 4,096 is 6.02 dB. Its reset value is
``LOS_MARGIN_RESET`` of ``dh_seq_pkg``, 17,689 or 26 dB. All 16 bits read
back as written, and the sequencer compares with bits [15:6] only. The sequencer
declares loss of signal when the AGC gain rises more than LOS_MARGIN above
the gain it holds from the channel's last transport-stream lock (sequencer
note).

TIMING_LIMIT.BOUND limits the timing loop's integrator to plus or minus
BOUND x 2^-14 of the channel's ratio (ACTIVE_RATIO), which is BOUND x 61.04
ppm of the symbol rate at every rate. The reset value 98 gives 5,981 ppm
and so covers a clock offset of 4,000 ppm with a margin of half of it.
Timing errors that find the integrator on its bound are counted, and a
good verdict of the timing lock detector clears the count. The 1,024th
such error sets the integrator to zero, which restores the programmed
ratio, and the reload is counted in TIMING_RELOADS and sets TIMING_RELOAD
in STATUS. A BOUND of 0 holds the integrator at zero and reloads it once
every 1,024 timing errors until the timing lock detector reads good.

In the six gain registers the proportional gain is KP_MANTISSA *
2^-KP_SHIFT and the integral gain KI_MANTISSA * 2^-KI_SHIFT, in the units of
the loop's own detector. The other reset words above are those of the current
stage packages (``dh_interp_pkg``, ``dh_derot_pkg``, ``dh_eq_pkg``,
``dh_agc_pkg`` and ``dh_seq_pkg``), and the header repeats them.

Status and interrupts
~~~~~~~~~~~~~~~~~~~~~

STATUS and IRQ_ENABLE share one layout. A STATUS bit is set by its event
and stays set until software writes one to it. If an event and a clearing
write meet in one cycle the event wins and the bit stays set. IRQ_ENABLE
resets to 0 and no hardware writes it.

The lock events are edges of the LOCK bits, taken from the registered lock
state, so a bit that rises and falls within one cycle sets nothing. A
restart or a stop takes every lock bit down and sets the falls of those that
were set.

======= ================== =================================================
Bit     Field              Set by
======= ================== =================================================
[0]     IN_DROP            an input beat of the channel dropped by the
                           scheduler
[1]     FIFO_ERR           an input FIFO underflow or overflow
[2]     NCO_CLAMP          the timing NCO control word reaching its clamp
[3]     CONFIG_ERR         a software start with an invalid mode
[4]     RING_DROP          a packet dropped at the packet store
[5]     RS_FAIL            a packet the RS decoder could not correct
[6]     FRAME_LOCK_FALL    LOCK.FRAME going from 1 to 0
[7]     TS_LOCK_FALL       LOCK.TS going from 1 to 0
[8]     AGC_LOCK_RISE      LOCK.AGC going from 0 to 1
[9]     TIMING_LOCK_RISE   LOCK.TIMING going from 0 to 1
[10]    CARRIER_LOCK_RISE  LOCK.CARRIER going from 0 to 1
[11]    EQ_DD_RISE         LOCK.EQ_DD going from 0 to 1
[12]    FRAME_LOCK_RISE    LOCK.FRAME going from 0 to 1
[13]    TS_LOCK_RISE       LOCK.TS going from 0 to 1
[16]    AGC_LOCK_FALL      LOCK.AGC going from 1 to 0
[17]    TIMING_LOCK_FALL   LOCK.TIMING going from 1 to 0
[18]    CARRIER_LOCK_FALL  LOCK.CARRIER going from 1 to 0
[19]    EQ_DD_FALL         LOCK.EQ_DD going from 1 to 0
[20]    AUTO_RESTART       an automatic restart of the channel, any cause
[21]    LOS                an automatic restart for loss of signal
[22]    TIMING_RELOAD      the timing integrator reloaded at its limit
                           (TIMING_LIMIT)
[24]    CAPTURE_DONE       the end of a capture of this channel, complete
                           or cut short by a restart (CAPTURE_STATUS)
[25]    CNT_SAT            an increment that leaves one of the channel's
                           live counters at 0xFFFFFFFF
[26]    DEINT_LOST         packets reported lost in the deinterleaver
======= ================== =================================================

LOCK

======= ========= ==========================================================
Bits    Field     Description
======= ========= ==========================================================
[0]     AGC       AGC settled
[1]     TIMING    Timing loop locked
[2]     CARRIER   Carrier frequency locked (band-edge detector until PHASE,
                  then the phase loop's narrow gear)
[3]     EQ_DD     Equalizer decision error inside its lock window
[4]     FRAME     Frame sync locked
[5]     TS        Transport stream locked
[6]     LOS       The channel waits for its signal after a restart for
                  loss of signal
[10:8]  SEQ_STATE Acquisition sequencer state, coded as in the sequencer
                  document
======= ========= ==========================================================

LOCK shows the sequencer's lock state one cycle late, reset 0. LOS is not
a lock bit and sets no rise or fall status. It is read
only, so a write meets no update. With OVERRIDE clear the equalizer runs LMS
exactly while EQ_DD is set. With OVERRIDE set every lock bit follows its
detector and the equalizer mode is LOOPCTL.EQ_MODE.

AGC_GAIN holds in [15:0] the last gain the AGC posted for the channel, in
the AGC unit's format, reset 0. A post and a read in one cycle return the
old gain.

MER
~~~

The MER measurement sums the squared decision error of each symbol of the
channel over a window of 2^N symbols and posts the sum at the end of the
window. For a symbol with slicer input s and decision d (each axis an odd
level, one level unit being 512 slicer-input LSBs) the error is
|512 d - s|^2 in LSBs squared. The sum is exact, and MER holds it divided
by 256 and rounded down, saturating at 0xFFFFFFFF. The MER in decibels is

    MER_dB = 10 * log10(P_ref * 2^N / MER)

with N = MER_INFO.LOG2 and P_ref the mean power of the constellation of the
active order in the same units (512^2 / 256 times the mean of |d|^2 over
all points):

======== ======
Order    P_ref
======== ======
16-QAM   10240
32-QAM   20480
64-QAM   43008
128-QAM  83968
256-QAM  174080
======== ======

N is LOG2_SYMBOLS clamped to the range 4 to 20 (16 to 1,048,576 symbols).
It is read at the first symbol of each window, so a change of MER_WINDOW
applies from the next window on. Every decision of the channel counts, in
every equalizer mode and whether the loops are locked or not, except the
decisions that the equalizer holds at an AGC level step (its note gives the
span), which neither add to the sum nor count toward the 2^N symbols. MER
reads 0xFFFFFFFF when the mean error power over the window exceeds
2^40 / 2^N LSBs squared (at N = 20, an MER below 16.3 dB at 256-QAM).

A window ends with its 2^N-th symbol. MER and MER_INFO take the result
together, 5 cycles after that symbol's decision leaves the slicer, and keep
it until the next window ends. A read and a post in one cycle return the
old values. Nothing else changes them, and a write to either is ignored.

A window never spans a change of equalizer mode or a restart:

- When the equalizer's mode changes (held taps, constant modulus or LMS),
  the window in progress is discarded and the next decision starts a new
  one. The mode is the sequencer's with OVERRIDE clear and LOOPCTL.EQ_MODE
  with OVERRIDE set, where the codes 0 and 3 are the same mode. The
  decisions made within a few cycles of the change can fall in either
  window, because the mode and the decisions reach the measurement by
  different paths.
- A restart or a stop of the channel (a new epoch) discards the window in
  progress. Decisions still in flight from before it are dropped, and the
  first decision of the new epoch starts a new window. MER and MER_INFO
  keep the last result from before the restart until a new window ends.

MER_INFO

======= ====== ===== ======================================================
Bits    Field  Reset Description
======= ====== ===== ======================================================
[7:0]   POSTS  0     Windows posted since reset, modulo 256
[8]     EQ_DD  0     The equalizer ran LMS during the posted window
[20:16] LOG2   0     N of the posted window
======= ====== ===== ======================================================

TIMING_RELOADS

======= ====== ===== ======================================================
Bits    Field  Reset Description
======= ====== ===== ======================================================
[15:0]  COUNT  0     Reloads of the timing integrator at its limit since
                     the block reset, saturating at 0xFFFF
======= ====== ===== ======================================================

A reload reaches COUNT and STATUS two cycles after the timing detector
posts it. A channel restart does not clear COUNT, and the count is read
live, without SNAPSHOT.

Counters
~~~~~~~~

Each channel has eight live counters. They are 32 bits wide, saturate at
0xFFFFFFFF, reset to zero with the block and are not cleared by a channel
restart. An increment that leaves a counter at 0xFFFFFFFF sets CNT_SAT in
STATUS. Software reads the counters only through the CNT registers, which
hold the values latched by the last SNAPSHOT of that channel (zero before
the first).

An event reaches the live counter a fixed number of cycles after it happens.
A SNAPSHOT whose access cycle comes at least that many cycles after the
event includes it, and one that comes earlier does not. For the events
seen at the block's ports the delay counts from the transfer cycle. For the
others it counts from the cycle in which the unit reports the event to the
register file.

================ ==================================== ====== ==============
Counter          Increment                            Delay  Counted from
================ ==================================== ====== ==============
CNT_IN_DROPS     1 per input beat dropped             4      the AXIS input
                                                             transfer
CNT_FIFO_ERRORS  1 per FIFO underflow or overflow     2      the scheduler's
                 event                                       report
CNT_PKTS_SENT    1 per packet sent on the output      3      the AXIS output
                                                             transfer with
                                                             TLAST
CNT_CORR_BYTES   bytes corrected in a decoded packet  2      the decoder's
                 (0 to 8)                                    result
CNT_CORR_BITS    bits corrected in a decoded packet   2      the decoder's
                 (0 to 64)                                   result
CNT_UNCORR_PKTS  1 per packet the decoder could not   2      the decoder's
                 correct                                     result
CNT_RING_DROPS   1 per packet dropped at the packet   2      the packet
                 store                                       store's report
CNT_DEINT_LOST   packets lost in the deinterleaver at 2      the
                 a loss of frame lock (0 to 15 per           deinterleaver's
                 report)                                     report
================ ==================================== ====== ==============

An event that lands in a live counter in the same cycle as a SNAPSHOT of
that channel is not in the snapshot, but it does land in the live counter.
With CLEAR set the live counter is left holding only that event's
increment, so no event is lost. The sticky STATUS bit of an event is set in
the same cycle as its counter.

Constellation capture
---------------------

The capture stores 4,096 consecutive decisions of one channel, taken at the
slicer input, in a RAM that software reads through the window at 0x8000.
Only symbols are captured. The SOURCE field of CAPTURE_CTRL is reserved and
the AGC output cannot be captured.

CAPTURE_CTRL

======= ========= ====== ===== =============================================
Bits    Field     Access Reset Description
======= ========= ====== ===== =============================================
[2:0]   CHANNEL   RW     0     Channel to capture
[4]     SOURCE    RO     0     Reserved, reads 0 (symbols only)
[5]     WAIT_LOCK RW     0     0: start with the next decision. 1: start
                               with the first decision taken while the
                               channel's LOCK.EQ_DD is set.
[8]     START     W1P    0     Starts a capture of 4,096 entries
======= ========= ====== ===== =============================================

CAPTURE_STATUS

======= ======= ===== ======================================================
Bits    Field   Reset Description
======= ======= ===== ======================================================
[0]     BUSY    0     A capture is armed or running
[1]     DONE    0     The window holds a complete capture
[2]     CUT     0     The last capture was cut short by a restart
[28:16] ENTRIES 0     Entries of the current or last capture that the
                      window holds, 0 to 4,096, always even
======= ======= ===== ======================================================

A write with START set copies CHANNEL and WAIT_LOCK into the capture, sets
BUSY and clears DONE, CUT and ENTRIES. From then on every decision of that
channel whose epoch is current is an entry, starting with the first one
allowed by WAIT_LOCK, which the capture checks in the decision's own cycle
(with WAIT_LOCK set it starts at once if LOCK.EQ_DD is already set). When the 4,096th entry is stored, BUSY clears,
DONE sets and CAPTURE_DONE is set in the captured channel's STATUS, which
raises the interrupt if its IRQ_ENABLE bit is set. A write of CHANNEL or
WAIT_LOCK without START does not touch a capture that is running.

Special cases:

- A restart or a stop of the captured channel after the first entry cuts
  the capture short: BUSY clears, CUT sets, DONE stays clear, ENTRIES keeps
  the entries stored, and CAPTURE_DONE is set in the channel's STATUS. A
  restart before the first entry leaves the capture armed, so software can
  start a capture and then enable the channel.
- A START while BUSY is set abandons the running capture without setting
  CAPTURE_DONE and starts a new one at once with the new CHANNEL and
  WAIT_LOCK. If the old capture ends in the same cycle (complete or cut),
  its DONE or CUT is overwritten by the new start but its CAPTURE_DONE
  status is still set.
- A capture armed on a channel that never runs stays BUSY until a new START
  or a block reset.
- A block reset clears CAPTURE_CTRL and CAPTURE_STATUS. The RAM is not
  cleared.

Capture window
~~~~~~~~~~~~~~

The window at 0x8000 to 0xBFFC holds 4,096 entries, entry n at
0x8000 + 4 * n, in capture order. Each entry reads I in [15:0] and Q in
[31:16], each a 9-bit signed value sign-extended to 16 bits. The value is
the slicer input divided by 32 and rounded down (``s >> 5``), saturated to
-256 to 255, so a decision level d reads as 16 * d and the outer 256-QAM
level (15) as 240.

A read while BUSY is set gives PSLVERR. A read of an entry at or above
ENTRIES returns what the RAM holds from an earlier capture, or an undefined
value after power-up. Writes to the window are ignored and complete without
error.

Constellation map
-----------------

Each channel has a map of 256 entries, one per first-quadrant point of
1024-QAM. Entry i holds in [7:0] the low bits of the point with levels
(2a + 1, 2b + 1), where

    i = 64 * (2 * (b >> 3) + (a >> 3)) + 8 * (b & 7) + (a & 7)

so the points with a and b below 8, which are all the points of the lower
orders, take entries 0 to 63 at i = 8 * b + a. The bits are right aligned
(m - 2 bits for an m-bit symbol), and the demapper ignores the entry bits
above them. The demapper document gives the decoding rule and the tables the
tests load.

.. list-table::
   :header-rows: 1
   :widths: 36 12 10 42

   * - Address of entry i of channel c
     - Name
     - Reset
     - Description
   * - 0x4000 + 0x400 * c + 4 * i
     - MAP_WIN
     - none
     - Entries 0 to 255
   * - 0x1000 + 0x400 * c + 0x100 + 4 * i
     - MAP
     - none
     - Entries 0 to 63, the same entries as MAP_WIN[0..63]

Both views reach the same RAM, so a write through one is read back through
the other. Reads are served at any time. Writes are refused while the
channel runs. A decision still in flight when the channel stops can read an
entry in the cycle before or after a write to it, and which value it gets is
free. Only that stale symbol is affected. The RAM content is undefined after
power-up until software writes the entries of the order in use. A block reset
leaves the map unchanged.

SRRC coefficient set
--------------------

SRRC[k] at offset 0x200 + 4 * k holds in [15:0] the signed coefficient of
taps k and 40 - k of the 41-tap matched filter, with SRRC[20] the centre
tap. The scale is 2^15 = 1.0, and the built-in set is scaled to a DC gain of
1, so its 41 taps sum to 32,768. The set is used when ROLLOFF_LOADED is set
in the active mode. Reads are served at any time and return the coefficient
in [15:0] with [31:16] zero. Writes are refused while the channel runs.

The loaded set is stored apart from the filter's context, so neither a
restart nor a block reset of the datapath alters it. Its RAM content is
undefined after power-up until software writes all 21 words.

Writes meeting hardware updates
-------------------------------

Every register that both software and hardware can change, and the outcome
when both act on it in one cycle. All other registers are written by only
one side.

================ ================================ ===========================
Register         Hardware update                  Outcome of a write in the
                                                  same cycle
================ ================================ ===========================
CTRL,            automatic restart request        the write decides, as in
ACTIVE_MODE,                                      Enable, restart and mode
ACTIVE_RATIO
STATUS           event setting a bit              the bit stays set, other
                                                  bits clear as written
CNT_* (SNAPSHOT) increment of a live counter      the snapshot holds the
                                                  value before the
                                                  increment, which lands in
                                                  the live counter
CAPTURE_CTRL,    end of the running capture       the new capture starts,
CAPTURE_STATUS                                    CAPTURE_DONE of the old
                                                  one is set
================ ================================ ===========================

A read returns the value of the setup cycle, so a read that meets a
hardware update (LOCK, AGC_GAIN, MER, MER_INFO, CAPTURE_STATUS, STATUS)
returns the value before it.
