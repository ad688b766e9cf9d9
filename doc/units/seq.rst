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
``i_eq_carrier``        in    the phase loop's carrier verdict, valid with
                              ``i_eq_valid`` (good in the narrow gear past
                              its trial, bad in the wide gear, neither in
                              the trial or a held slot)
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
gains on the pre-filtered derotator output (interpolator note), the derotator's band-edge frequency loop drives the carrier NCO, and
the equalizer's phase loop runs its fourth-power detector in the wide
gear. From PHASE on, the timing loop uses its tracking
gains on the matched-filter output, the frequency loop is frozen and the phase loop's frequency term is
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
CARRIER   carrier frequency detector, from      8 good   16 bad     none
          PHASE on the phase loop's gear
EQ_DD     equalizer decision error (good =      8 good   4 bad      frame lock
          below ENTER_LMS in the narrow gear                        fall
          or in LMS, bad = above EXIT_LMS)
========= ===================================== ======== ========== ==========

A bit rises when its run of good posts reaches the lock count and falls when
its run of bad posts reaches the unlock count. While OVERRIDE is clear,
EQ_DD rises only in PHASE, FRAME and TRACK. A run that reached the lock
count earlier raises EQ_DD in the cycle after the channel enters PHASE. With
OVERRIDE set every bit follows its detector in any state.

EQ_DD is judged only in the phase loop's narrow gear, once it has passed
its trial. The equalizer posts good only there or in LMS, so the sequencer needs no gear input of its own.
The narrow gear needs ``carrier_track``, so it is never reached in FREQ
(equalizer note, Narrow gear entry), and the equalizer's run of good posts
starts in PHASE or TRACK. The equalizer does not enter LMS in FREQ, while
the timing loop is still in its acquisition gear.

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
symbol. AGC, FREQ and PHASE share one timer, which starts with the channel
and runs on from AGC into FREQ and from FREQ into PHASE. Every other change
of state clears it. It is also cleared while OVERRIDE is set, while the
channel is not running or waits for its signal, and in TRACK while
LOCK.FRAME is set. It stops at 65,536 symbols, which is beyond every limit,
so it never wraps.

========= ================================= ======================== ==========
State     Limit                             At the limit             Cause
========= ================================= ======================== ==========
AGC       1,000 symbols from the start      restart request          ACQ_TIMEOUT
FREQ      16,750 symbols from the start     restart request          ACQ_TIMEOUT
PHASE     20,000 symbols from the start     restart request          ACQ_TIMEOUT
FRAME     60 packets from entering FRAME:   restart request          ACQ_TIMEOUT
          24,480 symbols at 16-QAM, 19,584
          at 32-QAM, 16,320 at 64-QAM,
          13,988 at 128-QAM, 12,240 at
          256-QAM
TRACK     LOS_THRESH.FRAME_TIMEOUT symbols  restart request          FRAME_TIMEOUT
          with LOCK.FRAME clear
========= ================================= ======================== ==========

The limit is reached when the whole symbols of the timer are at or above the
limit. No limit applies while the channel waits for its signal.
FRAME_TIMEOUT resets to 12,288 symbols, and a value of 0 asks for a restart
as soon as frame lock is lost in TRACK.

The limits follow the acquisition budget. The front end, from the start to
LOCK.EQ_DD, has 20,000 symbols in the worst case at the target conditions,
and the PHASE limit is that budget. A channel that has not reached EQ_DD by
then has missed its budget and starts again. Within it:

- AGC has 1,000 symbols. The AGC settles within about 150 symbols at every
  rate of ``test-tb-closed``, and a channel without signal is caught by the
  loss-of-signal rule long before the limit.
- FREQ ends 16,750 symbols after the start. The timing lock detector gives
  its first verdict 8,192 on-time samples after the loop closes and a new
  one every 2,048 (interpolator note), so the limit leaves five verdicts,
  the last at about 16,550 symbols from the start with the AGC's 150. The
  carrier frequency loop locks within 5,200 to 7,000 symbols. At roll-off
  0.11 a locked loop misses the good threshold on about one verdict in
  20 (estimate), and a first verdict still holds part of the pull-in.
- PHASE has what FREQ leaves, at least 3,250 symbols. The equalizer posts
  good only in its phase loop's narrow gear after a trial of 511 symbols,
  and the gear waits until the band-edge loop has been open for 511
  symbols of the loop (equalizer note, Narrow gear entry), so EQ_DD rises
  no sooner than about 1,080 symbols after the channel enters PHASE, or
  TRACK when frame lock came first. A trial that fails costs about 1,022
  symbols more.

FRAME covers frame lock. The back-end note gives the packets from clean
decisions to the first packet out of the frame sync over 20,000 Monte Carlo
starts, at most 40. The decisions are not clean when EQ_DD rises, since LMS
only starts then, and in ``test-tb-closed`` frame lock came 1,100 to 8,200
symbols (5 to 40 packets) after EQ_DD at 256-QAM. We allow 60 packets,
which is what remains of the 50,000-symbol lock-time target at 16-QAM after
the front end's 20,000 symbols and the 12 packets of group confirmation and
deinterleaver priming that follow frame lock in TRACK, where LOCK.FRAME
stops the timer (20,000 + 72 x 408 = 49,376). A first acquisition that
ends within every limit therefore meets the target at every order, at
256-QAM with at most 34,688 symbols. A restart at a limit leaves no room
for a second acquisition within the target, which the budget accepts.

Automatic restart
-----------------

A running channel with OVERRIDE clear that does not wait for its signal asks
for a restart when one of these holds, in this order of priority for the
cause:

- Loss of signal (LOS), in every state from AGC on, when either

  - the run of bad AGC posts has reached 16 (the AGC posts bad when its gain
    is at its limit and its output power is below LOS_THRESH.POWER), or
  - LOCK.TS is clear and the latest AGC gain post lies more than
    LOS_MARGIN above the held gain (below).

- ACQ_TIMEOUT. The timer of AGC, FREQ, PHASE or FRAME has reached its limit
  and the channel does not change state in that cycle.
- FRAME_TIMEOUT. The channel is in TRACK and LOCK.FRAME has been clear for
  FRAME_TIMEOUT symbols.
- CARRIER. The channel is in PHASE, FRAME or TRACK and the derotator's
  last 16 carrier posts were all bad (see Carrier lock after the
  hand-over).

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
It is kept, and compared, in Q4.6 (steps of 2^-6 of the base-2 logarithm,
0.094 dB), so the posted gain and LOS_MARGIN lose their six low bits there
and the reset margin acts as 17,664 (25.96 dB). While LOCK.TS is set, the
post of the channel in one frame out of 64 moves the held gain one step
towards the posted gain, and the first post of a lock sets it to the posted
gain. A post moves the held gain only if LOCK.TS is set in the cycle of the
update. The AGC posts once per frame, so the held gain follows the
signal's level at up to 1.5 dB per millisecond.
It does not take every post because LOCK.TS falls only when the frame sync
has missed FSYNC.MISSES sync bytes, three packets at the reset value (612
symbols at 256-QAM, 1,224 at 16-QAM), while the AGC lifts the noise within
a few dozen symbols. A held gain that took every post would follow the
noise up before LOCK.TS falls and hide the loss. At 1.74 MBaud and 16-QAM
the three packets last 0.7 ms, in which the held gain can rise about 1 dB.

The margin rule asks for a restart only once LOCK.TS has fallen. A level
step that keeps the stream leaves the channel running at its new level, and
two 20 dB steps down within about 10 ms (each within the AGC's range) put
the gain 40 dB above a held gain that has caught up with the first step by
less than 15 dB. With the rule armed under LOCK.TS such a channel was
restarted with LOS and then waited for good, since the held gain moves only
under LOCK.TS (``make test-tb-agc-double``). A carrier that goes while
noise stays now asks for its restart when LOCK.TS falls, after FSYNC.MISSES
missed sync bytes, instead of within a few dozen symbols of the loss. One
window remains. If LOCK.TS falls for another cause while such a step has
left the gain more than LOS_MARGIN above the held gain, the channel is
restarted with LOS and waits until software restarts it.

Every automatic restart keeps the held gain, so the margin rule still works
in the wait that follows a loss. A stop or a software start drops it, and
before the first transport-stream lock after that there is no held gain and
only the power rule applies. A difference is taken as gain minus held gain
in 11 bits, so it never wraps, and LOS_MARGIN is unsigned.

Carrier lock after the hand-over
--------------------------------

From PHASE on the band-edge frequency loop is open (derotator note), and it
stays open until the channel restarts, also through a fallback of the
equalizer to constant modulus. Its detector still reads the spectrum, which
an echo tilts by up to several percent of the symbol rate, so it no longer
judges the carrier. In PHASE, FRAME and TRACK with OVERRIDE clear:

- LOCK.CARRIER takes its posts from ``i_eq_carrier``, one with every
  equalizer lock post. The phase loop reaches its narrow gear only once its
  frequency term and its phase have pulled in, and it posts good only after
  the gear has held its figure through a trial of 511 symbols (equalizer
  note, Narrow gear entry), so a good post stands for a carrier locked at
  the slicer.
- A bad post (wide gear) counts only after the channel has seen a good one
  since it entered PHASE. Before that it ends a run as a neutral post does.
  So the pull-in after the hand-over, during which the bit keeps the value
  that the band-edge loop gave it, drops nothing.
- The usual counts apply: 8 good posts to rise and 16 bad ones to fall.
- The derotator's posts only feed the CARRIER restart. Once the channel
  tracks, the derotator posts bad only beyond its tracking limit, about 8%
  of the symbol rate, above the residual of up to 5.7% that the echo
  profiles left (derotator note).

A fallback to constant modulus keeps the phase loop's gear, so it makes no
carrier lock event. Entering PHASE restarts neither the run of the bit nor
its value.

LOCK.CARRIER must meet the derotator note's rates at every order and in
every state: a false lock (a rise that falls again before LOCK.TS) below
10^-9 per acquisition and a false unlock below 10^-9 per verdict interval
of 2,048 symbols. Until PHASE the derotator note's estimate stands behind
them. After the hand-over the bit falls whenever the phase loop returns to
its wide gear for 16 posts after it had reached the narrow one, so the same
rates hold only if the phase loop keeps its narrow gear once it has reached
it. The equalizer note gives no spread of the loop's lock figure from which
an estimate could follow, at 128-QAM or at any other order. The rates are
therefore targets that the lock-detector runs check, not estimates.

The lock-post probe of the testbench (plusarg ``+trace_lock``, passed with
``make test-tb-lockdet ACQ_LOCKDET_ARGS=+trace_lock``) writes every
equalizer lock post with the state, LOCK, the decision error figure, the
phase loop's figure, frequency term and gear, the loop error of the slot's
symbols, the timing loop's integrator and mean proportional step, and the
derotator's loop frequency F. The sequencer does not hold LOCK.CARRIER or
EQ_DD through a loss, since that would hide a phase loop or an equalizer
that has lost lock. False locks are dealt with in the equalizer's phase
loop (equalizer note, Narrow gear entry). The runs below were made on the
build with the narrow gear's trial, before the loop error mean and the
step-up threshold of 12 at 2.67 samples per symbol or fewer were merged,
and were not repeated on this build:

=================================== ============ =================== ================
Run                                 Acquisitions LOCK.CARRIER rises  EQ_DD rises that
                                                 that fell before TS fell before TS
=================================== ============ =================== ================
``test-tb-lockdet``                 32           0                   0
``test-tb-lockdet-011``             32           0                   0
``test-tb-lockdet-128``             30           0                   1
``test-tb-lockdet-032``             36           0                   0
``test-tb-lockdet-mixed``, seeds    64           0                   0
1 to 8
``test-tb-lockdet-mixed-two``,      36           0                   1
seeds 1 to 6
``test-tb-lockdet-mixed-256``,      144          0                   1
seeds 1 to 12
=================================== ============ =================== ================

No timing verdict and no unlock was false. Each of the three EQ_DD events
falls in LMS with the phase loop in its narrow gear and its figure above
600 x 2^10: the decision error figure rises in LMS around the phase
detector's hand-over until EXIT_LMS is passed or frame lock falls, so
their cause lies in the equalizer's start of LMS and not in the phase loop.
Of channels 0 to 2 in the first four runs, 26, 24
and 30 acquisitions of ``-011``, ``-128`` and ``-032`` reached LOCK.TS, all
within 50,000 symbols, with medians of 16,305, 16,787 and 14,077 symbols and
at most 18,622, 18,677 and 20,900.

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
``SEQ_<STATE>_LIMIT`` and, for FRAME, ``seq_frame_limit``. FRAME_TIMEOUT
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
note. An earlier build of the unit was simulated in a scratch testbench
outside the project, which is not kept: directed cases for every latency of
the timing table, the acquisition order, equalizer fallback, LOS, the time
limits, override and stopped channels, and two million random cycles at 8
and at 2 channels against a cycle model. The held gain, the margin rule,
the wait for the signal and the shared front-end timer have not run in a
unit testbench. They are checked by the assertions above and by the
top-level runs below.

The acquisition runs of ``dv/tb/acq.mk`` were run with the FREQ limit of
16,750 symbols, on a build before the narrow gear's trial, the loop error
mean and the AGC's present step-sum thresholds, and were not repeated on
this build. Every channel of ``test-tb-closed`` and its mirror runs
256-QAM at 6.92 MBaud with a clock offset of 4,000 ppm and a carrier
offset of 10% of either sign, so a run is one sample of eight
acquisitions, not a worst case. ``make acq-table`` collects their front
ends:

=============================== ============= ============== ============
Run, seeds                      Acquisitions  Worst front    Restarts
                                              end (symbols)
=============================== ============= ============== ============
``test-tb-closed``, 1 to 8      64            9,905          none
``test-tb-closed-mirror``, 1    64            10,104         none
to 8
``test-tb-pullin``, 1 to 4      32            8,854          none
=============================== ============= ============== ============

The pull-in corner of 64-QAM at 1.74 MBaud, -4,000 ppm and +12% is channel
5 of ``test-tb-pullin``, with front ends of 8,286, 5,824, 8,189 and 4,270
symbols at the four seeds. In ``test-tb-lockdet`` and
``test-tb-lockdet-011`` the 54 acquisitions that reached the transport
stream did so within 19,567 symbols, so within their front-end budget,
without a restart, and ``test-tb-slip``, ``test-tb-skip``,
``test-tb-los``, ``test-tb-los-noise`` and ``test-tb-acq-limit`` had no
restart at a limit beyond the ones they provoke. No run reloaded a timing
integrator. Most front ends lie near 8,400 symbols, the AGC step plus the
four sub-windows of 2,048 on-time samples that the timing lock detector
needs for its first verdict. The 128-QAM channels of
``test-tb-pullin-odd`` and ``-odd-2`` still miss EQ_DD within the PHASE
limit after timing lock (known issues).

The loss-of-signal runs below were made on the build that set the margin
rule and were not repeated since. In ``test-tb-los`` channel 3 loses its
signal for 40,000 input samples
while the other seven run on. The run passes. The sequencer restarted the
channel once, 459 symbols after the loss began (25 while the margin rule
was armed under LOCK.TS), with AUTO_RESTART and LOS set. The channel then
waited in AGC, and all 456 reads of LOCK in the wait gave 0x140 (state AGC
and LOCK.LOS). It made no further restart, and the stream was back 18,593
symbols after the signal returned, without a restart.

``test-tb-los-noise`` repeats the loss with AWGN 30 dB below the signal
(Es/N0 33.6 dB), which stays when the carrier goes. This is the margin
rule's case. With the rule armed only once LOCK.TS has fallen the run
passes: the channel was restarted once, 494 symbols after the loss began
(25 with the rule armed under LOCK.TS), with LOS set, and all 454 reads in
the wait found it in AGC with LOCK.LOS. No further restart followed, and
the stream was back 13,678 symbols after the carrier returned.
``test-tb-agc-double`` passes on the same build: every channel kept
LOCK.TS through both steps at spacings of 2, 6, 9 and 12 ms, where the
rule armed under LOCK.TS had restarted the channels of the three shorter
spacings with LOS for good.

``test-tb-regs`` and ``test-tb-regmap`` pass with the four registers of
the phase loop, offload and margin rule (test plan).
