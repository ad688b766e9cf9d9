Demapper
========

The demapper turns each slicer decision into the m bits of its symbol, for
m = 4, 5, 6, 7, 8 at 16-, 32-, 64-, 128- and 256-QAM and m = 10 at 1024-QAM.
The two most significant bits are decoded differentially from the change of
quadrant. The remaining m - 2 bits come from a per-channel table indexed by
the decision after it is rotated back into the first quadrant. The table is
loaded over APB (MAP_WIN and MAP in the register map), so the block claims
no bit-exact standard mapping above 16-QAM.

1024-QAM is built here up to the symbol, but a start with its order code is
still refused and the decisions carry 5-bit rails (levels -15 to 15), so no
decision reaches the outer 1024-QAM points yet. The demapper takes its rail
width from ``dec_t``, so when the equalizer widens the rails of ``dec_t`` to
6 bits the demapper needs no change. The rotation, the table index and the
assertions all follow that width. ``make test-demap`` reads the demapper
unchanged with a copy of the package whose rails are 6 bits, loads random
tables over the map port and checks 15,000 decisions of 1024-QAM on one
channel and 3,000 of each lower order on the other against the rules
below, with every one of the 256 entries read at 1024-QAM.

Decoding rule
-------------

A decision carries the odd levels (re, im), each from -15 to 15 up to
256-QAM and from -31 to 31 at 1024-QAM. The slicer has already clamped the
missing corners of 32- and 128-QAM, so every decision is a valid point of
the channel's order.

The quadrant index q is taken from the signs:

== ============= ===========
q  Quadrant      Signs
== ============= ===========
0  first         re > 0, im > 0
1  second        re < 0, im > 0
2  third         re < 0, im < 0
3  fourth        re > 0, im < 0
== ============= ===========

The points of quadrant q are the first-quadrant points rotated by q * 90
degrees, where a rotation by +90 degrees maps (x, y) to (-y, x). The
decision is therefore rotated back by -q * 90 degrees to the first-quadrant
point (X, Y):

== ===========
q  (X, Y)
== ===========
0  (re, im)
1  (im, -re)
2  (-re, -im)
3  (-im, re)
== ===========

With X = 2a + 1 and Y = 2b + 1 (a and b from 0 to 15) the table entry is

    i = 64 * (2 * (b >> 3) + (a >> 3)) + 8 * (b & 7) + (a & 7)

and its m - 2 low bits, right aligned, are the low bits of the symbol.
Higher entry bits are ignored. The points of the lower orders have a and b
below 8, so they use entries 0 to 63 at i = 8 * b + a, and the index does
not depend on the order. 1024-QAM uses all 256 entries.

The two MSBs follow the differential coding of the reference document
("Konzeption und Implementierung einer digitalen Symboltaktsynchronisation
für DVB-C", Section 3.1, Table 3.1), in which the MSB pair names the
rotation from the first quadrant:

===== ========== =================
MSBs  Rotation r Quadrant
===== ========== =================
00    0          first, 0 degrees
10    1          second, 90 degrees
11    2          third, 180 degrees
01    3          fourth, 270 degrees
===== ========== =================

The transmitter sends q_k = (q_(k-1) + r_k) mod 4, where r_k is the rotation
that the symbol's own two MSBs name in that table. The receiver recovers
r_k = (q_k - q_(k-1)) mod 4 and outputs its MSB pair. This is the usual
DVB-C differential coding, and a 90-degree carrier slip corrupts the MSBs of
one symbol only.

The previous quadrant q_(k-1) is kept per channel. It starts at 0 (first
quadrant) after block reset and at each restart of the channel, so the first
symbol after a start is decoded against the first quadrant. A decision that
carries a different epoch from the channel's previous decision is also
decoded against 0, which keeps decisions left over from before a restart
from disturbing the new run. A restart pulse in the cycle in which a decision
of the channel reaches ``i_dec_valid`` clears the previous quadrant first, so
that decision is decoded against 0. A pulse one cycle later comes too late
for it, and the decision is decoded against the old previous quadrant.

Tables the tests load
---------------------

These tables are the team's own. Only the 16-QAM table follows the
reference document (Section 3.1, Bild 3.3). gray(x) is x XOR (x >> 1).

======== ======================================================
Order    Low bits of the first-quadrant point (a, b)
======== ======================================================
16-QAM   {b, a}, so (3, 1) has low bits 01 and (1, 3) has 10
64-QAM   {gray(b), gray(a)}, 2 bits each
256-QAM  {gray(b), gray(a)}, 3 bits each
32-QAM   gray(n), 3 bits
128-QAM  gray(n), 5 bits
======== ======================================================

For 32- and 128-QAM, n numbers the valid first-quadrant points in raster
order, b ascending and then a ascending, and unused entries hold 0. The
valid points are a, b <= 2 without (2, 2) for 32-QAM, and a, b <= 5 without
the four points with a >= 4 and b >= 4 for 128-QAM. For 32-QAM this gives
n = 0 to 7 at (a, b) = (0, 0), (1, 0), (2, 0), (0, 1), (1, 1), (2, 1),
(0, 2), (1, 2).

1024-QAM test table
~~~~~~~~~~~~~~~~~~~

1024-QAM (order code 5) is the next order and the demapper does not carry
it yet. A symbol carries 10 bits and a rail has the 32 levels -31 to 31.
The two MSBs stay differential as above, and the 256 first-quadrant points
(a and b from 0 to 15) map to the 8 low bits. We define the test table as

    low bits of (a, b) = {gray(b), gray(a)}, 4 bits each

so the entry of (a, b) = (5, 2) is {0011, 0111} = 0x37. It is a bijection
onto 0 to 255, and two points that are neighbours along either axis within
the quadrant differ in exactly one bit. Points on either side of an axis
differ in the MSBs as well, as at the lower orders. This is a table of our
own, and the block claims no standard 1024-QAM mapping.

Software writes the entry of (a, b) at the table index i given above,
through the map window of ``registers.rst``. The model
keeps its own copy of the table indexed 16 * b + a. ``make test-demap``
loads random tables, because no top-level run can start the order yet.

Stopping a channel
------------------

A stop gives the demapper no restart pulse, and the active mode keeps its
order until the next start. A decision still in flight when software stops
the channel is therefore decoded like the decisions before it: nbits from
the order that is still active, the MSBs against the previous quadrant of
the same epoch, and the low bits from the table entry as the RAM holds it
in the cycle in which the decision arrives. Software may rewrite the table
once the channel is stopped, so such a decision can meet the new table
(``registers.rst`` leaves the value free for a read next to a write). Its
symbol carries the old epoch.

Output
------

Each decision gives one sym_t to the frame sync with the decision's channel
and epoch, nbits = m from the channel's active order, and bits (10 wide)
holding the symbol right aligned with bit nbits - 1 first on the wire. Bits
above nbits - 1 are zero.

============== =========================================================
Property       Value
============== =========================================================
Latency        2 cycles from i_dec_valid to o_sym_valid
Throughput     one decision every other cycle at most (asserted). The
               shared datapath gives one every 3 cycles at most.
Multipliers    none
============== =========================================================

Table RAM
---------

All channels' maps share one RAM of NUM_CHANNELS x 256 entries of 8 bits
(16 kbit at eight channels) behind dh_ram_sp, word {channel, i}. The wrapper
builds it from fakeram_512x8 tiles, two channels to a tile, so four tiles at
eight channels and one at two. Each decision reads it once, in the cycle the
decision arrives. An APB access over the map port is performed in a cycle
with no decision, so it waits at most one cycle for the RAM. The ack comes
the cycle after the RAM access, with the read data, which makes two or
three APB wait states in all. A write while the channel runs is refused in
the register file and never reaches the demapper. Both APB views of the map
reach the same port, with the entry index of the window.

The demapper keeps no context in dh_ctx. Its per-channel state is the
previous quadrant (2 bits) and the epoch of the previous decision, in flip
flops.
