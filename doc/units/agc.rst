AGC
===

The AGC scales each channel's decimator output toward a programmed mean
power. It measures the power of its own input, the decimator output, and
keeps the gain as a base-2 logarithm. The loop therefore works on the error
between log powers, and a step of 20 dB up or down moves it through the same
path. Two 16 x 16 multipliers are shared by every channel: in cycle 1 of a
beat they square the sample (I and Q) for the power sum, and in cycle 2 they
apply the gain mantissa.

The gain is constant within a slot. Power is summed over windows of at least
16 samples, and the gain is updated after the last beat of a slot in which
the window filled, so the new gain applies from the channel's next slot. A
window of 16 samples is one slot at D = 1, two at D = 2 and four at D = 4.

Every input token leaves at a fixed latency with ``data_valid`` unchanged. A
token without a sample leaves with its data set to zero.

Formats
-------

================ ============ ===============================================
Value            Format       Meaning
================ ============ ===============================================
gain G           signed Q4.20 log2 of the amplitude gain, -8 .. 8 - 2^-20
``o_gain``       signed Q4.12 G[23:8], the gain applied in the slot just ended
setpoint S       unsigned 16  target mean of I^2 + Q^2 at the output is S x 1,024
power sum P      unsigned 36  sum of I^2 + Q^2 of the window's input samples
count C          unsigned 5   samples in the window
================ ============ ===============================================

``o_gain`` in decibels is 6.0206 x ``o_gain`` / 4,096. The applied gain runs
from 2^-8 (-48.2 dB) to 2^(7 + 63/64) (+48.1 dB) in steps of 1/64 octave
(0.094 dB).

Gain application
----------------

With i = G[23:20] (signed, -8 .. 7) and m = G[19:14]:

    M = EXP2_MANT[m] = round(2^14 x 2^(m/64))
    y = sat16( floor((x M + 2^(13-i)) / 2^(14-i)) ), for I and Q alike

x is the 16-bit input rail and the result saturates to -32,768 .. 32,767.
``rtl/agc/gen_agc_tables.py`` generates the tables in
``dh_agc_tables_pkg.sv``.

Gain update
-----------

Every sample adds I^2 + Q^2 of the input to P and one to C. After the last
beat of each slot, if C >= 16:

    L(v) = 1,024 p + LOG2_FRAC[f], where p is the position of the leading one of v and f the next 6 bits below it (L(0) = 0)
    LOG2_FRAC[f] = round(1,024 log2(1 + f/64))
    e = (L(S) + 10,240) - (L(P) - L(C) + floor(G / 2^9))
    G = clamp(G + floor(e x 2^9 / 2^k), -2^23, 2^23 - 1)
    P = 0, C = 0

k is ``live.agc_shift``, except that k = 0 whenever e >= 2,048 or e <= -2,048 (a power
error of 6 dB or more). L values carry 10 fraction bits, and the update moves
the output log power by e / 2^k. ``agc_setpoint`` and ``agc_shift`` are
sampled after the slot's last beat, when the update runs. A setpoint of 0
acts as 1. An all-zero window gives L(P) = 0 and drives the gain up to its
limit.

The error of 6 dB or more takes the whole step at once so that a level step
settles within about two windows. Below it the loop is first order with
gain 2^-k, which averages the power estimate. With a noise-like signal the
log power of one 16-sample window has a standard deviation of about 1 dB, so
k = 0 would move the gain by that much at every update. We recommend
``agc_shift`` of 4 to 6.

Setpoint
--------

The setpoint fixes the mean power at the AGC output: mean(I^2 + Q^2) = S x
1,024. We recommend S = 16,384, an RMS magnitude of 4,096, for every QAM
order. It leaves 18 dB to the 16-bit limit, enough for the peak-to-average
ratio of 256-QAM after the square-root raised-cosine shaping. The
equalizer then scales the signal onto the slicer grid. Where software wants the slicer's mean constellation power (2 (M - 1) / 3
decision units of 512 LSBs squared) at the AGC output already, S = 2 (M - 1)
/ 3 x 256, which gives 2,560 for 16-QAM, 10,752 for 64-QAM and 43,520 for
256-QAM.

Settling
--------

The table gives, for a 20 dB step of a constant-envelope input at D = 1 and
S = 16,384, the number of output samples from the step until every later
output sample stays within 3 dB and within 1 dB of the setpoint. Each figure
is the worst over six positions of the step within the window. They come
from a bit-accurate model of the update above. No make target measures
them.

============== ====== ====== ======= =======
``agc_shift``  Up 3   Up 1   Down 3  Down 1
============== ====== ====== ======= =======
0 (reset)      23     26     29      29
1              23     52     29      29
2              52     116    29      29
3              100    228    29      29
4              180    452    29      29
5              356    900    29      29
6              708    1,796  29      29
8              2,788  7,204  29      29
============== ====== ====== ======= =======

A step up is slower than a step down. The window that contains the step
pulls the gain only part of the way, and the remaining error of less than
6 dB then falls at the loop rate. During that tail the output is at most
6 dB above the setpoint, inside the 18 dB of headroom, so nothing clips. The
samples of the window that contains a step up leave up to 20 dB above the
setpoint and can clip for up to about 30 samples. At D = 2 and D = 4 the
sample counts are the same and the times are two and four times longer.

Timing
------

============================================= =================================
Property                                      Value
============================================= =================================
Latency, ``i_tok_valid`` to ``o_tok_valid``   4 cycles, every token
Gain post                                     ``o_gain_valid`` with the slot's last token at the output
Initial state after a channel start           G = 0, so y = x exactly until the first update
First gain update                             after the slot in which the 16th sample arrives
============================================= =================================

Context
-------

Each channel keeps G, P and C in a 65-bit context, swapped through
``dh_ctx`` as one word and held in flip-flops (520 bits at eight channels).
P and C are written in cycle 3 of a beat, which for the slot's last beat is
the swap cycle and lands in the outgoing context. The gain update reads and
writes the retired set in the three cycles after the swap, so
``DRAIN_CYCLES`` is 3.

Multipliers
-----------

Two signed 16 x 16 multipliers, each used twice per beat (square, then gain).

Limitations
-----------

- The hold of the downstream loops through a 20 dB step has not been run at
  the top level.
- The setpoint guidance assumes that the stages between the AGC and the
  slicer keep the power. The equalizer absorbs any remaining scale.
- The unit has no committed testbench.
