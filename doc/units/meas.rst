Registers and measurements
==========================

The control unit holds the APB register file, the per-channel status and
counters, and the two measurements, MER and the constellation capture. It
runs on the datapath clock and shares no arithmetic with the datapath. The
register map and every rule that software sees are in ``registers.rst``.
This note covers how the unit is built.

Structure
---------

============================ ===============================================
Module                       Content
============================ ===============================================
``dh_ctrl``                  APB decode, transfer state, read mux, table
                             ports, CAPTURE_CTRL
``dh_ctrl_regs``             CTRL, staged and active mode, live settings,
                             LOOPCTL, tuning, software and automatic restart
``dh_ctrl_status``           STATUS, IRQ_ENABLE, lock edges, LOCK, AGC_GAIN,
                             the interrupt
``dh_ctrl_count``            event input stage, eight saturating counters per
                             channel, snapshot registers
``dh_meas_mer``              decision error power per channel
``dh_meas_capture``          capture control and the capture RAM
============================ ===============================================

A completed register write is passed to the submodules as one
``reg_write_t`` (valid, register, channel, data, strobes) in the access
cycle, and each submodule applies the writes of its own registers. Every
read is decoded in the setup cycle from the registers as they stand, and the
word is registered, so a register read takes no wait state.

Restarts
--------

A software start gives the restart pulse one cycle after the CTRL write. An
automatic request from the sequencer (``i_auto_restart``) gives it one cycle
after the request, through the same register, and changes nothing else.
The request is dropped when RUNNING is clear, or when a CTRL write of the
channel in the same cycle starts it (one pulse, the software's mode) or stops
it (no pulse). STATUS.AUTO_RESTART and STATUS.LOS are set from the request
that is taken, in the cycle before the pulse.

Lock state and events
---------------------

``i_lock`` and ``i_seq_state`` are registered once, and LOCK reads the
registered copy. A second register holds the previous value, and the status
events are the differences between the two, so an edge sets its STATUS bit
two cycles after it appears on ``i_lock``. The registered EQ_DD bit is also
the capture's WAIT_LOCK trigger.

The MER window follows the equalizer mode that the stages run, which the
unit takes from the sequencer's loop controls (``i_loopctl``, whose
``eq_mode`` is LOOPCTL.EQ_MODE with OVERRIDE set and the sequencer's mode
otherwise). It does not follow the lock bit, because with OVERRIDE set the
lock bits follow their detectors while software holds the mode.

Counters
--------

Each event source names one channel per cycle, so one saturating adder per
counter kind is shared by the channels. The event, its channel and its
increment are registered at the input, and the counter is written in the
next cycle. The sticky bit of the event is set from the same registered
event. That gives the delays of the counter table in ``registers.rst``: two
cycles from a report at the unit's input, and one or two more for the
events whose source registers them after the port transfer.

CNT_SAT is raised by any increment whose saturating sum is 0xFFFFFFFF,
which covers a counter that reaches the limit exactly and every increment
lost at the limit.

MER
---

The measurement takes every decision of ``i_dec`` and works in five
pipeline stages. No stage holds more than one multiply or one add.

===== =====================================================================
Stage Work
===== =====================================================================
1     register the decision, its channel, epoch and hold flag
2     error per axis, 512 d - s, 17 bits signed
3     square per axis, 17 x 17 bits, kept to 32 bits unsigned
4     sum of the two squares, 32 bits
5     add to the channel's 40-bit saturating sum, count, post
===== =====================================================================

The two squares are the only multipliers, both wider than 8 x 8. The error
of one axis is at most 2^15 + 15 * 2^9 = 40,448 in magnitude, so a square is
below 2^31 and the sum of both fits 32 bits. A window of 2^20 symbols can
reach 2^52, so the 40-bit sum saturates. The posted MER is the sum shifted
down by 8, which keeps a 16-symbol window of noiseless 256-QAM above a few
hundred units.

Per channel the unit keeps the 40-bit sum, a 20-bit symbol count, the window
length and whether it runs in LMS, the previous epoch and 2-bit mode, a
discard flag, a 4-bit guard count, and the posted MER, POSTS, EQ_DD and
LOG2, about 126 flip-flops. MER_INFO.EQ_DD is set for a window that opened
in ``EQ_LMS``. A
decision is current in stage 5 if its epoch is still the channel's epoch,
so a decision that was in flight at a restart is dropped there. A current
decision is taken into the window unless it is held or guarded:

- Held. The equalizer marks a decision held (``dec.hold``) when its symbol
  falls in the span of an AGC level step. A held decision neither adds to
  the sum nor counts toward the 2^N symbols, and the window goes on across
  it.
- Guarded. The mode is one of ``EQ_HOLD``, ``EQ_CMA`` and ``EQ_LMS`` (and
  the unused code 3), as ``i_eq_mode`` gives it. In the first cycle in which
  ``i_eq_mode`` of a channel differs from its value in the cycle before, the
  window in progress is discarded and the guard is set to 8. Every change
  counts, also one between held taps and constant modulus.
  That cycle's decision of the channel, if any, and the following current
  decisions of the channel, held or not, are left out until 8 have passed.
  The next decision taken opens a new window from zero.

The guard is there because the equalizer samples its mode at its own slot
boundary. After the sequencer (or software, with OVERRIDE set) changes the
mode, the rest of the slot in progress at the equalizer still comes from
the old mode, and a slot holds at most 8 symbols. Leaving out 8 decisions
therefore keeps every window to one mode. A new epoch clears the guard,
since the decisions in flight are dropped anyway. A decision reaches
stage 5 four cycles after it leaves the slicer, so the decisions left out
are those that leave the slicer at most four cycles before the mode change
reaches the unit, or later.

Because the accumulator is written only by the decision of its own channel
in stage 5, decisions of different channels can follow each other in
consecutive cycles without a hazard.

The result is posted in the cycle after stage 5 of the window's last
decision, which is five cycles after the decision leaves the equalizer.

Capture
-------

The capture keeps its own two-stage copy of the decision stream. The second
stage scales each slicer input to nine bits (``s >> 5``, saturated), and the
control stage takes a decision as an entry when its channel is the captured
one and its epoch is current. Entries are paired: the even entry waits in a
holding register and is written with the odd one as one 36-bit word, because
the macro has no write mask. The RAM is one ``fakeram7_2048x39`` behind
``dh_ram_sp`` (2,048 words, 3 bits unused), with the even entry in bits
[17:0] and the odd entry in [35:18], Q above I in each.

======= ========================================================
State   Meaning
======= ========================================================
IDLE    no capture, the window is readable
ARMED   started, waiting for the first entry (and for EQ_DD with
        WAIT_LOCK)
RUN     storing, the epoch of the first entry is held
======= ========================================================

In RUN a change of the channel's epoch ends the capture at once as CUT. In
ARMED no epoch is held, so a restart does not disturb an armed capture. A
START takes priority over every other change of state.

A window read is refused while the capture is ARMED or RUN. In IDLE the read
is issued to the RAM in the first access cycle from the registered address,
the RAM answers in the second, and the sign-extended entry is registered
with PREADY for the third, which gives the two wait states of the register
map. Capture writes and window reads never meet on the RAM port, and an
assertion checks it.

Budgets
-------

The unit adds two multipliers wider than 8 x 8 (the MER squares) to the
block. ``make synth`` on the eight-channel build gave these figures for the
unit:

=================================== ============ ===================
Figure                              Control unit Whole block (limit)
=================================== ============ ===================
Flip-flops                          8,209        46,643 (48,000)
Multipliers wider than 8 x 8        2            74 (96)
Worst setup slack inside the unit   +240 ps      +10.3 ps
=================================== ============ ===================

Most of the unit's flip-flops are the counters and their snapshots (4,096),
the tuning registers (about 1,200) and the MER state (about 1,000). The
slack is the synthesis estimate with wires, buffers and clock tree, not a
layout.

Verification
------------

What was run on this unit, on the eight-channel build unless stated:

- ``make lint`` (Verilator and slang at 8 and 2 channels), ``make elab`` and
  ``make synth`` pass.
- ``test-tb-trace``, ``test-tb-staged``, ``test-tb-coef`` and
  ``test-tb-loss`` pass.
- ``test-tb-regs`` fails only on its reset-value checks of the seven tuning
  words, which now read the stage packages' reset values given in the
  register map.
- ``test-tb-closed`` failed (a listed known failure). It was run once, on
  the testbench version whose mid-run LOOPCTL write left OVERRIDE clear.
- The register runs ``test-tb-regmap``, ``test-tb-mer-reg``,
  ``test-tb-counters``, ``test-tb-capture`` and ``test-tb-irq`` pass.
- ``test-tb-regmap-two`` passes on the two-channel build.

Not run: place and route, and a gate-level simulation of the unit.

``test-tb-mer-reg`` also switches channel 4 (30 dB Es/N0, windows of 2^12
symbols) from held taps to constant modulus and back beside the LMS switch
of channel 0, and checks its last window against a cut at each switch. It
writes EQ_MODE = 3 and then 0 on channel 5, which the register file passes
on as held taps both times, and checks that its windows go on uncut. On
the build whose unit saw only LMS against the rest it fails there (MER
0x0023abde against 0x0023ef7e for the rule's windows), and with the whole
mode it passes on every channel.

With the held decisions and the mode guard, ``test-tb-mer-reg`` fails on
channel 0: its search for the window cut at the LMS switch looks only at
the decisions within 8 cycles of the switch, while the guard moves the cut
8 decisions later. A copy of the test whose search range was moved by 8
decisions passed on every channel. The committed test must follow the new
rule.

Known weaknesses
----------------

- CNT_SAT cannot be reached in a simulation of practical length, so the
  saturation path is checked only by reasoning.
- The guard of 8 decisions rests on the limit of 8 symbols per slot and on
  the mode reaching the equalizer and this unit in the same cycle (both
  come from the sequencer's registers, or from LOOPCTL with OVERRIDE set).
  A later change of either path must keep that.
- Until the equalizer sets ``dec.hold``, no decision is held and the window
  takes the symbols of a level step.
- P_ref assumes equiprobable points. It does not hold for a channel whose
  data is not randomized.
- The tuning reset values in the register map and the header are copies of
  the stage packages, so they must be updated when a stage changes its
  package.
