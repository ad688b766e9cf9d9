Register map
============

The block is controlled over APB4 with 32-bit data and a 16-bit byte address
(PADDR[15:0]), on the datapath clock. Every register is one aligned 32-bit
word. A global block at 0x0000 identifies the block and holds the commands
that span channels. Channel c has its own block at 0x1000 + 0x400 * c, for c
from 0 to NUM_CHANNELS - 1. The capture window at 0x8000 reads back the
constellation capture. The C header ``sw/dh_demod_regs.h`` gives every
address, field mask and shift below.

Access types used in the tables:

- RW: read and write.
- RO: read only. A write is ignored and completes without error.
- WO: write only. A read returns zero.
- W1C: sticky, set by hardware, cleared by writing one.
- W1P: write one for a one-cycle pulse, reads as zero.
- LATER: specified here, not built yet. The word reads as zero and a write is
  ignored without error until the function is built.

Bits not named in a table read as zero and ignore writes.

Bus behaviour
-------------

A register access takes no wait state: PREADY is high in the first access
cycle. A table access (constellation map or SRRC set) waits for the datapath
unit that owns the RAM, which serves APB in cycles its own datapath does not
use.

===================== ===================================
Access                Wait states (access cycles minus 1)
===================== ===================================
Register              0
Constellation map     2, at most 3
SRRC coefficient set  2, at most 23
Refused access        0
===================== ===================================

PSLVERR is asserted, with no side effect, for:

- an address that no register, table or window occupies, including a channel
  block at or above NUM_CHANNELS;
- a table write while the channel is running (RUNNING set in ACTIVE_MODE);
- a table write whose PSTRB does not include every byte lane of the entry
  (PSTRB[0] for a map entry, PSTRB[1:0] for a coefficient);
- a SNAPSHOT write naming a channel at or above NUM_CHANNELS;
- once the capture is built, a capture window read while a capture is running.

PADDR[1:0] is ignored, so an access always reaches the whole word. Register
writes honour PSTRB per byte lane: a lane whose strobe is low keeps
its old bits, and for W1C and W1P fields a lane whose strobe is low clears or
pulses nothing. PPROT is ignored.

While i_rst_n is low PREADY is low, so no transfer completes during reset.
Every register holds its reset value when reset ends, and a transfer whose
setup phase is the first cycle after reset is served normally.

Global block
------------

======= ============== ====== ===========================================
Offset  Name           Access Description
======= ============== ====== ===========================================
0x0000  ID             RO     Fixed identification value 0x44480001
0x0004  CONFIG         RO     Build parameters
0x0008  SNAPSHOT       WO     Latches one channel's counters
0x000C  IRQ_SUMMARY    RO     Pending interrupt per channel
0x0010  CAPTURE_CTRL   LATER  Capture source and start
0x0014  CAPTURE_STATUS LATER  Capture progress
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

A write copies the seven live counters of CHANNEL into its counter
registers in one cycle, so they are read back as a consistent set. With
CLEAR set the live counters restart from zero in the same cycle.

IRQ_SUMMARY

================== ======= ===== ===========================================
Bits               Field   Reset Description
================== ======= ===== ===========================================
[NUM_CHANNELS-1:0] PENDING 0     Bit c is set while STATUS & IRQ_ENABLE of
                                 channel c is not zero
================== ======= ===== ===========================================

The interrupt output o_irq is a level, high while any PENDING bit is set. It
follows the status bits with one cycle of delay.

CAPTURE_CTRL (LATER)

======= ======= ===== ===========================================
Bits    Field   Reset Description
======= ======= ===== ===========================================
[2:0]   CHANNEL 0     Channel to capture
[4]     SOURCE  0     0: symbols at the slicer input, 1: samples at the
                      AGC output
[8]     START   0     W1P, starts a capture of 4,096 entries
======= ======= ===== ===========================================

CAPTURE_STATUS (LATER)

======= ======= ===== ===========================================
Bits    Field   Reset Description
======= ======= ===== ===========================================
[0]     BUSY    0     A capture is running
[1]     DONE    0     The window holds a complete capture
======= ======= ===== ===========================================

Capture window (LATER)
~~~~~~~~~~~~~~~~~~~~~~

The window at 0x8000 to 0xBFFC holds 4,096 entries, entry n at
0x8000 + 4 * n, in capture order. Each entry reads I in [8:0] and Q in
[24:16], both signed and sign-extended to 16 bits. A read while BUSY is set
gives PSLVERR. Writes are ignored. Until the capture is built every read
returns zero without error.

Channel block
-------------

The offsets below are relative to 0x1000 + 0x400 * c.

======= ================ ======= ==========================================
Offset  Name             Access  Description
======= ================ ======= ==========================================
0x000   CTRL             RW/W1P  Enable and restart
0x004   MODE             RW      Staged mode
0x008   RATIO            RW      Staged NCO step
0x00C   ACTIVE_MODE      RO      Mode in use, and the running state
0x010   ACTIVE_RATIO     RO      NCO step in use
0x014   CARRIER_FREQ     RW      Open-loop carrier NCO word, live
0x018   AGC              RW      AGC setpoint and loop gain, live
0x01C   FSYNC            RW      Frame sync hysteresis, live
0x020   CREDIT           RW      Output credit, live
0x024   LOOPCTL          RW      Loop controls, live
0x028   TIMING_GAIN_ACQ  LATER   Timing loop gains, acquisition
0x02C   TIMING_GAIN_TRK  LATER   Timing loop gains, tracking
0x030   CARRIER_GAIN_ACQ LATER   Carrier loop gains, acquisition
0x034   CARRIER_GAIN_TRK LATER   Carrier loop gains, tracking
0x038   EQ_STEP          LATER   Equalizer step sizes
0x03C   EQ_THRESH        LATER   Equalizer mode thresholds
0x040   LOS_THRESH       LATER   Loss-of-signal threshold
0x044   MER_WINDOW       LATER   MER averaging window
0x080   STATUS           W1C     Sticky events
0x084   IRQ_ENABLE       RW      Interrupt enables, one per STATUS bit
0x088   LOCK             RO      Lock state per loop
0x08C   AGC_GAIN         RO      Latest AGC gain
0x090   MER              LATER   Error power over the MER window
0x0A0   CNT_IN_DROPS     RO      Input beats dropped
0x0A4   CNT_FIFO_ERRORS  RO      Input FIFO underflows and overflows
0x0A8   CNT_PKTS_SENT    RO      Packets sent on the output
0x0AC   CNT_CORR_BYTES   RO      Bytes corrected by the RS decoder
0x0B0   CNT_CORR_BITS    RO      Bits corrected by the RS decoder
0x0B4   CNT_UNCORR_PKTS  RO      Packets the RS decoder could not correct
0x0B8   CNT_RING_DROPS   RO      Packets dropped at the packet store
0x100   MAP[0..63]       RW      Constellation map, 64 words
0x200   SRRC[0..20]      RW      Loaded SRRC coefficient set, 21 words
======= ================ ======= ==========================================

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

The acquisition sequencer, once built, restarts a channel on loss of signal
or of frame lock. That restart keeps the active mode and never reads the
staged registers, so a retune that software has only half written is never
applied by a signal loss.

MODE

======= ============== ===== ==============================================
Bits    Field          Reset Description
======= ============== ===== ==============================================
[2:0]   ORDER          0     0, 1, 2, 3, 4: 16-, 32-, 64-, 128-, 256-QAM.
                             5 to 7 are reserved.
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

- ORDER is at most 4;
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
boundary.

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
[19:16] SHIFT    0     Loop gain 2^-SHIFT
======= ======== ===== ====================================================

Software must program AGC before a start, because the reset value asks for
zero output power.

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
======= ============== ===== ==============================================

Software drives LOOPCTL until the acquisition sequencer is built. After that
the sequencer drives the loop controls and LOOPCTL will become an override.

Reserved settings (LATER)
~~~~~~~~~~~~~~~~~~~~~~~~~

These words are placed now so that software and the testbench keep their
addresses. Until the functions are built they read as zero and ignore
writes. Scales will be given with the units that use them.

================== ======= ============ ===================================
Register           Bits    Field        Description
================== ======= ============ ===================================
TIMING_GAIN_ACQ,   [3:0]   KP_MANTISSA  Proportional gain KP_MANTISSA *
TIMING_GAIN_TRK,                        2^-KP_SHIFT
CARRIER_GAIN_ACQ,
CARRIER_GAIN_TRK
\                  [12:8]  KP_SHIFT
\                  [19:16] KI_MANTISSA  Integral gain KI_MANTISSA *
                                        2^-KI_SHIFT
\                  [28:24] KI_SHIFT
EQ_STEP            [4:0]   CMA_SHIFT    Constant modulus step
                                        2^-CMA_SHIFT
\                  [12:8]  LMS_SHIFT    LMS step 2^-LMS_SHIFT
EQ_THRESH          [15:0]  ENTER_LMS    Error power below which LMS
                                        starts
\                  [31:16] EXIT_LMS     Error power above which the
                                        equalizer falls back to constant
                                        modulus
LOS_THRESH         [15:0]  POWER        Input power below which, at full
                                        gain, the signal counts as lost
MER_WINDOW         [4:0]   LOG2_SYMBOLS MER window of 2^LOG2_SYMBOLS
                                        symbols
================== ======= ============ ===================================

Status, interrupts and measurements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

STATUS and IRQ_ENABLE share one layout. A STATUS bit is set by its event
and stays set until software writes one to it. If an event and a clearing
write meet in one cycle the event wins and the bit stays set. IRQ_ENABLE
resets to 0.

===== ================ ====================================================
Bit   Field            Set by
===== ================ ====================================================
[0]   IN_DROP          an input beat of the channel dropped by the scheduler
[1]   FIFO_ERR         an input FIFO underflow or overflow
[2]   NCO_CLAMP        the timing NCO control word reaching its clamp
[3]   CONFIG_ERR       a software start with an invalid mode
[4]   RING_DROP        a packet dropped at the packet store
[5]   RS_FAIL          a packet the RS decoder could not correct
[6]   FRAME_LOCK_FALL  frame lock going from 1 to 0, whatever the cause
                       (also a restart or a stop)
[7]   TS_LOCK_FALL     transport stream lock lost (LATER, never set yet)
===== ================ ====================================================

LOCK

===== ========= ====================================================
Bit   Field     Description
===== ========= ====================================================
[0]   AGC       AGC settled (LATER, reads 0)
[1]   TIMING    Timing loop locked (LATER, reads 0)
[2]   CARRIER   Carrier loop locked (LATER, reads 0)
[3]   EQ_DD     Equalizer in decision-directed mode (LATER, reads 0)
[4]   FRAME     Frame sync locked, the live level from the frame sync
[5]   TS        Transport stream locked (LATER, reads 0)
===== ========= ====================================================

AGC_GAIN holds in [15:0] the last gain the AGC posted for the channel, in
the AGC unit's format, reset 0. MER (LATER) will hold in [31:0] the error
power summed over the MER window.

Counters
~~~~~~~~

Each channel has seven live counters. They are 32 bits wide, saturate at
0xFFFFFFFF, reset to zero with the block and are not cleared by a channel
restart. Software reads them only through the CNT registers, which hold the
values latched by the last SNAPSHOT of that channel (zero before the first).

================ ==================================================
Counter          Increment
================ ==================================================
CNT_IN_DROPS     1 per input beat dropped
CNT_FIFO_ERRORS  1 per FIFO underflow or overflow event
CNT_PKTS_SENT    1 per packet sent on the output (at its last beat)
CNT_CORR_BYTES   bytes corrected in a decoded packet (0 to 8)
CNT_CORR_BITS    bits corrected in a decoded packet (0 to 64)
CNT_UNCORR_PKTS  1 per packet the decoder could not correct
CNT_RING_DROPS   1 per packet dropped at the packet store
================ ==================================================

An event that lands in a live counter in the same cycle as a SNAPSHOT of
that channel is not in the snapshot, but it does land in the live counter.
With CLEAR set the live counter is left holding only that event's
increment, so no event is lost.

Constellation map
~~~~~~~~~~~~~~~~~

MAP[i] at offset 0x100 + 4 * i holds in [5:0] the low bits of the
first-quadrant point with levels (2a + 1, 2b + 1), where i = 8 * b + a. The
bits are right aligned (m - 2 bits for an m-bit symbol). The demapper
document gives the decoding rule and the tables the tests load. Reads are
served at any time. Writes are refused while the channel runs. A decision
still in flight when the channel stops can read an entry in the cycle before
or after a write to it, and which value it gets is free. Only that stale
symbol is affected.

SRRC coefficient set
~~~~~~~~~~~~~~~~~~~~

SRRC[k] at offset 0x200 + 4 * k holds in [15:0] the signed coefficient of
taps k and 40 - k of the 41-tap matched filter, with SRRC[20] the centre
tap. The scale is 2^15 = 1.0, and the built-in set is scaled to a DC gain of
1, so its 41 taps sum to 32,768. The set is used when ROLLOFF_LOADED is set
in the active mode. Reads are served at any time and return the coefficient
in [15:0] with [31:16] zero. Writes are refused while the channel runs.

The loaded set is stored apart from the filter's context, so neither a
restart nor a block reset of the datapath alters it. Its RAM content is
undefined after power-up until software writes all 21 words.
