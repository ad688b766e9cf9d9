Derotator
=========

The derotator removes the carrier offset from each channel's T/2 samples
before the matched filter. A carrier NCO per channel keeps a 24-bit phase
and steps it once per sample. The phase indexes quarter-wave sine and cosine
tables of 256 entries each, and four 16 x 16 multipliers rotate the sample by
the negative of that phase. The same stage holds the carrier phase-error
mailbox and the carrier loop filter, a PI filter whose output steps the phase
and the frequency integrator at the start of each of the channel's slots.

Every input token leaves at a fixed latency with ``data_valid`` and
``strobe`` unchanged. A token without a sample leaves with its data set to
zero.

NCO
---

Each channel has a phase ``theta`` (unsigned Q0.24 cycles) and a loop
frequency ``F`` (signed Q0.32 cycles per T/2 sample). Both are zero after a
channel start. At the slot's first beat the stage samples, for the slot:

- ``live.carrier_freq`` as W0 (signed Q0.24 cycles per T/2 sample),
- ``loopctl.carrier_enable`` and ``loopctl.carrier_track``,
- the channel's mailbox sum E and count, which it clears.

Within a slot the order of events is fixed:

1. At the first beat, whether or not it carries a sample, the loop step runs
   if ``carrier_enable`` is set and the count is not zero (see below).
2. Each token with ``data_valid`` (on time or not) is rotated by the current
   ``theta``.
3. After that sample, ``theta = (theta + W) mod 2^24`` with W = W0 +
   floor(F / 2^8) when ``carrier_enable`` is set and W = W0 when it is clear.

With ``carrier_enable`` clear the NCO therefore runs open loop at the
programmed word, F is held, and the mailbox is still read and cleared at
every slot, so errors posted while the loop is open are discarded. Without
loop steps, the n-th sample of a channel (n = 0, 1, ... counted from its
start) is rotated by theta_n = (sum of W0 over the samples before it) mod
2^24, so the first sample after a start is rotated by zero. Note that the
table amplitude is 32,767, so the rotation has a gain of 0.99997.

Rotation
--------

    index = floor((theta + 2^13) / 2^14) mod 1,024, quadrant q = index[9:8], j = index[7:0]
    s = SIN_QUARTER[j] = round(32,767 sin(2 pi j / 1,024))
    c = COS_QUARTER[j] = round(32,767 cos(2 pi j / 1,024))
    (cos, sin) = (c, s), (-s, c), (-c, -s), (s, -c) for q = 0, 1, 2, 3
    y_re = sat16( floor((x_re cos + x_im sin + 2^14) / 2^15) )
    y_im = sat16( floor((x_im cos - x_re sin + 2^14) / 2^15) )

This is y = x exp(-j 2 pi theta) with the phase rounded to 1/1,024 cycle.
``rtl/derot/gen_derot_table.py`` generates ``dh_derot_table_pkg.sv``.

Accuracy against an exact rotation, from a model of the formulas above over
200,000 random phases and samples of up to 12,000 per rail:

- the rotation error is 55.0 dB under the signal (RMS),
- the largest phase error is pi / 1,024 (0.18 degree), an error vector 50.3 dB
  under the sample,
- the largest NCO spur, at a word of 0.0123 cycle per sample, is -60.2 dBc.

Both error figures leave more than 12 dB to the 38 dB MER target for
256-QAM. No make target measures them.

Phase-error mailbox
-------------------

The slicer posts on ``i_perr_valid``, ``i_perr_chan`` and ``i_perr`` (signed
16 bits) at any time. Per channel the mailbox adds each error to a 20-bit
sum, saturating at -524,288 and 524,287, and counts the errors in a 5-bit
count, saturating at 31. The read and clear happen in the cycle in which the
slot's first token is on ``i_tok``. An error posted for the same channel in
that cycle is kept and starts the new sum, so no error is lost or counted
twice. A pulse of ``i_restart`` for the channel empties
its mailbox, and an error posted for it in that cycle is dropped.

The mailbox itself carries no epoch. At the top level the slicer's post
reaches ``i_perr_valid`` only when its epoch (``o_perr_epoch`` of the
equalizer) equals the channel's current epoch and the channel's restart is
not asserted in that cycle. Errors of symbols from before a restart, which
the slicer can post up to 21 cycles after it, are therefore dropped, and
the restarted channel starts with theta = 0 and F = 0.

Loop filter
-----------

With the gain set selected by ``carrier_track`` (1: tracking, 0:
acquisition), the loop step at the first beat is

    theta = (theta + floor(E x KP_MANTISSA x 256 / 2^KP_SHIFT)) mod 2^24
    F = clamp(F + floor(E x KI_MANTISSA x 256 / 2^KI_SHIFT), -2^31, 2^31 - 1)

The gains are constants in ``dh_derot_pkg.sv`` for now, in the field layout
of the CARRIER_GAIN registers:

============ =========== ======== =========== ========
Set          KP_MANTISSA KP_SHIFT KI_MANTISSA KI_SHIFT
============ =========== ======== =========== ========
Acquisition  7           8        13          8
Tracking     7           10       13          12
============ =========== ======== =========== ========

They are sized for the slicer's error on 256-QAM. Its error is Im(y d*) /
8 with y on a grid of 512 LSBs per decision unit, which is about 10,900
theta (in radians) for the mean 256-QAM power. With about 7 symbols per slot
at 6.92 MBaud the acquisition set corrects about 0.2 of a phase error per
slot, and its integral gain aims at a damping near 0.7. A linear model of
the loop without its delay, fed with that error scale, tracks a residual
offset of 0.001 cycle per sample to within 1.2 x 10^-6 cycle after 100 slots
with the acquisition set.

A frequency detector for acquisition over +-12% of the symbol rate is later
work. Its error will be added to F at the same loop step, when
``carrier_track`` is clear. Until it exists, the acquisition set acts on the
phase error like the tracking set.

Timing
------

============================================== ==================================
Property                                       Value
============================================== ==================================
Latency, ``i_tok_valid`` to ``o_tok_valid``    6 cycles, every token
NCO state after a channel start                theta = 0, F = 0
Mailbox read and clear                         the cycle of the slot's first token at ``i_tok``
============================================== ==================================

Context
-------

``theta`` and ``F`` form a 56-bit context, swapped through ``dh_ctx`` as one
word and held in flip-flops (448 bits at eight channels). The loop step
writes the working set in cycle 2 of the first beat and the phase advance in
cycle 3 of every beat with a sample, so nothing is written after the swap
and ``DRAIN_CYCLES`` is 0. The mailbox (25 bits per channel) is not context.

Multipliers
-----------

Four signed 16 x 16 multipliers for the rotation. The loop filter scales the
20-bit error sum by 4-bit mantissas, which do not count.

Limitations
-----------

- The loop gain follows the slicer's error scale, which grows with the mean
  constellation power. The constants suit 256-QAM, and 16-QAM sees a loop
  gain 17 times lower. Per-order gains belong in the CARRIER_GAIN
  registers.
- The closed carrier loop has not been run at the top level. Only the
  open-loop NCO and the loop arithmetic are checked against a model.
- There is no frequency detector, so the loop pulls in only offsets that the
  phase loop can track. The programmed ``carrier_freq`` must be close.
- The unit has no committed testbench.
