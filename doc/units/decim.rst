Decimator
=========

The decimator takes each channel's 12-bit input samples at 16 Msps and
passes them on unchanged (D = 1), through one halfband stage (D = 2) or
through two cascaded halfband stages (D = 4). The stages are folded and
polyphase. Four 16 x 16 multipliers are shared by every channel and every
stage, each computing one product per cycle, so a beat offers 12 products.
A folded tap pair of one stage costs two products (I and Q). The first stage
needs 6 pairs per output and the second 8, and a fixed schedule spreads them
over the samples of each decimation period, so no beat needs more than 12.

Spectral inversion (``mode.invert``) conjugates the input. D and the
inversion are read from ``i_mode`` of the token's channel. They are staged
modes, so they only change at a channel start.

Every input token leaves at a fixed latency. A token that carries an output
sample has ``data_valid`` set. Every other token, including one whose input
sample was absorbed by the decimation, leaves with ``data_valid`` clear and
its data set to zero. All other token fields pass unchanged.

Arithmetic
----------

Let x[n] be the channel's n-th input sample since its start (n = 0, 1, ...),
after conjugation when ``invert`` is set, and x[n] = 0 for n < 0. The input
is the low 12 bits of each rail of the token's data. All sums below are
exact integers, and round(v, s) means floor((v + 2^(s-1)) / 2^s), which is
rounding half up.

- D = 1: y[n] = 4 x[n], on the token that carries x[n].
- D = 2: y[j] = u[j], on the token that carries x[2j+1].
- D = 4: y[g] = round(sum over i = 0..30 of h2[i] u[2g-i], 16), on the token
  that carries x[4g+3].

The first stage output is

    u[j] = round(sum over i = 0..22 of h1[i] x[2j+1-i], 14), with u[j] = 0 for j < 0.

The tap vectors are h1[11] = h2[15] = 32,768 (one half), h1[11 +- (2k-1)] =
a_k for k = 1..6, h2[15 +- (2k-1)] = b_k for k = 1..8, and zero elsewhere.
Note that y[g] for D = 4 ends at u[2g]. The first-stage output u[2g+1] from
the same token x[4g+3] enters only the next output, which keeps the second
stage clear of a same-beat dependency.

Because every step before the rounding is linear and exact, negating the Q
sum ahead of the rounding (which the RTL does) gives bit for bit the result of
conjugating the input.

Output scaling
--------------

One input LSB is 4 output LSBs in every mode (2 fraction bits), and the DC
gain is exactly 1 (2 sum of a_k = 2 sum of b_k = 32,768). A full-scale input
tone of amplitude 2,047 leaves at 8,188, 12 dB under the 16-bit limit. The
largest output that any input can produce is 4 x 2,048 x 1.4537 = 11,910 for
D = 2 and 11,910 x 1.5588 = 18,566 for D = 4, so no saturation is needed.
First-stage outputs are stored with 15 bits, which holds 11,910.

Coefficients
------------

``rtl/decim/design_halfbands.py`` designs both stages (equiripple prototype
of length 2K, halfband by construction), quantizes them to 16 fraction bits
and adjusts a_1 and b_1 for a DC gain of exactly 1. It prints the values
below, which are typed into ``dh_decim_pkg.sv``.

=== ======= =======
k   a_k     b_k
=== ======= =======
1   20,556  20,733
2   -6,004  -6,450
3   2,747   3,376
4   -1,270  -1,951
5   515     1,127
6   -160    -617
7           304
8           -138
=== ======= =======

The passband edge of each stage is the band edge at roll-off 0.4 plus a
carrier offset of 12% of the symbol rate (0.82 Rs) at the highest symbol rate
of its D band: 3.48 MBaud for D = 2 and 1.951 MBaud (4 Msps at the
interpolator's minimum of 2.05 samples per symbol) for D = 4. The rejection
band starts where content would fold onto that passband. The figures, as the
script prints them from the quantized coefficients:

======= ====== ============= ================== ================ =========
Stage   Taps   Passband edge Peak deviation     Rejection from   Rejection
======= ====== ============= ================== ================ =========
HB1     23     2.850 MHz     0.00174 (0.015 dB) 5.150 MHz        55.2 dB
HB2     31     1.600 MHz     0.00269 (0.023 dB) 2.400 MHz        51.4 dB
======= ====== ============= ================== ================ =========

A peak passband deviation of 0.0027 is an error 51 dB under the signal, and
the rejection keeps folded content 51 dB or more under a carrier of equal
level, both well clear of the 38 dB MER target. At roll-off 0.15 the edges
are lower and the figures are better. In D = 4 mode the first stage only has
to reject 6.4 to 8 MHz and passes 1.6 MHz, well inside its own band edges.

Timing
------

============================================== ===========================
Property                                       Value
============================================== ===========================
Latency, ``i_tok_valid`` to ``o_tok_valid``    5 cycles, every token
First output after a channel start (D = 1/2/4) on the token of x[0] / x[1] / x[3]
Group delay, D = 2                             11 input samples (5.5 output samples)
Group delay, D = 4                             43 input samples (10.75 output samples)
============================================== ===========================

The group delay counts from the input sample at the centre of the response to
the input sample whose token carries the output. Samples that a channel
receives before its start count as zero, so the first outputs show the
filter's start-up transient.

Context
-------

Each channel keeps its delay lines, partial sums and decimation phase in a
1,248-bit context, swapped through ``dh_ctx`` with 64-bit words (20 words per
channel) in one ``fakeram_256x64``. The partial sums carry the products that
the schedule computes ahead of the output, so an output may straddle two
slots of its channel. A fresh channel starts from an all-zero context.

A restart that falls inside the channel's slot at this stage follows the
rule under Restart within a slot in the equalizer note: the rest of the
slot's samples carry the old epoch and are dropped at the stage's epoch
gate, and the next swap into the channel delivers the reset context.

================ ======== ==================================================
Field            Bits     Content
================ ======== ==================================================
``phase``        2        input samples since the start, modulo D
``p1``           11 x 24  odd-indexed first-stage inputs (12-bit I and Q)
``c1``           6 x 24   even-indexed first-stage inputs, for the centre tap
``p2``           16 x 30  even-indexed first-stage outputs (15-bit I and Q)
``c2``           8 x 30   odd-indexed first-stage outputs, for the centre tap
``part1_re/im``  2 x 28   first-stage partial sum
``part2_re/im``  2 x 31   second-stage partial sum
================ ======== ==================================================

Every read of the working set falls in cycles 1 to 3 after the token, before
the next swap can change it. The input sample and the phase are written in
cycle 3, a first-stage output is pushed into the second stage in cycle 4 and
the partial sums are written in cycle 5. After the slot's last beat the
writes of cycles 4 and 5 go to the retired set, so ``DRAIN_CYCLES`` is 2.

Multipliers
-----------

Four signed 16 x 16 multipliers (pre-added sample pair times coefficient).
The centre taps are shifts.

Limitations
-----------

- The context is 1,248 bits per channel against the plan's guide of about
  900. Stages of 19 and 27 taps would save 162 bits but reject only about
  46 dB.
- The unit has no committed testbench. It is covered at the top level by the
  short stage traces against the reference model.
