AGC
===

The AGC scales each channel's decimator output toward a programmed mean
power. It measures the power of its own input and keeps the gain as a
base-2 logarithm, so the loop works on the error between log powers and a
step of 20 dB up or down moves it through the same path. Two 16 x 16
multipliers are shared by every channel: in cycle 1 of a beat they square
the sample (I and Q) for the power sum, and in cycle 2 they apply the gain
mantissa.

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

An average of the 64-sample window errors catches a level change of 1.5 dB
or more within a few windows and takes it as a jump. A level change that
the average finds only after it has stood for a long time is taken as a
held move of at most 0.5 dB instead (see Level change). Every jump after the
cold start is held. It sets the hold flag (``tok.hold``) on the channel's
tokens until the ramp's first update after it, because the stages behind
the AGC see it as a level step of the same size. Those stages freeze their
loops and lock detectors while the flag is set.

Beside the gears, a level-step detector watches every output sample. Two
cumulative sums of the output power against the setpoint find a step up of
5 dB or more and a step down of 6 dB or more (a 10 dB step within 13
samples up and 58 down at 2.31 samples per symbol). A sample out of a
wide window and a run of 16 low samples find the largest steps at once.
Such a step bypasses the gears. The detecting sample sets the hold flag,
and at the slot end the AGC jumps to the new level and starts the ramp
(see Level steps).

A write of the setpoint reaches the loop in held moves of about 0.5 dB
(see Applied setpoint).

The log of a short-window power is biased low, by about half its relative
variance. Over the 4,096 samples of the tracking window that bias is below
0.05 % of amplitude. The log keeps 8 rounded mantissa bits, and the applied
gain has 8 fraction bits with the table centred on each step, so neither
adds a bias.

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
step state       2 bits       IDLE (0), DETECT (1), SETTLE (2) or DROP (3)
step-up sum U    unsigned 15  coarse output power above 2 Pb, zero outside IDLE
step-down sum D  unsigned 14  coarse output power below 0.31 Pb, zero outside IDLE
applied Sa       unsigned 16  setpoint the loop works toward, 0 until loaded
level average E  signed 13    average of es, L units, zero outside IDLE
quiet count Q    unsigned 4   gear updates in IDLE since the last hold, to 15
ramp limit R     1 bit        ramp updates limited to 0.25 dB
pooled P         1 bit        the last held jump rested on a whole short window
level age A      unsigned 4   gear updates with E' off zero on one side, to 15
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

    Se = Sa if Sa is not zero, else S
    T  = L(Se) + 10,240 - floor(G / 2^9)
    es = T - (L(Ps) - L(Cs))
    Pl' = Pl + Ps, Cl' = Cl + Cs
    el = T - (L(Pl') - L(Cl'))
    W  = 64 x 2^min(u, 6)
    E' = E + floor((es - E) / 2^a) if the state is IDLE and u >= 1, else 0
    A' = min(A + 1, 15) if the state is IDLE, u >= 1, (E' >= 96 or E' <= -96) and (E' < 0 exactly when E < 0), else 0

Sa is the applied setpoint and E the level average (see Setpoint and Level
change). a is 2 when the channel's NCO step (RATIO) is at least 2^23, which
is at most 4 samples per symbol at the AGC, and 3 otherwise. The first of
these rules that holds is applied:

1. Jump, if es >= 2,048 or es <= -2,048: G = G + es x 2^9, u = 0,
   Pl = 0, Cl = 0, E = 0, P = 1. If u >= 1 or the state is SETTLE, the
   jump is held and R = 1: a jump in SETTLE keeps the state, and one in
   IDLE sets it to SETTLE and Pf = 0, Cf = 0. Otherwise R = 0.
2. Reacquire, if Cl' >= W, u >= 6 and (el >= 384 or el <= -384): a late
   move on el if A' > 12, and otherwise G = G + el x 2^9, u = 0, Pl = 0,
   Cl = 0, Pf = 0, Cf = 0, E = 0, R = 1, P = 1 and the state becomes
   SETTLE.
3. Level change, if the state is IDLE, u >= 1 and (E' >= 512 or
   E' <= -512): a late move on es if A' > 12, and otherwise
   G = G + es x 2^9, u = 0, Pl = 0, Cl = 0, Pf = 0, Cf = 0, E = 0, R = 1,
   P = 1 and the state becomes SETTLE.
4. Track, if Cl' >= W: G = G + D, u = min(u + 1, 65,535), Pl = 0, Cl = 0,
   E = E'.
5. Otherwise Pl = Pl', Cl = Cl', E = E' and G is unchanged, unless a
   setpoint move is due (see Applied setpoint).

A late move on the error e moves G by at most 0.5 dB (87,082 in units of
G) and keeps u, R and P:

    G = G + min(max(e x 2^9, -87,082), 87,082)

It sets E = 0, Pf = 0, Cf = 0 and the state to SETTLE, and it clears Pl and
Cl when Cl' >= W, and otherwise sets Pl = Pl', Cl = Cl'. A is set to A'
by rules 4 and 5 without a setpoint move, and to zero by every other rule
and by a step jump.

The tracking step D is

    D = floor(el x 2^9 / 2^k)
    D = min(max(D, -43,541), 43,541) when R = 1 and u >= 1
    D = min(max(D, -87,082), 87,082) when R = 1, u = 0 and P = 1

so after a held jump every ramp update moves the gain by at most 0.25 dB
(43,541 in units of G), and the first, at u = 0, by at most 0.5 dB when the
jump rested on a whole short window or more. P marks such a jump: gear
rules 1 to 3 set it and a step jump clears it, so the first update after a
step jump, which rests on 8 to 31 samples, still takes its whole error.
Without the bound the first update adds the spread of a second 64-sample
window to that of the first, and one window 1.8 dB off the mean doubled a
1.5 dB level change on the top-level runs. R is the ramp limit flag. It is set by every held
jump and cleared only by a gear jump that is not held and by a channel
start, so the cold-start ramp is not limited. The limit keeps the ramp
from moving the slicer's level by more than the equalizer's tracking
follows once its hold has ended. A gear jump that is not held ends it so
that a start from a wrong gain is not slowed. The loop shift is

    k = 0 for u = 0
    k = min(agc_shift, max(1, floor(log2(max(u - 2, 1))))) for u >= 1

so the ramp runs k = 0, then 1 for u = 1 .. 5, 2 for u = 6 .. 9, 3 for
u = 10 .. 17 and so on, and never exceeds ``agc_shift``.

In every case G is then clamped to -2^23 .. 2^23 - 1, Ps = 0, Cs = 0 and
Sa takes the value that Se had, or the moved value. The quiet count Q
becomes min(Q + 1, 15) when the state was IDLE at this slot end and is IDLE
after it, and 0 otherwise. When Cs < 64 the gear rules change nothing.

L values carry 10 fraction bits, and an update moves the output log power
by the step over 2^9. S, ``los_power`` and RATIO are read from the
registers in the cycle before the slot's last token leaves the AGC, and
``agc_shift`` at the update. An all-zero input gives
L(Ps) = 0 and drives the gain up to its limit in jumps.

We recommend ``agc_shift`` = 6. The tracking time constant is then 2^6
windows of 4,096 samples. With ``agc_shift`` = 0 every update takes the
whole error, and the gain follows each window.

The jump threshold of 6 dB and the reacquire threshold of 1.13 dB lie above
the largest deviation of the 64- and 4,096-sample window power of a steady
256-QAM signal (see Performance).

Level change
~~~~~~~~~~~~

E averages the error of the 64-sample windows with a weight of 2^-a, so a
level change of 1.5 dB or more that no step rule and no gear jump takes is
caught after a few windows and taken as a held jump on the last window's
error. A change of 3 dB is caught at the third window after the change at
a = 2 (192 to 255 samples) and at the sixth at a = 3. The threshold is set
against the spread of E on a steady signal: the 64-sample window power of
256-QAM with roll-off 0.15 spreads 0.53 dB at 2.33 and 0.74 dB at 4.6
samples per symbol, and E spreads 0.38 times that at a = 2 and 0.26 times
at a = 3, so 1.5 dB is 7.5 and 7.8 standard deviations. The weight falls to
2^-3 above 4 samples per symbol because a = 2 fired there on a steady
signal (see Performance).

The average is zero outside IDLE and before the first tracking update, so
the cold-start ramp and every span of the hold flag are left to the other
rules.

A step of about 1.5 dB leaves E near its threshold, so the level change
can fire thousands of samples after the step. By then the equalizer's
level detector has restored the step at its slicer on its own, within a
few tens of symbols, and its restore period of 511 symbols has closed
(equalizer note, Level detector). A whole jump would then be added to the
restore still held in the slicer gain, and the equalizer's restore in the
hold misreads the inner levels beyond about 1.9 dB. The level age A
therefore counts the gear updates for which E' has stood 0.28 dB or more
(96) from zero on one side. When A' exceeds 12, so E' has been off zero
for 13 windows or more (832 samples, 360 symbols at 6.92 MBaud and
D = 1), a level change or reacquire is late and is taken as a held move
of at most 0.5 dB that keeps u, and the rest is left to the tracking
updates, which the equalizer's leak and taps follow. A fresh step finds
E' at most a few windows from zero, or moves E' across zero, which
restarts A, so it is taken whole. A change of 2 dB is caught by about the
fifth window at a = 2.

The side condition keeps the rest of an earlier step on the other side from
ageing a fresh one: on the top-level runs E went from -1.0 to +1.6 dB at
a 3 dB step down without coming within 0.28 dB of zero.

Level steps
-----------

Four tests on each output sample y (the value the AGC sends, after rounding
and saturation) find a level step: the two step sums, the out-of-window
test and the low run. A sample is out of window when either
rail has a magnitude of at least

    A = min(2^(7 + n), 32,767), n the least integer with 4^n >= S

which is 4 to 8 times the RMS magnitude R = sqrt(1,024 S) that the setpoint
asks for, 12 to 18 dB above the mean power. A saturated rail is always out
of window, since A never exceeds 32,767. A sample is low when both rails
have a magnitude below

    B = floor(LOW_ROOT[8 (p mod 2) + f] x 2^floor(p/2) / 4)
    LOW_ROOT[j] = round(32 sqrt((1 + (j mod 8 + 1/2) / 8) x 2^floor(j/8)))

with p the position of the leading one of S and f = floor(8 S / 2^p) - 8
the three bits below it. B is 8 sqrt(S) to within 3 %, so a low sample has
both rails below a quarter of R. ``gen_agc_tables.py`` generates LOW_ROOT
too. The built-in setpoints give:

======== ======== =======
Order    A        B
======== ======== =======
16-QAM   8,192    416
32-QAM   16,384   592
64-QAM   16,384   832
128-QAM  32,767   1,184
256-QAM  32,767   1,664
======== ======== =======

The step sums work on a coarse output power. With n as for A::

    c(y) = min(floor((|y| + 2^(n-1)) / 2^n), 127), c(y) = min(|y|, 127) for n = 0
    P = c(I)^2 + c(Q)^2
    Pb = floor(1,024 S / 4^n)

so R maps to 16 to 32 coarse units and Pb, the setpoint's power in the
same units, lies between 257 and 1,024. The sums are

    U' = U + P - 2 Pb
    D' = D + floor(5 Pb / 16) - P

A sum that reaches its threshold (U' >= Hu x Pb or D' >= Hd x Pb) detects a
step, and otherwise U = max(U', 0) and D = max(D', 0). U thus rises while
the power stays above 3 dB over the setpoint and D while it stays more
than 5 dB below it. The thresholds follow the samples per symbol, since
the power of neighbouring samples is correlated, and are read from the two
top bits of the channel's RATIO at each beat:

================================ ==================== ==== ====
Band                             RATIO[23:22]          Hu   Hd
================================ ==================== ==== ====
2.67 samples per symbol or fewer 3                    12   10
2.67 to 4                        2                    24   12
above 4                          0 or 1               28   16
================================ ==================== ==== ====

Hd and the Hu of the upper two bands are set against the tails of the
sums on a steady signal (see False detections), so that a steady channel
sees a false detection about once in 10^12 samples, one in 17 hours at
16 Msps. Hu of the lowest band is 12 instead, so that a noise burst of the
signal's own power (a rise of 3 dB) is flagged early, after a median of
46 samples at 2.31 samples per symbol, and its false rate on a steady
signal is higher (see False detections). A step
of 5 or 6 dB is found later than with lower thresholds, and a step down of
6 dB above 4 samples per symbol is often left to the gear rules (see
Level-step figures).

In these formulas S stands for the effective setpoint Se of the gain
update, taken from the channel's context at each beat: the applied setpoint
Sa, or the slot's S while Sa is zero. The squares of c are 7 x 7 bits.

Detection is armed when the state is IDLE and u >= 1, so after a channel
start or a gear jump it waits for the first tracking update. The low run
and D are counted only while detection is armed and G is below its upper
limit 2^23 - 1, where no step down could be followed. In IDLE the step
window holds the current run of low samples, and U and D run on, across
slot ends. Per sample, in IDLE:

- If detection is armed and the sample is out of window, U reaches its
  threshold, or D is counted and reaches its threshold, the state becomes
  DETECT, Pf = I^2 + Q^2 of this sample, Cf = 1 and U = D = 0. When D
  detects on a low sample, the low run carries on instead (Pf = Pf + I^2 +
  Q^2, Cf = Cf + 1), so a deep step down, whose samples are all low, is
  taken on the run's power at the first slot end with Cf >= 8.
- Otherwise U and D take their new values (zero where they are not
  counted). Then, if the run is counted and the sample is low, Pf = Pf +
  I^2 + Q^2 and Cf = Cf + 1, and when Cf reaches 16 the state becomes DROP.
  Otherwise Pf = 0 and Cf = 0.

In every other state U = D = 0 after each sample.

In DROP a sample that is not low cancels the detection: Pf = 0, Cf = 0 and
the state returns to IDLE. A quiet stretch of the signal ends so, while
every sample of a 20 dB step down stays low. In DETECT, SETTLE and for a
low sample in DROP, every sample adds I^2 + Q^2 to Pf and one to Cf. I and
Q are the input rails, as for Ps.

After the last beat of each slot, with T as in the gear rules and

    ef = T - (L(Pf) - L(Cf))

the first step rule that holds is applied:

1. Pending jump, if the state is DETECT and Cf >= 8, or the state is DROP.
2. Further jump, if the state is SETTLE, Cf >= 16 and (ef >= 2,048 or
   ef <= -2,048), 6 dB.

A step jump sets G = G + ef x 2^9, u = 0, Ps = Cs = Pl = Cl = Pf = Cf = 0,
E = 0, Q = 0, R = 1, Sa = Se and the state to SETTLE. If no step rule applies:

- In DETECT nothing changes, and the gear rules wait too.
- Otherwise the gear rules run as above when Cs >= 64. If the state is
  SETTLE and the gear rule taken is not a jump (rule 1), the state becomes
  IDLE. A held gear jump, a reacquire, a level change and a setpoint move
  set the state to SETTLE. A reacquire in SETTLE is possible only after a
  setpoint move, the one held entry that keeps u.
- Then, if the state was SETTLE at this slot end and Cf >= 16 or the state
  is now IDLE, Pf = 0 and Cf = 0. In IDLE the slot end leaves Pf and Cf as
  they are.

Whenever G is written and ends at -2^23 or 2^23 - 1, the state becomes
IDLE, so a step that the gain cannot follow is left to the loss-of-signal
rule. A channel start resets the state to IDLE and Pf, Cf to zero.

The step sums are one-sided cumulative sums, which detect a change of the
mean power with the shortest delay for a given false rate. A step up of
6 dB raises U by about 2 Pb a sample and one of 10 dB by about 8 Pb, so
they are found within a few samples, long before the first out-of-window
sample of such a step (which a 6 dB step up of 256-QAM, peaking at 4.5 R,
never reaches). A step down of 10 dB raises D by about 0.2 Pb a sample.
A step up of 3 dB leaves U without drift, so it is found late (see
Level-step figures), and a smaller step up or a step down of 5 dB or less
drives neither sum. Such steps are left to the gear rules: a held gear
jump when a 64-sample window lies 6 dB or more off, and the level change
below that.

A steady signal's peaks and dips reach the sums too, rarely (see False
detections). Such a detection is taken as a step jump on the error of its
8 to 23 samples, under the flag, and the ramp's first update takes back
what it left, still under the flag. The detection is not cancelled when
its window lies near the target, because a small real step (1.5 to 3 dB)
then loses its AGC correction while the flag still makes the equalizer
revert its own restore, which on the equalizer's model (``make eq-step``)
cost more packets than the jump.

The run suits a step down of 20 dB because shaped QAM has bounded peaks.
In the counting runs under Performance no rail exceeded 2.27 R (256-QAM),
2.19 R (64-QAM) or 1.96 R (16-QAM), so 20 dB below the setpoint every rail
stays under 0.23 R and every sample of the new level is low. A step down
of less than about 19 dB on 256-QAM (18 dB on 16-QAM) can leave samples
above B, each of which restarts the run or cancels a detection.

A detection whose run ends before the slot end is cancelled and costs only
the flag on those few tokens. A run of L samples reaches the slot end with
a chance of (L - 15) / n at n samples per slot. Such a jump is taken on the
run's own power, at least 9 dB below the setpoint since a low sample
carries at most 2 B^2 = R^2 / 8, so it lifts the gain by 9 dB or more, and
the further jump takes it back 16 samples later.

Hold flag
~~~~~~~~~

Every token of the channel leaves with ``hold`` set when the state it
meets is DETECT, DROP or SETTLE, with or without a sample, and so does the
token whose sample moves the state from IDLE to DETECT or DROP. The flag
passes on any hold that arrives with the token. In samples of the channel
at the AGC, counting the first sample of the new level as 1, with the
decimator delivering its regular 16, 8 or 4 samples per slot at D = 1, 2
and 4:

- A step found by U, D or an out-of-window sample sets the flag on the
  detecting sample (see Level-step figures for the delay). The jump
  follows at the first slot end with at least 8 samples in the step
  window, 8 to 23 samples later at D = 1, 8 to 15 at D = 2 and 8 to 11 at
  D = 4.
- A 20 dB step down sets the flag on the 16th sample of the new level at the
  latest, earlier when the last samples before the step were low too. The
  jump is taken at the slot end that follows, with 16 to 31 samples in the
  step window at D = 1, 16 to 23 at D = 2 and 16 to 19 at D = 4.
- A cancelled detection flags the tokens from the one that moved the state
  to DROP to the one whose sample cancelled it, both included.
- The flag falls at the slot end of the first gear update after the last
  step jump, which comes when the short window holds 64 samples (64 to 79
  with an irregular cadence), provided that update is not a gear jump. The
  first token of the channel's next slot leaves without the flag. A further
  jump (rule 2, or gear rule 1) starts those 64 samples again.
- A held gear jump, a reacquire, a level change and a setpoint move are
  taken at a slot end like a step jump. The flag is set from the first
  token of the channel's next slot, the first to carry the new gain, and
  falls as after a step jump. No token before the jump is flagged.

In SETTLE after these jumps the step window is checked against the 6 dB
threshold of step rule 2 every 16 samples, as after a step jump. Their own
error is normally below 6 dB, since gear rule 1 takes a larger one, so a
further jump there is taken on a level step that arrives within the span
(which detection, disarmed until the next tracking update, would otherwise
miss) or on a 16-sample window of a steady signal that lies 6 dB off its
mean. The rate of the latter has not been measured.

The samples of a step down before its 16th are not flagged, since the run
that finds the step is known only at its end. They are at most 15, and the
consumers' hold spans must cover them.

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
mean power at the AGC output: mean(I^2 + Q^2) = S x 1,024. S = 16,384
gives an RMS magnitude of 4,096, which leaves 18 dB to the 16-bit limit for
the peak-to-average ratio of 256-QAM after the square-root raised-cosine
shaping. The built-in values are S = 2 (M - 1) / 3 x 256.

Applied setpoint
~~~~~~~~~~~~~~~~

The loop works toward the applied setpoint Sa kept in the channel's
context, which follows S in held moves, so a live write of SETPOINT never
reaches the equalizer as one large level step. A channel start clears Sa,
and while Sa is zero S itself is used (Se = S), so the start loads the
register directly: the first slot end that runs the gear rules or takes a
step jump sets Sa = S.

Gear rule 5 makes a move when the state is IDLE, the quiet count Q is 15,
Sa is not zero and Sa differs from S:

    M   = max(floor(Sa / 8), 1)
    Sa' = min(S, Sa + M) if S > Sa, else max(S, Sa - M)
    G   = G + (L(Sa') - L(Sa)) x 2^9

and then Sa = Sa', Pf = 0, Cf = 0 and the state becomes SETTLE. u, the
windows and E stay as rule 5 leaves them. The move changes L(Se) and
G / 2^9 by the same amount, so T and the errors of the running windows do
not change, and the loop goes on as if the move had not been made. A move
is at most +0.51 dB or -0.58 dB of output power (one eighth of Sa), within
what the equalizer's restore follows in one hold. The flag falls at the
next gear update, and the next move waits for 15 further updates that end
in IDLE (at least 960 samples), so the equalizer's hold of 136 samples
after the flag, its restore and most of its tracking end before the next
move arrives. A write of 3 dB is applied in 6 moves, one of +20 dB in 40
and one of -20 dB in 35, at one move every 17 gear updates or more (at
least 1,088 samples at D = 1, so about 45,000 samples, 20,000 symbols at
6.92 MBaud, for 20 dB). A detection, a jump or a reacquire takes
precedence and the move waits for the next quiet rule-5 update.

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
  es > L(Se) - L(``los_power``), so no further sum is formed. A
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

Each channel keeps G, Ps, Cs, Pl, Cl, u, Pf, Cf, the step state, Sa, E, Q,
R, U, D, A and P in a 253-bit context, swapped through ``dh_ctx`` as one word.
The context RAM is one ``fakeram7_64x256`` macro, one row per channel,
which keeps the 2,024 bits of eight channels out of flip-flops. The sums
and the step state are written in cycle 3 of a beat, which for the slot's
last beat is the swap cycle and lands in the outgoing context. The
out-of-window and low tests run in the same cycle on the shifted product
that the output rounding uses, and so do the coarse power and the step
sums on the rounded output. A, B, Pb and the sums' drifts and thresholds
are formed from Se and RATIO in cycles 1 and 2. The gain
update is an eight-stage pipeline on the retired set, which it reads in
the cycles after the swap and writes once, in the eighth, when a step jump
is taken, when the gear rules run or when the state is SETTLE and
Cf >= 16. ``DRAIN_CYCLES`` is 8.

A restart that falls inside the channel's slot at this stage follows the
rule under Restart within a slot in the equalizer note: the rest of the
slot's samples carry the old epoch and are dropped at the stage's epoch
gate, and the next swap into the channel delivers the reset context.

Multipliers
-----------

Two signed 16 x 16 multipliers, each used twice per beat (square, then
gain). Their operands are registered a cycle ahead. The out-of-window and
low tests are comparisons on the shifted product and add no multiplier.
The coarse power of the step sums takes two 7 x 7 squares.

Performance
-----------

The figures below hold for the rules above, except where a figure says
which rules it was measured on. Some come from models outside the
repository, and each says whether a make target measures it.

Steady state
~~~~~~~~~~~~

The steady-state gain error is the applied gain over the ideal gain, minus
one, taken over samples 750,000 to 3,000,000 after a cold start. It comes
from a NumPy model of the gear rules, bit-exact against the RTL's gear
rules, driven with 256-QAM shaped with roll-off 0.15 at S = 43,520 and
``agc_shift`` = 6. The model leaves out the level-step, level-change and
setpoint rules, which take no action on a steady signal without a write
unless a detection is false (see False detections). No make target
measures it.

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
0.135 %. No figure is given for the time to settle within 0.1 dB after a
jump, since it has not been measured.

The model's chain study (``DH_CHAIN_STUDY=1 make test-tb-model``) runs the
bit-exact decimator, AGC, derotator and matched-filter models with the
reference interpolator on noiseless 256-QAM over 120,000 input samples,
starts the AGC cold and measures the MER at the matched filter's on-time
outputs from symbol 2,000, before any equalizer. It gives 44.1 dB at
6.92 MBaud (D = 1), 43.9 dB at 3.2 MBaud (D = 2) and 43.6 dB at 1.9 MBaud
(D = 4), the same for ``agc_shift`` of 4, 6 and 8. Part of the loss that
remains is the cold-start ramp.

Level-step figures
~~~~~~~~~~~~~~~~~~

``make agc-step-study`` runs the four sample tests of the rules above on
shaped QAM (roll-off 0.15) at the built-in setpoint, with the gain settled
at the old level and the sums starting from zero, and steps the level at a
random sample (400 steps a row). It takes the integer rails and the coarse
power as the RTL does. The table gives the sample of the new level that
detects the step (1 is the first), as median, 95th percentile and largest,
for 256-QAM, and "found" counts the steps detected within 256 samples at
2.31 samples per symbol.

======= ===== ================ ================
Step    Found Delay, 2.31 sps  Delay, 4.6 sps
======= ===== ================ ================
+20 dB  400   1, 2, 3          1, 3, 7
+10 dB  400   2, 6, 10         4, 12, 23
+6 dB   400   6, 16, 29        14, 35, 87
+5 dB   400   10, 28, 50       22, 56, 95
+3 dB   393   46, 149, 243     92, 222, 244
-6 dB   378   150, 221, 239    199, 240, 254
-10 dB  400   47, 53, 58       75, 86, 92
-20 dB  400   16, 16, 16       16, 16, 16
======= ===== ================ ================

At 4.6 samples per symbol 196 of 400 steps of -6 dB and 318 of +3 dB
were found, and every step of the other rows. The steps the sums miss
within 256 samples are left to the gear rules, which take a -6 dB step as
a held jump or a level change within a few 64-sample windows. This is
reasoned from their thresholds and was not run in the study. Steps of
-1.5 and -3 dB were found in at most 1 of 400, and +1.5 dB steps in 9 of
400 at 2.31 samples per symbol (median 85 samples) and none at 4.6. Other
orders and samples per symbol were not run in this study at these
thresholds. The delay of the flag's fall and the
gain error left by the first jump were not measured.

The first correction of a step rests on 8 to 31 samples, so it leaves an
amplitude error at the slicer when the equalizer's hold ends, which the
ramp would remove only over hundreds of symbols. The equalizer restores
the amplitude at its slicer in the last 24 symbols of its hold and hands
the correction back to its taps and to this loop, and its own level
detector holds and restores the slicer on level errors that the AGC does
not flag (equalizer note, Level steps and Level detector).

False detections
~~~~~~~~~~~~~~~~

The gear thresholds were set against the spread of the window power on
256-QAM with roll-off 0.15. Over 31,250 windows of 64 samples the standard
deviation was 0.52 dB at 6.92 MBaud (D = 1) and 0.75 dB at 1.74 MBaud
(D = 2), and the largest deviation 3.8 dB. Over 4,096 samples it was
0.07 and 0.09 dB, with the largest 0.29 dB. No make target measures it.

On NumPy signals of shaped 256-QAM outside the repository, the magnitude
of E reached 1.5 dB in none of 109,368 windows at 2.33 samples per symbol
with a = 2. At 4.6 samples per symbol it did in 5 of 431,220 windows with
a = 2, and in none of 215,610 with a = 3, the weight the rule uses there.
No make target measures it.

We counted runs of 16 low samples on NumPy signals of shaped QAM at the
setpoint's level, outside the repository, with B / R = 0.25 or the exact
ratio of the built-in setpoint. No make target measures it.

==================== ============= ========== ==========================
Signal               Samples       Runs       Rate per sample
==================== ============= ========== ==========================
16-QAM, 4.6 sps      4.4 x 10^7    0          below 7 x 10^-8 (95 %)
64-QAM, 2.31 sps     2.4 x 10^7    0          below 1.3 x 10^-7 (95 %)
64-QAM, 4.6 sps      6.4 x 10^7    15         2.3 x 10^-7
256-QAM, 2.0 sps     1.0 x 10^7    0          below 3 x 10^-7 (95 %)
256-QAM, 2.31 sps    6.0 x 10^7    0          below 5 x 10^-8 (95 %)
256-QAM, 4.6 sps     1.24 x 10^8   4          3.2 x 10^-8
==================== ============= ========== ==========================

The rate grows with the samples per symbol, since 16 samples then span
fewer symbols. At 1.74 MBaud and D = 2 (8 Msps at the AGC) the 64-QAM rate
is about 1.8 detections per second per channel. The seven runs that were
checked for a step jump (16 to 18 samples long, at D = 2) took none. In
the Python model a 16-sample dip of 20 dB at D = 1 was cancelled at 15 of
16 positions, with two samples flagged. At the one where the run's 16th
sample ended a slot the gain jumped 19.5 dB, came back 16 samples later,
and the flag stayed up for 81 samples.

A floating-point copy of the gear and run rules, without the step sums,
run outside the repository, took no level change, held gear jump or step
jump in 8 runs of 200,000 symbols of noiseless 256-QAM at two samples per
symbol. No make target measures it.

``make agc-step-study`` counts the detections of all four sample tests on
steady shaped QAM at the setpoint, each followed by its jump at the slot
end (D = 1) or, for a run, by its cancel, and restarts the tests after it.
A zero count means a rate below 3 / samples (95 %).

======= =============================== ========== =============== =====
Order   Samples per symbol              Samples    Detections      Jumps
======= =============================== ========== =============== =====
16-QAM  2.0, 2.31, 2.67, 3.46, 4.0, 4.6 1.6 x 10^7 0 in each       0
64-QAM  2.0, 2.31, 2.67, 3.46, 4.0      1.6 x 10^7 0 in each       0
64-QAM  4.6                             1.6 x 10^7 1 (run)         0
256-QAM 2.0, 2.31, 2.67, 3.46, 4.0, 4.6 1.6 x 10^7 0 in each       0
32-QAM  2.31, 4.0                       8 x 10^6   0 in each       0
32-QAM  4.6                             8 x 10^6   1 (run)         0
128-QAM 2.31, 4.0, 4.6                  8 x 10^6   0 in each       0
======= =============================== ========== =============== =====

The step sums did not cross in any of the 3.4 x 10^8 samples, and the
two runs were cancelled without a jump. The signals have no noise, echo
or other channel. The cases at 2.0, 2.31 and 2.67 samples per symbol and
32- and 128-QAM at 2.31 were run on this build (seed 1). The other cases
were measured with the present Hd and the present Hu of the upper bands,
which are all that decides them.

A count of 3 x 10^8 samples cannot show a rate near 10^-12, so the
thresholds rest on the tails of the sums.
``make agc-step-study AGC_STEP_STUDY_ARGS='--study tails'`` counts, on the
same steady signals, the excursions of U and D away from zero that reach
each of a range of levels. With 4 x 10^7 samples a case (seed 11 for
256-QAM, 12 for 64-QAM):

======= ===== ======== ============================ ===========================
Order   sps   Hu, Hd   U excursions reaching 10,    D excursions reaching 3,
                       12, 14, 16 base powers       4, 5, 6, 7, 8
======= ===== ======== ============================ ===========================
64-QAM  2.31  12, 10   0, 0, 0, 0                   11, 0, 0, 0, 0, 0
64-QAM  4.0   24, 12   308, 36, 2, 0                1,347, 135, 15, 2, 0, 0
64-QAM  4.6   28, 16   1,007, 125, 11, 0            2,836, 374, 50, 4, 1, 1
256-QAM 2.31  12, 10   0, 0, 0, 0                   15, 2, 0, 0, 0, 0
256-QAM 2.67  24, 12   3, 0, 0, 0                   61, 1, 0, 0, 0, 0
256-QAM 3.46  24, 12   105, 4, 0, 0                 483, 27, 4, 2, 0, 0
256-QAM 4.0   24, 12   526, 58, 5, 0                1,282, 124, 13, 1, 0, 0
256-QAM 4.6   28, 16   1,574, 267, 42, 4            2,816, 351, 37, 8, 2, 1
======= ===== ======== ============================ ===========================

The study places 2.67 samples per symbol in the middle band, since its
RATIO[23:22] is 2. The counts do not depend on the thresholds. The rows at
2.31 and 2.67 were run again on this build with the same seeds and gave
the same counts, and U there reached 8 base powers 9 times (256-QAM) and
twice (64-QAM) at 2.31 and never 9.

No excursion came near a threshold. Over the levels counted the count falls
by about 3 times a base power of U above 4 samples per symbol and 5 times
or more below, and by 4 to 10 times a base power of D above 2.67 samples
per symbol and 7 to 30 times below. Carried on at those factors from the
highest level counted, Hd and the Hu of the upper bands give between about
10^-13 and 10^-11 false detections a sample, the highest for D above 4
samples per symbol, where the tail thins slowest. Hu = 12 in the lowest
band gives, from the 9 excursions that reached 8 base powers in
4 x 10^7 samples of 256-QAM at 2.31 samples per symbol, between about
3 x 10^-11 (a factor of 9 a base power) and 4 x 10^-10 (a factor of 5),
one false detection in about 3 to 30 minutes at 16 Msps. This is an
extrapolation: the last counts are 1 to 9 excursions, and the rate at the
thresholds was not measured.

Allowed transient at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A step of up to 20 dB up or down of the input of a channel that holds
transport-stream lock, with every loop closed by the sequencer, and a live
SETPOINT write on such a channel, must not drop any LOCK bit, lose a packet
or restart the channel, and may cost at most 4 uncorrectable packets in the
12,000 symbols after it. The symbol errors of the transient are reported,
not bounded, since the RS decoder corrects them. The following runs check
the rule:

- ``test-tb-agc-step`` at 20 dB on 16- and 256-QAM, and
  ``test-tb-agc-step-odd`` at 20 dB on 32- and 128-QAM with one write,
- ``test-tb-agc-step-256-1``, ``-1p5``, ``-3``, ``-6``, ``-10`` and ``-15``
  at 1 to 15 dB on 256-QAM, ``test-tb-agc-step-256-ladder`` at 1 to
  20 dB, ``test-tb-agc-step-256-sizes`` at 1 to 10 dB with 4,000-symbol
  windows, and ``test-tb-agc-step-orders`` at 3 to 10 dB on 16-, 32-, 64-
  and 128-QAM,
- ``test-tb-agc-setpoint`` and ``-setpoint-slow`` for writes on 256-QAM,
  and ``test-tb-agc-setpoint-32``, ``-64`` and ``-128`` for writes at 32-,
  64- and 128-QAM beside 256-QAM.

Their results are in the test plan.

1024-QAM
--------

At 1024-QAM a 20 dB step may cost at most 76 wrong symbols (equalizer note,
1024-QAM, Level steps). The figures of this section were measured on the
rules above without the step sums, which the study program now carries,
and were not measured again. With those rules the AGC's share
of the wrong symbols, the symbols decided before its first correction and
the span up to the end of the flag, is 34 on average and up to 48 (``make eq-1024-step``), and the
64-sample window of the second correction is most of the flag. We studied
the step rules on the floating-point copy of them in the equalizer's study
program, at two samples per symbol and D = 1 without the interpolator, with
``make eq-1024-step-agc`` (16 seeds, 4 steps a run, 32 to 60 steps a case).
The rules that we propose for the order are:

- Pooled second correction. Pf and Cf keep summing from the detection
  through SETTLE and are not cleared every 16 samples, so step rule 2 reads
  the whole window. In SETTLE the gear rules run once Cs >= 32 (instead of
  64), and the update that ends the flag sets G = G + ef x 2^9, with ef
  from the step window (40 to 78 samples at D = 1).
- Limited ramp. After a step jump a ramp update moves G by at most 0.25 dB
  (43,541 in units of G, 2^-20 octave), until the next gear jump or
  reacquire.

The RTL already carries a ramp limit for every order, as R under Gain
update. It differs from the studied one at a reacquire and a held gear
jump, which set it in the RTL and clear it in the study.

Together with the equalizer's bounded restore the two rules gave no step
over the budget in the 196 steps of the seeds on which they were chosen,
and 3 of 416 steps over on 32 further seeds, all at 37 dB and set by the
equalizer's restore. Against the rules above, the flag falls 44 samples
after the step on average instead of 76, and the span falls from 20.4 to
11.6 wrong symbols on average (34 to 18 at most), while the error left by
the second correction rises from 0.29 to 0.42 dB (median). The limit keeps
the ramp's moves after the equalizer's hold within 0.25 dB. Unlimited, they
reached 0.49 dB after the hold.

We leave the first correction as it is. Taking the step jump at the sample
that completes its rule, or waiting for 16 samples of a step up, only moves
wrong symbols between detection and the span, and the jump at the sample
would need a gain write inside the beat, outside the gain-update pipeline.

The pooled correction would need Cf widened from 5 to 7 bits and Pf from
36 to 38 bits, the SETTLE condition on Cs and the choice of ef as the
update's error in SETTLE. The context would grow from 253 to 257 bits,
one more than a row of its macro holds, so a field would have to be
narrowed or the row widened. The lower orders were not studied with
these rules, so they would be enabled for order 5 alone until the
top-level step runs are repeated.

Limitations
-----------

- The unit has no testbench of its own, and some figures under Performance
  come from models outside the repository. The gain path, the level-step
  rules and the setpoint moves are checked by the AGC trace of the
  top-level runs, bit-exact against the model (``dv/model/dh_front.c``),
  among them the runs with level steps and setpoint writes. The sequencer
  runs leave SETPOINT at zero, so where they trace the AGC
  (``test-tb-agc-step`` at 16- and 256-QAM, ``test-tb-agc-step-odd`` at 32-
  and 128-QAM) the trace checks the built-in setpoints too. The lock posts
  are not compared with a model, and the top-level runs see them only
  through the sequencer's LOCK.AGC and loss-of-signal rules.
- A noise floor that stays above the loss-of-signal power after the carrier
  is removed keeps the gain below its limit, so no loss of signal is
  flagged. The frame timeout of the sequencer then restarts the channel.
- The samples of a step before its detecting one are not held at the AGC:
  up to 15 of a 20 dB step down, up to 57 of a 10 dB step down and up to
  37 of a 6 dB step up at 2.31 samples per symbol in the study, and more at
  4.6 (see Level-step figures). They reach the equalizer's decisions after
  the matched filter's and the equalizer's delays, and the consumers' hold
  spans must cover them.
- The gain changes only at a slot end, so the correction of a step starts
  8 to 23 samples after its detecting sample at D = 1 (8 to 15 at D = 2, 8
  to 11 at D = 4), and after a run of 16 low samples at the slot end that
  follows it.
- A run of 16 low samples on a steady signal is taken for a step down
  about 2.3 x 10^-7 times per sample on 64-QAM at 4.6 samples per symbol
  (see False detections). Most such detections are cancelled at once, but
  a run that lasts to the slot end takes a wrong step jump of 9 dB or more,
  for which we estimate about one in five of the detections at D = 2, more
  at D = 4 (4 samples per slot) and fewer at D = 1. 32- and 128-QAM were
  not counted.
- The low run is the only test that the study saw detect on a steady
  signal at these thresholds: runs of 16 low samples came 5 times in
  4 x 10^7 samples of 64-QAM at 4.6 samples per symbol and once at 4.0,
  and never at 3.46 or fewer or on 16-QAM. Each flags a few tokens, and
  the equalizer holds and restores its slicer after any flag as after a
  step. No run of 20 came in the same samples. A longer run above 4
  samples per symbol would need a step count of 6 bits and was not built.
- A cancelled detection does not reset the quiet count Q, so a setpoint
  move can follow the few flagged tokens of a cancelled run at the next
  gear update. Its effect has not been run.
- The false detection rate of the step sums, near 10^-12 a sample above
  2.67 samples per symbol and 3 x 10^-11 to 4 x 10^-10 at or below it,
  where Hu is 12, is extrapolated from the tails of the sums on noiseless
  signals, not measured (see False detections). Noise, echoes or an
  adjacent channel change the power's distribution and were not counted. On one top-level
  run (``test-tb-drift`` at seed 1) a dip of 16 samples below -8 dB at 2.31 samples per symbol carried D to 4.1
  base powers within 8 x 10^5 samples of four channels, which the study
  puts at about one in 2 x 10^7 samples, so the top-level signal's tail
  may be heavier than the study's. A false detection flags 72 to about
  100 samples and jumps by the error of its own window.
- The thresholds delay the sums' detection of a 5 or 6 dB step (median 10
  and 6 samples at 2.31 samples per symbol, 22 and 14 at 4.6) and of a
  10 dB step down (47 and 75), and leave half of the -6 dB steps above 4
  samples per symbol to the gear rules, which flag them only from their
  jump (see Level-step figures).
- A step up of 3 dB is found by U in 393 of 400 steps of the study at
  2.31 samples per symbol, late (median 46 samples), and then taken as a
  step jump on the 8 to 23 samples of the step window, whose error spreads
  more than that of a 64-sample window. The rest are left to the gear
  rules. On the equalizer's model (``eq_step steps 64``, 128 steps) 3 dB
  steps up cost 8 uncorrectable packets in all, none more than 4, and no
  EQ_DD fall.
- A step down of 5 dB or less and a step up of less than 3 dB drive
  neither step sum, so they are left to the gear rules, which flag them
  only from their held jump or level change, 64 to 255 samples after the
  step, and the level change jumps on the error of one 64-sample window,
  which spreads by about 0.5 dB and is the window that carried E over its
  threshold, so it errs more often outward (one window 3.3 dB off was seen
  on a 1.5 dB step). The equalizer's level detector acts on those samples
  first, and its restore cannot follow a step down beyond about 1.9 dB. On
  the top-level runs made with the late moves, before the step-sum
  thresholds were raised and not repeated since, this is the cause of the
  windows that still break the rule (test plan, Level steps): over seeds 1
  to 10, 2 of 160 steps of 3 dB and 2 of 280 ladder steps, all of them
  3 dB steps down with 5 to 11 uncorrectable packets and no lock fall.
  Steps of 2 dB down fare worse: ``test-tb-agc-step-256-2-4`` (seed 4)
  drops the locks at its seventh step down and loses 38 packets, while
  seeds 1 to 3 pass.
- The step jump rests on 8 to 23 samples, so it can miss the new level by
  several dB. Rule 2 and the ramp's first update take what is left, within
  the hold. The miss was not measured for the present rules.
- How long the gain takes after the flag to stay within 1 dB of the new
  level has not been measured. The ramp limit lets each ramp update after
  a held jump move it by at most 0.25 dB.
- A level change of less than 1.5 dB does not reach the level-change
  threshold, and the AGC flags nothing of it before a jump. From 1.13 dB
  the reacquire takes it at the end of a 4,096-sample tracking window, and
  below that it is followed at the tracking rate, unflagged, with a time
  constant of 2^``agc_shift`` windows of 4,096 samples (262,144 samples at
  ``agc_shift`` = 6). Such a change is left to the equalizer's level
  detector (equalizer note, Level detector).
- A late move takes 0.5 dB of a step of about 1.5 dB, and the rest, about
  1 dB, is left to the tracking updates with the same time constant, held
  meanwhile by the equalizer's slicer gain and taps. E then stands off
  zero, so a later step to the other side reaches the level-change
  threshold one or two windows later than from zero. On the top-level
  ladder (seed 8) a 3 dB step down after such a remainder of -0.6 dB fired
  at the fourth full window and cost 9 uncorrectable packets. A fresh step to the
  same side as a remainder of 0.28 dB or more that has stood for 13
  windows is itself taken as a late move. This was reasoned, not run.
- A level change of 1.13 to 1.5 dB within the first six ramp updates after
  a held jump is followed by at most 0.25 dB an update until u reaches 6
  and the reacquire can take it. This was reasoned, not run.
- The level-change false rate rests on window counts of 109,368 to 431,220
  windows and on the normal spread of E. No false level change was seen
  on a steady signal at 2.33 samples per symbol or at 4.6 with a = 3.
- A setpoint write moves the level at the slicer by the whole write. The
  AGC only flags each move, and the new scale is left to the equalizer's
  restore, leak and taps (equalizer note, Amplitude after a step).
- The setpoint guidance assumes that the stages between the AGC and the
  slicer keep the power. The equalizer absorbs any remaining scale.
