AGC
===

The AGC scales each channel's decimator output toward a programmed mean
power. It measures the power of its own input and keeps the gain as a
base-2 logarithm, so the loop works on the error between log powers and a
step of 20 dB up or down moves it through the same path. Two 16 x 16
multipliers are shared by every channel: in cycle 1 of a beat they square
the sample (I and Q) for the power sum, and in cycle 2 they apply the gain
mantissa.

Beside the gears, a level-step detector watches every output sample and a
16-sample window. It catches a large step at once, takes a coarse jump after
a few samples of the new level, and sets the hold flag (``tok.hold``) on the
channel's tokens until the ramp's first update after that jump. The stages
behind the AGC freeze their loops and lock detectors while the flag is set.

The loop has three gears, chosen from the size of the error:

- Jump. The power of every 64-sample window is checked against the
  setpoint. An error of 6 dB or more is taken in one step, which catches a
  level step within two or three windows.
- Ramp. After a jump (and after a channel start) the next 64-sample window
  takes its whole error. The power is then summed over windows that double
  up to 4,096 samples, each of which moves the gain by half of its error,
  and later 4,096-sample windows move it by a share that falls as 1/2^k.
  The gain therefore follows the mean power of all samples since the jump
  until the share reaches 2^-``agc_shift``.
- Track. From then on every 4,096-sample window moves the gain by
  2^-``agc_shift`` of its error. A window whose error is 1.13 dB or more
  takes its whole error and starts the ramp again.

A level step that reaches an out-of-window sample, or moves a 16-sample
window by 12 dB or more, bypasses the gears. Its jump starts the ramp (see
Level steps).

The log of a short-window power is biased low, by about half its relative
variance, which made the gain of a loop on 16-sample windows settle 1 to
3 % high. Over 4,096 samples that bias is below 0.05 % of amplitude. The
log keeps 8 rounded mantissa bits, and the applied gain has 8 fraction
bits with the table centred on each step, so neither adds a bias.

The gain is constant within a slot and changes only at an update, after
the last beat of a slot. Every input token leaves at a fixed latency with
``data_valid`` unchanged. A token without a sample leaves with its data set
to zero.

Formats
-------

================ ============ ===============================================
Value            Format       Meaning
================ ============ ===============================================
gain G           signed Q4.20 log2 of the amplitude gain, -8 .. 8 - 2^-20
``o_gain``       signed Q4.12 G[23:8], the gain applied in the slot just ended
setpoint S       unsigned 16  target mean of I^2 + Q^2 at the output is S x 1,024
short sum Ps     unsigned 38  sum of I^2 + Q^2 of the short window's input samples
short count Cs   unsigned 7   samples in the short window
long sum Pl      unsigned 44  sum of I^2 + Q^2 of the tracking window so far
long count Cl    unsigned 13  samples in the tracking window so far
updates u        unsigned 16  windows since the last jump, saturates at 65,535
step sum Pf      unsigned 36  sum of I^2 + Q^2 of the step window's input samples
step count Cf    unsigned 5   samples in the step window
step state       2 bits       IDLE (0), DETECT (1) or SETTLE (2)
================ ============ ===============================================

``o_gain`` in decibels is 6.0206 x ``o_gain`` / 4,096. The applied gain runs
from 2^(-8 + 1/512) (-48.2 dB) to 2^(8 - 1/512) (+48.2 dB) in steps of
1/256 octave (0.024 dB).

Gain application
----------------

With i = G[23:20] (signed, -8 .. 7) and m = G[19:12]:

    M = EXP2_MANT[m] = round(2^14 x 2^((m + 1/2) / 256))
    y = sat16( floor((x M + 2^(13-i)) / 2^(14-i)) ), for I and Q alike

x is the 16-bit input rail and the result saturates to -32,768 .. 32,767.
The half step in the table centres the applied gain on G.
``rtl/agc/gen_agc_tables.py`` generates the tables in
``dh_agc_tables_pkg.sv``.

Logarithm
---------

L(v) carries 10 fraction bits. For v > 0, p is the position of the leading
one of v and t the 9 bits below it (filled with zeros from below when p < 9):

    r = floor((t + 1) / 2), 0 .. 256
    L(v) = 1,024 p + LOG2_FRAC[r]
    LOG2_FRAC[r] = round(1,024 log2(1 + r / 256)), so LOG2_FRAC[256] = 1,024

L(0) = 0. The RTL holds 256 table entries and turns r = 256 into a carry
into p, which gives the same value.

Gain update
-----------

Every sample adds I^2 + Q^2 of the input to Ps and one to Cs, and to Pf and
Cf as the level-step rules below say. After the last beat of each slot the
step rules are checked first. If none of them applies, the state is not
DETECT and Cs >= 64, the following gear rules run:

    T  = L(S) + 10,240 - floor(G / 2^9)
    es = T - (L(Ps) - L(Cs))
    Pl' = Pl + Ps, Cl' = Cl + Cs
    el = T - (L(Pl') - L(Cl'))
    W  = 64 x 2^min(u, 6)

The first of these rules that holds is applied:

1. Jump, if es >= 2,048 or es <= -2,048: G = G + es x 2^9, u = 0,
   Pl = 0, Cl = 0.
2. Reacquire, if Cl' >= W, u >= 6 and (el >= 384 or el <= -384):
   G = G + el x 2^9, u = 0, Pl = 0, Cl = 0.
3. Track, if Cl' >= W: G = G + floor(el x 2^9 / 2^k), u = min(u + 1,
   65,535), Pl = 0, Cl = 0.
4. Otherwise Pl = Pl', Cl = Cl' and G is unchanged.

In every case G is then clamped to -2^23 .. 2^23 - 1, and Ps = 0, Cs = 0.
When Cs < 64 the gear rules change nothing. The loop shift of a tracking
update is

    k = 0 for u = 0
    k = min(agc_shift, max(1, floor(log2(max(u - 2, 1))))) for u >= 1

so the ramp runs k = 0, then 1 for u = 1 .. 5, 2 for u = 6 .. 9, 3 for
u = 10 .. 17 and so on, and never exceeds ``agc_shift``. L values carry 10
fraction bits, and an update moves the output log power by the step over
2^9. S and ``los_power`` are sampled with the slot's last beat and
``agc_shift`` at the update. An all-zero input gives L(Ps) = 0 and drives
the gain up to its limit in jumps.

Level steps
-----------

A sample is out of window when either rail of its output y (the value the
AGC sends, after rounding and saturation) has a magnitude of at least

    A = min(2^(7 + n), 32,767), n the least integer with 4^n >= S

which is 4 to 8 times the RMS magnitude sqrt(1,024 S) that the setpoint
asks for, 12 to 18 dB above the mean power. A saturated rail is always out
of window, since A never exceeds 32,767. The built-in setpoints give A =
8,192 at 16-QAM, 16,384 at 32- and 64-QAM and 32,767 at 128- and 256-QAM.
S is the setpoint of the channel's slot, as for the gain update.

Detection is armed when the state is IDLE and u >= 1, so after a channel
start or a gear jump it waits for the first tracking update. Per sample:

- If detection is armed and the sample is out of window, the state becomes
  DETECT, Pf = I^2 + Q^2 of this sample and Cf = 1. The step window now
  holds only samples of the new level.
- Otherwise Pf = Pf + I^2 + Q^2 and Cf = Cf + 1.

After the last beat of each slot, with T as in the gear rules and

    ef = T - (L(Pf) - L(Cf))

the first step rule that holds is applied:

1. Pending jump, if the state is DETECT and Cf >= 8.
2. Step, if the state is IDLE, u >= 1, Cf >= 16 and (ef >= 4,096 or
   ef <= -4,096), 12 dB.
3. Further jump, if the state is SETTLE, Cf >= 16 and (ef >= 2,048 or
   ef <= -2,048), 6 dB.

A step jump sets G = G + ef x 2^9, u = 0, Ps = Cs = Pl = Cl = Pf = Cf = 0 and
the state to SETTLE. If no step rule applies:

- In DETECT nothing changes, and the gear rules wait too.
- Otherwise the gear rules run as above when Cs >= 64. If the state is
  SETTLE and the gear rule taken is not a jump (rule 1), the state becomes
  IDLE. Then, if Cf >= 16, Pf = 0 and Cf = 0.

Whenever G is written and ends at -2^23 or 2^23 - 1, the state becomes
IDLE, so a step that the gain cannot follow is left to the loss-of-signal
rule. A channel start resets the state to IDLE and Pf, Cf to zero.

Hold flag
~~~~~~~~~

Every token of the channel leaves with ``hold`` set while the state is
DETECT or SETTLE, with or without a sample, and so does the token whose
sample moves the state to DETECT. The flag passes on any hold that arrives
with the token. In samples of the channel at the AGC, with the decimator
delivering its regular 16, 8 or 4 samples per slot at D = 1, 2 and 4:

- A step up whose samples reach A sets the flag on its first out-of-window
  sample. The jump follows at the first slot end with at least 8 samples in
  the step window, 8 to 23 samples later at D = 1, 8 to 15 at D = 2 and
  8 to 11 at D = 4.
- A step that reaches no out-of-window sample (a step down, or a step up
  that stays below A) is found by rule 2 at the end of the first 16-sample
  step window that lies wholly after it. For a 20 dB step this window ends
  16 to 31 samples after the step, and the jump is taken at the same slot
  end. The flag is set from the first token of the
  channel's next slot.
- The flag falls at the slot end of the first gear update after the last
  step jump, which comes when the short window holds 64 samples (64 to 79
  with an irregular cadence), provided that update is not a gear jump. The
  first token of the channel's next slot leaves without the flag. A further
  jump (rule 3, or gear rule 1) starts those 64 samples again.

When one step jump suffices, a 20 dB step up at D = 1 is flagged for 72 to
87 samples from its first out-of-window sample, and a 20 dB step down from
16 to 31 samples after the step to 80 to 95 samples after it.

We recommend ``agc_shift`` = 6. The tracking time constant is then 2^6
windows of 4,096 samples. With ``agc_shift`` = 0 every update takes the
whole error, and the gain follows each window.

The thresholds were set against the spread of the window power on 256-QAM
with roll-off 0.15. Over 31,250 windows of 64 samples the standard
deviation was 0.52 dB at 6.92 MBaud (D = 1) and 0.75 dB at 1.74 MBaud
(D = 2), and the largest deviation 3.8 dB. Over 4,096 samples it was
0.07 and 0.09 dB, with the largest 0.29 dB.

Setpoint
--------

S is the ``SETPOINT`` field of the AGC register, or the built-in setpoint of
the channel's order when the field is zero. The built-in values put the mean
constellation power 2 (M - 1) / 3 at 512 LSBs per level, so software need
not program the register:

======== ========= ==================
Order    E|a|^2    Built-in S
======== ========= ==================
16-QAM   10        2,560
32-QAM   20        5,120
64-QAM   42        10,752
128-QAM  82        20,992
256-QAM  170       43,520
======== ========= ==================

The reserved order codes take the 256-QAM value. The setpoint fixes the
mean power at the AGC output: mean(I^2 + Q^2) = S x 1,024. S = 16,384 gives an RMS magnitude of 4,096, which leaves 18 dB to the
16-bit limit for the peak-to-average ratio of 256-QAM after the
square-root raised-cosine shaping. The built-in values are S = 2 (M - 1) / 3 x 256.

Performance
-----------

The figures below come from a NumPy model of the rules above, bit-exact
against the RTL, driven with 256-QAM shaped with roll-off 0.15 at
S = 43,520 and ``agc_shift`` = 6. No make target measures them.

The steady-state gain error is the applied gain over the ideal gain, minus
one, taken over samples 750,000 to 3,000,000 after a cold start.

=================== =========== ========== ==========
Case                Input RMS   Mean       RMS
=================== =========== ========== ==========
6.92 MBaud, D = 1   300         +0.020 %   0.135 %
6.92 MBaud, D = 1   1,500       +0.018 %   0.035 %
6.92 MBaud, D = 1   9,000       -0.003 %   0.096 %
1.74 MBaud, D = 2   300         +0.060 %   0.148 %
1.74 MBaud, D = 2   1,500       +0.005 %   0.066 %
1.74 MBaud, D = 2   9,000       +0.030 %   0.124 %
=================== =========== ========== ==========

The RMS error has a floor set by the gain step. Where the loop sits at the
boundary between two mantissas it toggles between them, which gives
0.135 %.

The settling table gives, for a 20 dB step between input RMS levels of 600
and 6,000, the number of AGC input samples from the step until the output
level stays within 3 dB, 1 dB and 0.1 dB of the setpoint. Each figure is the
worst over twelve step positions. The 0.1 dB figure is set by the ramp's
averaging, not by the step.

=================== ====== ====== ======== ======= ======= =========
Case                Up 3   Up 1   Up 0.1   Down 3  Down 1  Down 0.1
=================== ====== ====== ======== ======= ======= =========
6.92 MBaud, D = 1   80     112    8,208    112     112     20,480
1.74 MBaud, D = 2   96     224    20,448   112     304     20,512
=================== ====== ====== ======== ======= ======= =========

The table was taken before the level-step rules were added and has not
been measured again. With those rules a step up is flagged at its first
out-of-window sample and clips the output until the step jump, 8 to 23
samples later at D = 1.

Allowed transient at the top level. A 20 dB step up or down of the input of
a channel that holds transport-stream lock, with every loop closed by the
sequencer, must not drop frame lock or transport-stream lock, and it may
cost at most 4 uncorrectable packets in the 12,000 symbols after it. The
symbol errors of the transient are reported, not bounded, since the RS
decoder corrects them. ``test-tb-agc-step`` checks both rules.

``test-tb-agc-step`` (four 256-QAM channels at 6.92 MBaud, one seed, one
20 dB step up and one down on each) was run with the level-step rules and
a model that follows them, before the equalizer, the carrier loops and the
timing detector hold on the flag. It still fails. The steps down cost no
uncorrectable packet. The steps up cost 5, 12, 4 and 2 uncorrectable
packets with 179 to 344 symbol errors, against 18, 6, 6 and 9 packets
with 166 to 743 errors before the rules, and LOCK.EQ_DD fell on every
channel that took a step up. The AGC trace was bit-exact on every channel.
These eight steps are not a figure for the bound, which must be judged
once every consumer holds.

The chain study of the test plan (``DH_CHAIN_STUDY=1``), run on a copy of
the C model with this update, gave 44.1 dB MER before the equalizer for
256-QAM at 6.92 MBaud (D = 1), 43.9 dB at 3.2 MBaud (D = 2) and 43.6 dB at
1.9 MBaud (D = 4), for ``agc_shift`` of 4, 6 and 8. The first loop gave
35.4, 34.1 and 35.2 dB at ``agc_shift`` = 6 in the same build. The study
starts the AGC cold and measures from symbol 2,000, so part of the
remaining loss is the ramp.

Built against the same copy of the C model, the top-level runs passed with
the AGC trace exact on every channel. ``test-tb-mer`` gave 38.9 to 43.5 dB
MER, ``test-tb-ser`` a pre-RS SER of 3.3e-4 to 7.5e-4 on 64-QAM and 5.4e-4
to 9.6e-4 on 256-QAM, and ``test-tb-step`` passed.

Lock detector
-------------

Every slot end with Cs >= 64 posts the lock state of the channel whose slot
has just ended, so a channel posts about once every four slots at D = 1.
Other slots post nothing. A post made while the state is DETECT or SETTLE,
or at a slot end that takes a step jump, has neither ``good`` nor ``bad``
set, so a level step is never reported as settled or as a loss of signal.
The post carries the epoch of the slot's last beat and is decided from the
short window:

- ``good`` (settled) when the short error es lies strictly between -1,024
  and 1,024, which is 3 dB of power, half of the jump threshold, and the
  channel is not held.
- ``bad`` (loss of signal) when the gain G that was applied in the window
  is at its upper limit 2^23 - 1 and the output power of the window is
  below ``los_power`` x 1,024 LSBs squared. In the log domain this is
  es > L(S) - L(``los_power``), so no further sum is formed. A
  ``los_power`` of zero acts as one. A held channel never posts ``bad``,
  but a step jump that reaches the gain limit ends the hold.

``los_power`` is the ``POWER`` field of ``LOS_THRESH``, in the setpoint's
unit. Its reset value ``LOS_POWER_RESET`` is 2,048, an output power of 2^21
LSBs squared. At the full gain of 48.2 dB that is an input power of 32 LSBs
squared at the AGC (2 LSBs squared, an RMS magnitude of 1.4 LSBs or
-63 dB relative to 2,047, at the 12-bit input). The rounding noise of a
12-bit input alone is 11 dB below it, so a removed carrier is flagged. The
gain reaches its limit only below -50 dB for 256-QAM and -62 dB for
16-QAM (RMS magnitude against 2,047). A channel at -15 dB, the testbench's
level, runs at +13 dB of gain for 256-QAM, and 20 dB below that level it
needs +33 dB, so it is neither at the limit nor near the loss-of-signal
power.

Timing
------

============================================= =================================
Property                                      Value
============================================= =================================
Latency, ``i_tok_valid`` to ``o_tok_valid``   4 cycles, every token
Gain post                                     ``o_gain_valid`` with the slot's last token at the output
Hold flag                                     on the output token, as the level-step rules say
Initial state after a channel start           G = 0, u = 0 (applied gain 2^(1/512))
First gain update                             after the slot in which the 64th sample arrives
Lock post                                     ``o_lock_valid`` 6 cycles after the slot's last token at the output
============================================= =================================

Context
-------

Each channel keeps G, Ps, Cs, Pl, Cl, u, Pf, Cf and the step state in a
185-bit context, swapped through ``dh_ctx`` as one word. The context RAM is
one ``fakeram7_64x256`` macro, one row per channel, which keeps the 1,480
bits of eight channels out of flip-flops. The sums and the step state are
written in cycle 3 of a beat, which for the slot's last beat is the swap
cycle and lands in the outgoing context. The out-of-window test runs in
the same cycle on the shifted product that the output rounding uses, and
A is formed from the setpoint in cycles 1 and 2. The gain update is an
eight-stage pipeline on the retired set, which it reads in the cycles
after the swap and writes once, in the eighth, when a step jump is taken,
when the gear rules run or when Cf >= 16. ``DRAIN_CYCLES`` is 8.

Multipliers
-----------

Two signed 16 x 16 multipliers, each used twice per beat (square, then
gain). Their operands are registered a cycle ahead.

``make synth`` on the eight-channel build with the level-step rules gave
the AGC 1,459 flip-flops and its two 16 x 16 multipliers, and the block
46,164 flip-flops (limit 48,000) with a worst setup slack of +29.8 ps in
the synthesis estimate.

Changes from the first loop
---------------------------

- The jump test uses 64-sample windows (was 16), with the same 6 dB
  threshold, and a jump takes the short-window error.
- Every other update runs on the tracking window, with the ramp, the
  reacquire rule and the loop shift schedule above (was a first-order loop
  with gain 2^-``agc_shift`` on each 16-sample window).
- The log rounds 9 bits below the leading one to 8 (was 6 bits,
  truncated), with a 257-value LOG2_FRAC.
- The gain mantissa uses G[19:12] and a 256-entry table centred on each
  step (was G[19:14], 64 entries, 2^(m/64)). G = 0 no longer gives y = x
  exactly.
- The context grows from 65 to 142 bits and ``DRAIN_CYCLES`` from 3 to 8.
- The formats of ``o_gain`` and the latency are unchanged.

Changes for level steps
-----------------------

- The out-of-window sample test, the 16-sample step window, the step rules
  and the hold flag are new. The context grows from 142 to 185 bits and
  moves from flip-flops to a macro.
- Held posts of the lock detector carry neither verdict.
- The gear rules and their figures are unchanged, and a run without a
  level step gives the same output as before. The testbench's model must
  follow the step rules for the AGC trace of a run with a step to match.

Limitations
-----------

- The figures above are from the model, not from a make target, and the
  unit has no committed testbench. The level-step rules are checked only
  by the AGC trace of ``test-tb-step`` and ``test-tb-agc-step`` against a
  model that follows them. The lock detector and the built-in
  setpoints are not checked by a committed test, because every top-level
  run programs the setpoint and no run reads the post. Runs outside the
  repository checked them once: ``test-tb-trace`` with SETPOINT written as
  zero matched the model, given the built-in values, bit for bit on every
  order (and failed with a wrong 16-QAM value), and ``test-tb-loss`` showed
  bad posts at full gain while the signal was removed and good posts again
  after it returned.
- A noise floor that stays above the loss-of-signal power after the carrier
  is removed keeps the gain below its limit, so no loss of signal is
  flagged. The frame timeout of the sequencer then restarts the channel.
- A step down is found only by the 16-sample window, so it is flagged 16 to
  31 samples after it, not within 16 samples, whenever it falls inside a
  window. The up to 31 low samples before the flag are not held at the
  AGC. They reach the equalizer's decisions after the matched filter's and
  the equalizer's delays, and the consumers' hold spans must cover them.
  A shorter window was not taken because the power of a few 256-QAM
  symbols that all lie near the centre falls 12 dB below the mean, which
  we expect too often below 16 samples (an estimate, not measured). A
  sliding sum would need the last 16 samples of every channel in the
  context, 512 bits each.
- A step of less than 12 dB that reaches no out-of-window sample is left
  to the gears, as before, and is not flagged.
- The false-detection rate of the out-of-window test and of rule 2 on a
  channel without a step was not measured. The top-level runs without a
  step stayed bit-exact against the model's gear rules, so no detection
  fired in them.
- The step jump after a detection rests on 8 to 23 samples, so it can miss
  the new level by several dB (one channel of ``test-tb-step`` jumped 16.2
  dB on its 20 dB step and took rule 3 for the rest). Rule 3 and the
  ramp's first update take what is left.
- A level change of less than 1.13 dB in tracking is followed only at the
  tracking rate, with a time constant of 2^``agc_shift`` windows of 4,096
  samples (262,144 samples at ``agc_shift`` = 6).
- The setpoint guidance assumes that the stages between the AGC and the
  slicer keep the power. The equalizer absorbs any remaining scale.
