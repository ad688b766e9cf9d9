Acquisition sequencer
=====================

The sequencer (``dh_seq``, in the control unit) takes every running channel
through acquisition on its own: AGC first, then the timing loop and the
carrier frequency loop together with the blind equalizer, then the carrier
phase loop and the decision-directed equalizer, then frame sync. It drives
the loop controls that every stage samples at its slot boundary, keeps the
LOCK bits, and asks for an automatic restart when the signal is lost, when a
step runs past its time limit, or when frame lock stays lost. After a loss
of signal the channel waits in AGC until the signal is back.

We keep each channel's state in flip-flops, a few dozen bits per channel,
so the four lock detectors and the packet and frame-lock inputs are served
in parallel and no post is ever held back or lost. Posts from the four
detectors can arrive in the same cycle, for the same or for different
channels, and each is applied in full.

Ports
-----

======================= ===== ================================================
Port                    Dir   Description
======================= ===== ================================================
``i_enable``            in    RUNNING per channel
``i_restart``           in    every restart pulse, software or automatic
``i_mode``              in    active mode (D and RATIO are read)
``i_tune``              in    live tuning (``frame_timeout`` is read)
``i_override``          in    LOOPCTL.OVERRIDE per channel
``i_loopctl_sw``        in    the LOOPCTL fields per channel
``i_agc``               in    AGC lock post, with ``i_agc_valid``
``i_timing``            in    timing lock post, with ``i_timing_valid``
``i_carrier``           in    carrier frequency lock post, with
                              ``i_carrier_valid``
``i_eq``                in    equalizer lock post, with ``i_eq_valid``
``i_frame_lock``        in    frame sync lock level per channel
``i_pkt_valid``         in    first byte of a packet leaving the
                              deinterleaver, channel in ``i_pkt_chan``
``i_gain``              in    AGC gain post (signed Q4.12, base-2 log of the
                              amplitude gain), with ``i_gain_valid`` and
                              ``i_gain_chan``, once per slot
``o_loopctl``           out   loop controls per channel, to every stage
``o_lock``              out   LOCK bits per channel
``o_state``             out   sequencer state per channel
``o_restart_req``       out   one-cycle automatic restart request
``o_restart_cause``     out   cause of the request, valid with it
``o_los_wait``          out   the channel waits for its signal (LOCK.LOS)
======================= ===== ================================================

A post carries good (the figure is inside the lock window) and bad (outside
the unlock window). A post with neither flag, or with both, is neutral.

States and loop controls
------------------------

Each channel is in one of six states. The state is read by software in LOCK
(the register map gives the field).

======= ======== ======= ======= ======= ======= ==============================
Code    State    timing  timing  carrier carrier eq_mode
                 enable  track   enable  track
======= ======== ======= ======= ======= ======= ==============================
0       IDLE     0       0       0       0       HOLD
1       AGC      0       0       0       0       HOLD
2       FREQ     1       0       1       0       CMA
3       PHASE    1       1       1       1       LMS if EQ_DD, else CMA
4       FRAME    1       1       1       1       LMS if EQ_DD, else CMA
5       TRACK    1       1       1       1       LMS if EQ_DD, else CMA
======= ======== ======= ======= ======= ======= ==============================

Codes 6 and 7 are never used. In FREQ the timing loop uses its acquisition
gains, the derotator's band-edge frequency loop drives the carrier NCO, and
the equalizer's phase loop runs its fourth-power detector in the wide and
then the narrow gear. From PHASE on, the timing loop uses its tracking
gains, the frequency loop is frozen and the phase loop's frequency term is
offloaded to the derotator. The phase loop keeps its fourth-power gears
until EQ_DD and the equalizer's LMS, and then runs decision-directed
(equalizer and derotator notes). With OVERRIDE clear, ``o_loopctl`` is this table for
the channel's state and LOCK.EQ_DD, and it changes in the same cycle as the
state or EQ_DD that selects it. So ``eq_mode`` is LMS only while EQ_DD is
set.

States advance only forward during one acquisition. A channel goes back to
AGC only through a restart.

Transitions
-----------

============== ============================================= ================
From           Condition                                     To
============== ============================================= ================
IDLE           RUNNING set                                   AGC
AGC            waiting for the signal                        AGC
AGC            LOCK.FRAME                                    TRACK
AGC            LOCK.AGC                                      FREQ
FREQ           LOCK.FRAME                                    TRACK
FREQ           LOCK.TIMING and LOCK.CARRIER                  PHASE
PHASE          LOCK.FRAME                                    TRACK
PHASE          LOCK.EQ_DD                                    FRAME
FRAME          LOCK.FRAME                                    TRACK
any            RUNNING clear                                 IDLE
any            restart pulse                                 AGC (IDLE if
                                                             RUNNING clear)
============== ============================================= ================

Where two rows of one state hold, the upper one is taken. A transition
takes place in the cycle after the LOCK bits that cause it are first seen
on ``o_lock``. TRACK is left only by a restart or a stop. Once in TRACK, a
fall of LOCK.TIMING or LOCK.CARRIER changes nothing but the bit. Frame lock
moves a channel to TRACK from any acquisition state, so a channel whose
equalizer reaches frame lock in constant modulus is not restarted for
lack of EQ_DD.

Lock detectors and hysteresis
-----------------------------

Each detector has its own count of consecutive good posts to lock and of
consecutive bad posts to unlock. A good post extends a run of good posts
and ends a run of bad ones, a bad post does the opposite, and a neutral post
ends both. Runs saturate at 31.

========= ===================================== ======== ========== ==========
LOCK bit  Detector                              Lock     Unlock     Other fall
========= ===================================== ======== ========== ==========
AGC       AGC (good = settled, bad = loss of    4 good   16 bad     none
          signal)
TIMING    timing detector                       8 good   16 bad     none
CARRIER   carrier frequency detector            8 good   16 bad     none
EQ_DD     equalizer decision error (good =      8 good   4 bad      frame lock
          below ENTER_LMS in the narrow gear                        fall
          or in LMS, bad = above EXIT_LMS)
========= ===================================== ======== ========== ==========

A bit rises when its run of good posts reaches the lock count and falls when
its run of bad posts reaches the unlock count. While OVERRIDE is clear,
EQ_DD rises only in PHASE, FRAME and TRACK. A run that reached the lock
count earlier raises EQ_DD in the cycle after the channel enters PHASE. With
OVERRIDE set every bit follows its detector in any state.

EQ_DD is judged only in the phase loop's narrow gear. The equalizer posts
good only there or in LMS, so the sequencer needs no gear input of its own.
The equalizer's run of good posts counts from FREQ on, so the steps overlap
where they do not conflict: a channel whose narrow gear already meets
ENTER_LMS when timing and carrier lock rise goes from FREQ to PHASE and to
FRAME in consecutive cycles. The equalizer does not enter LMS in FREQ,
while the timing loop is still in its acquisition gear.

LOCK.FRAME is the frame sync's lock level. LOCK.TS is set when a packet of
the channel leaves the deinterleaver while the frame sync holds lock, and it
clears when LOCK.FRAME clears. The deinterleaver holds its output until it
has been primed since frame lock, so the first packet seen is one that left
after frame lock rose.

Every LOCK bit is clear while the channel is not running and after a
restart.

Normal acquisition
------------------

After a software start, the channel enters AGC and the events follow in this
order:

1. LOCK.AGC rises and the channel enters FREQ.
2. LOCK.TIMING and LOCK.CARRIER rise, in either order, and the channel
   enters PHASE when both are set.
3. LOCK.EQ_DD rises, ``eq_mode`` becomes LMS and the channel enters FRAME.
4. LOCK.FRAME rises and the channel enters TRACK.
5. LOCK.TS rises with the first packet.

A channel that reaches frame lock in FREQ or PHASE skips to TRACK, and
EQ_DD then rises in TRACK, so the order of the last three events can change.

Time limits
-----------

Time is counted in symbols of the channel, from the active mode, so the same
limits apply at every symbol rate. Once per frame (``NUM_CHANNELS`` x 48
cycles, one slot of 16 input samples of each channel) a running channel's
timer adds RATIO / (D x 2^21) symbols, truncated to a multiple of 2^-6
symbol. The timer is cleared at every change of state, while OVERRIDE is
set, while the channel is not running or waits for its signal, and in TRACK
while LOCK.FRAME is set. It stops at 65,536 symbols, which is beyond every
limit, so it never wraps. No limit applies while the channel waits for its
signal.

========= ================================= ======================== ==========
State     Limit                             At the limit             Cause
========= ================================= ======================== ==========
AGC       2,000 symbols                     restart request          ACQ_TIMEOUT
FREQ      26,000 symbols                    restart request          ACQ_TIMEOUT
PHASE     20,000 symbols                    restart request          ACQ_TIMEOUT
FRAME     14,000 symbols                    restart request          ACQ_TIMEOUT
TRACK     LOS_THRESH.FRAME_TIMEOUT symbols  restart request          FRAME_TIMEOUT
          with LOCK.FRAME clear
========= ================================= ======================== ==========

The limit is reached when the whole symbols of the timer are at or above the
limit. FRAME_TIMEOUT resets to 12,288 symbols, and a value of 0 asks for a
restart as soon as frame lock is lost in TRACK.

The FREQ limit covers three windows of the timing lock detector (8,192
symbols each). The first window after the timing loop closes still holds
the pull-in, and in ``test-tb-closed`` timing lock rose at the end of the
second or the third window. The FRAME limit holds 68 packets at 256-QAM and
34 at 16-QAM. The PHASE limit leaves room for the 17,800 symbols that the
slowest channel of ``test-tb-closed`` spent in PHASE before EQ_DD rose
(derotator note). A limit of 10,000 symbols, run in a copy of the tree,
passed seven channels of ``test-tb-closed`` and six of its mirror against
eight and eight, because second acquisitions also failed.

The limits sum to 62,000 symbols. A channel that runs into a limit has
therefore usually missed the 50,000-symbol lock-time target already, and
the limits decide only how soon a stuck acquisition starts again. At 1.74
MBaud a symbol lasts four times as long as at 6.92 MBaud, and the limits
stretch with it.

Automatic restart
-----------------

A running channel with OVERRIDE clear that does not wait for its signal asks
for a restart when one of these holds, in this order of priority for the
cause:

- Loss of signal (LOS), in every state from AGC on, when either
  - the run of bad AGC posts has reached 16 (the AGC posts bad when its gain
    is at its limit and its output power is below LOS_THRESH.POWER), or
  - the latest AGC gain post lies more than LOS_MARGIN above the held gain
    (below).
- ACQ_TIMEOUT. The timer of AGC, FREQ, PHASE or FRAME has reached its limit
  and the channel does not change state in that cycle.
- FRAME_TIMEOUT. The channel is in TRACK and LOCK.FRAME has been clear for
  FRAME_TIMEOUT symbols.

``o_restart_req`` is high for one cycle with ``o_restart_cause``. It is never
raised for a channel whose ``i_enable`` is low, whose ``i_override`` is high,
which has a restart pulse in that cycle or which waits for its signal. After
a request the channel makes no further request until its restart pulse
arrives or it stops running. The register file turns the request into a
restart one cycle later, and the restart then clears the condition.

A restart, whatever its source, returns the channel to AGC with every LOCK
bit clear, every run and the timer cleared, and no request pending. A post,
a packet or a frame-lock level that reaches the ports in the cycle of the
restart pulse is discarded. A restart pulse that arrives while the channel's
own request is pending is automatic. Any other restart pulse is a software
start.

Loss of signal
--------------

The restart that a loss of signal asks for is the only one while the signal
stays away. With its pulse the channel enters AGC and waits there:

- LOCK.LOS is set and the state stays AGC, whatever the lock bits do.
- The timer stays at zero, so the AGC limit does not apply.
- No restart is requested.
- The AGC keeps running on whatever it receives, and its lock runs and
  LOCK.AGC follow its posts as usual.

The wait ends when the AGC's last four posts were good and the latest gain
post lies within LOS_MARGIN of the held gain. LOS then clears and the
channel acquires in its active mode from AGC with a fresh timer, as after
any restart. A software start or a stop also ends the wait. Other channels
are not touched.

The margin rule covers a carrier that goes while noise stays. The AGC then
lifts the noise to its setpoint, below its gain limit, so the power rule
never fires. Without the rule the frame timeout restarted such a channel
again and again without LOS status.

The held gain is the AGC gain at the channel's last transport-stream lock.
While LOCK.TS is set every gain post of the channel moves the held gain one
LSB (2^-12, 0.0015 dB) towards the posted gain, except the first post of a
lock, which the held gain takes whole. A post moves the held gain only if
LOCK.TS is set in the cycle of the update. The AGC posts once per slot, so
the held gain follows the signal's level at up to 1.5 dB per millisecond.
It does not take every post because LOCK.TS falls only when the frame sync
has missed FSYNC.MISSES sync bytes, three packets at the reset value (612
symbols at 256-QAM, 1,224 at 16-QAM), while the AGC lifts the noise within
a few dozen symbols. A held gain that took every post would follow the
noise up before LOCK.TS falls and hide the loss. At 1.74 MBaud and 16-QAM
the three packets last 0.7 ms, in which the held gain can rise about 1 dB.

Every automatic restart keeps the held gain, so the margin rule still works
in the wait that follows a loss. A stop or a software start drops it, and
before the first transport-stream lock after that there is no held gain and
only the power rule applies. A difference is taken as gain minus held gain
in 17 bits, so it never wraps, and LOS_MARGIN is unsigned.

Equalizer fallback
------------------

From PHASE on, the equalizer mode follows EQ_DD. When four bad equalizer
posts in a row clear EQ_DD, or LOCK.FRAME falls, the equalizer goes back to
constant modulus in the same cycle as EQ_DD clears. No restart follows and
the state does not change. A frame lock fall also ends the equalizer's run
of good posts, so EQ_DD rises again only after eight new good posts.

OVERRIDE
--------

With LOOPCTL.OVERRIDE set, ``o_loopctl`` equals the LOOPCTL fields in the
same cycle, whatever the state. The sequencer holds its state, keeps its
timer at zero and makes no restart request. The LOCK bits still follow the
detectors, the frame sync and the packets. A restart pulse still returns the
channel to AGC with every LOCK bit clear, and it then stays in AGC. When
OVERRIDE is cleared the channel continues from the state it holds with a
fresh timer, and a loss of signal already counted is requested at once.

Channel not running
-------------------

While ``i_enable`` is low the channel is in IDLE, its loop controls are those
of IDLE (or LOOPCTL with OVERRIDE set), every LOCK bit is clear, posts and
packets for it are discarded and it makes no request.

Timing
------

Every input is registered once before it reaches a run, a LOCK bit or the
state. The timer's 23-bit add and its limit compare are the longest paths.
A gain post is registered, its difference to the held gain of its channel
is formed in the next cycle, and the margin compare and the held gain's
step follow in the cycle after that.

================================================ ==========================
Event in cycle t                                 Seen at the outputs
================================================ ==========================
post, packet or frame lock change                ``o_lock`` in cycle t + 2
LOCK bits in cycle t                             ``o_state`` and
                                                 ``o_loopctl`` in cycle t + 1
EQ_DD change in cycle t                          ``eq_mode`` in cycle t
run, state or timer value in cycle t that        ``o_restart_req`` in
completes a restart condition                    cycle t + 1
restart pulse or ``i_enable`` low in cycle t     cleared state in cycle t + 1
OVERRIDE or LOOPCTL change in cycle t            ``o_loopctl`` in cycle t
gain post in cycle t                             held gain and margin
                                                 result in cycle t + 3,
                                                 ``o_restart_req`` in cycle
                                                 t + 4
restart pulse of a LOS request in cycle t        ``o_los_wait`` in cycle t + 1
================================================ ==========================

So the 16th bad AGC post in a row at cycle t clears LOCK.AGC in cycle t + 2
and raises ``o_restart_req`` in cycle t + 3.

Constants
---------

The counts of the hysteresis table are the constants
``SEQ_<DETECTOR>_LOCK_POSTS`` and ``SEQ_<DETECTOR>_UNLOCK_POSTS`` of
``dh_seq_pkg``. The limits of the time-limit table are its
``SEQ_<STATE>_LIMIT``. FRAME_TIMEOUT
and LOS_MARGIN are registers, with the reset values
``FRAME_TIMEOUT_RESET`` and ``LOS_MARGIN_RESET`` of the same package.

Assertions
----------

``dh_seq`` checks with concurrent assertions that a restart request is made
only for a running channel out of override and without a restart pulse,
that no channel asks twice before its restart arrives or in the cycle
after a restart, that no channel asks while it waits for its signal (so a
loss of signal gives exactly one restart), that a waiting channel is in AGC
with its timer at zero, that the held gain changes only in a cycle after
one with LOCK.TS set, that every LOCK bit is clear and the state is AGC or
IDLE in the cycle after a restart pulse, that ``eq_mode`` is LMS only with
EQ_DD set while OVERRIDE is clear, that ``o_loopctl`` equals LOOPCTL while
OVERRIDE is set, that TS is set only with FRAME, and that a post's channel
lies within the build.

Verification
------------

The top-level acquisition runs of ``dv/tb/acq.mk`` are written from this
note. We simulated the unit in a scratch testbench outside the project,
which is not kept. It ran directed cases for every latency of the timing
table, the normal acquisition order, equalizer fallback, LOS, every time
limit at 6.92 MBaud and the AGC limit at 1.74 MBaud, override and stopped
channels, and two million random cycles at 8 and at 2 channels against a
cycle model written from this note, with no mismatch and no assertion
failure. ``test-tb-regs``, ``test-tb-loss`` and ``test-tb-sync`` passed with
the sequencer in place while every channel was held in override.

We also ran ``test-tb-closed`` with the timing, carrier and equalizer lock
detectors in place, watching the sequencer from a scratch copy of the
testbench. Every channel had LOCK.AGC about 150 symbols after its start and
LOCK.CARRIER after 5,200 to 7,000 symbols. LOCK.TIMING rose at about 16,600
symbols on four channels and 24,800 on three, and channel 3 had none within
its limit. In PHASE the MER stayed between 19.4 and 19.9 dB, as it was in
FREQ, so the carrier phase loop did not lock, EQ_DD never rose and each
channel was restarted at what was then its PHASE limit of 12,000 symbols.
The run therefore still failed at that point.

With the fourth-power phase error before LMS and the order-scaled timing
detector, ``test-tb-closed`` and ``test-tb-closed-mirror`` pass on all
eight channels, with first packets after 15,554 to 46,561 symbols and MER
43.7 to 44.6 dB. Five channels of the sixteen were restarted once at a
time limit, four at the PHASE limit and one at the FREQ limit for lack of
timing lock. The derotator note gives every channel.

In ``test-tb-los`` the channel that loses its signal was restarted 36 times
during the loss, with AUTO_RESTART and LOS set, the state back in AGC and
the active mode kept. Its other checks passed, and the run failed only
because no channel reached transport-stream lock.

In ``test-tb-pullin`` channel 7 (64-QAM at 6.92 MBaud, +2,000 ppm and -6%
carrier offset) went through every state on its seventh acquisition. From
that restart LOCK.AGC came after 150 symbols, LOCK.CARRIER after 5,200,
LOCK.TIMING after 24,800 (the third timing window), EQ_DD 7,200 symbols
into PHASE, frame lock 2,800 symbols later and LOCK.TS 4,400 symbols after
that, about 39,000 symbols in all, with the MER at 36.7 dB in TRACK. The
wait for timing lock was the longest step. Channels 0, 1 and 4 were
restarted at their PHASE limit as above. Channels 2, 3, 5 and 6 (64- and
16-QAM) had carrier lock but no timing lock within the FREQ limit at every
attempt, and the run fails. On the current build the run passes on seven
channels of eight and fails on channel 6 (16-QAM at 1.74 MBaud), whose
first acquisition was restarted at the PHASE limit and whose second
reached frame lock at 48,583 symbols but delivered no packet within
50,000.
