RS decoder
==========

``dh_rs`` is the one RS(204,188) decoder that all channels share. It never
holds packet data. The packet store streams each received packet through it
once, and the decoder answers with the corrections as byte positions and XOR
masks, which the store writes back in place, followed by one result per
packet. The decoder has no channel parameter, and the descriptor
(``pkt_desc_t``) that enters with a packet comes back unchanged with its
corrections and its result.

The decoder is a pipeline of four stages, each holding one packet:

- syndromes, accumulated as the bytes arrive
- the key equation, solved by inversionless Berlekamp-Massey, followed by the
  error evaluator
- the Chien search over the 204 received positions with the Forney error
  values
- the correction output, which drains the fixes of a finished packet and then
  reports it

Every stage takes at most 204 cycles per packet, so the decoder sustains one
packet every 204 cycles. At full rate the block needs one packet every 1,409
cycles.

Code
----

The code is the DVB-C RS(204,188) code with t = 8, shortened from
RS(255,239).

- Field GF(256) with the polynomial x^8 + x^4 + x^3 + x^2 + 1 (0x11D) and
  alpha = 0x02.
- Generator g(x) = (x + alpha^0)(x + alpha^1) ... (x + alpha^15), so the first
  consecutive root is alpha^0.
- The first byte received (byte 0, the sync byte) is the coefficient of
  x^203, and bytes 188 to 203 are the parity.

reedsolo's ``RSCodec(16, nsize=255, fcr=0, prim=0x11d, generator=2,
c_exp=8)`` follows this convention. The vector generator checks that its
parity equals the remainder of m(x) x^16 divided by g(x) before it writes any
vector.

Ports
-----

=================  =====  ====  ==================================================
Port               Dir    Bits  Meaning
=================  =====  ====  ==================================================
``i_in_valid``     in     1     a received byte is offered
``o_in_ready``     out    1     the byte is taken when valid and ready are high
``i_in_data``      in     8     the byte
``i_in_sop``       in     1     marks byte 0 of a packet
``i_in_desc``      in     12    descriptor, read with byte 0
``o_fix_valid``    out    1     a correction is offered
``i_fix_ready``    in     1     the correction is taken when valid and ready are high
``o_fix_desc``     out    12    descriptor of the packet being corrected
``o_fix_pos``      out    8     byte index 0 to 203 in the order received
``o_fix_mask``     out    8     XOR this into the stored byte, never zero
``o_done_valid``   out    1     one-cycle pulse, one per packet
``o_done_desc``    out    12    descriptor of the packet
``o_done_fail``    out    1     the packet is uncorrectable and was left unchanged
``o_done_bytes``   out    4     bytes corrected, 0 to 8
``o_done_bits``    out    7     bits corrected, 0 to 64
=================  =====  ====  ==================================================

Interface timing
----------------

Input
~~~~~

A packet is exactly 204 bytes in transmission order. ``i_in_sop`` must be high
on byte 0 and low on bytes 1 to 203. The decoder frames packets by counting
the bytes it takes, so a missing or extra sop is not repaired (an assertion
reports it). ``i_in_valid`` may drop for any number of cycles inside a packet.

``o_in_ready`` is high for every byte of a packet after byte 0 has been
taken, so it can only be low while the decoder waits for a byte 0. It is low
at a packet boundary only when the previous packet's syndromes are still
waiting for the key equation stage, which happens only when the outputs have
been held back by ``i_fix_ready``. With ``i_fix_ready`` high, ``o_in_ready``
stays high and packets may follow each other with no idle cycle.

Corrections and results
~~~~~~~~~~~~~~~~~~~~~~~

Packets finish in the order they entered. For each packet the decoder emits:

1. one correction per corrected byte, in ascending ``o_fix_pos`` order. A
   correction is held, unchanged, until ``i_fix_ready`` is high.
2. one ``o_done_valid`` pulse, at least one cycle after the last correction
   of the packet was taken.

``o_fix_valid`` and ``o_done_valid`` are never high in the same cycle. The
done pulse has no ready, so the packet store must take it in the cycle it
appears. A failed packet emits no correction at all and is reported with
``o_done_fail`` high and both counts zero. Corrections may fall on any of the
204 bytes, the sync byte and the parity bytes included.

Counters
~~~~~~~~

``o_done_bytes`` is the number of corrections the packet received (the
number of byte errors found). ``o_done_bits`` is the sum of the population
counts of its masks (the number of bit errors found). Both count all 204
positions, parity included, and both are zero for a failed packet. They feed
the per-channel pre-RS counters, and ``o_done_fail`` feeds the uncorrectable
packet counter.

Reset
~~~~~

While ``i_rst_n`` is low, ``o_in_ready``, ``o_fix_valid`` and ``o_done_valid``
are low. A reset discards every packet inside the decoder, whether it is half
received or waiting to report, and none of them gets a done. The packet
store shares the reset. A byte 0 may be offered in the first cycle after the
reset ends.

Stages
------

Syndromes
~~~~~~~~~

Each taken byte r updates the 16 syndromes by Horner's rule,
S_j = S_j alpha^j + r, with S_j loaded with r at byte 0. After byte 203 the
syndromes wait in the same registers until the key equation stage takes
them, which it does in the next cycle when it is idle.

Key equation
~~~~~~~~~~~~

The stage runs 16 Berlekamp-Massey steps of three cycles each on one set of
nine GF(256) multipliers.

1. The discrepancy delta is formed as the sum of locator_j S_(r-j), and the
   stage decides whether the length grows (delta non-zero and 2L <= r).
2. The first product of the update gamma Lambda(x) + delta x B(x) is written
   into the locator.
3. The second product is added. When the length grows, B(x) becomes the old
   locator, L becomes r + 1 - L and gamma becomes delta. Otherwise B(x) is
   multiplied by x.

When the length grows, the old locator is still needed in cycle 3 and the old
B(x) in cycle 2, so cycle 2 swaps them. The locator takes delta x B(x) and
B(x) takes the old locator, and cycle 3 adds gamma times B(x).

We keep nine coefficients of each polynomial. A coefficient that would land
above x^8 can only appear when L grows beyond 8, and such a packet fails.
Eight more cycles then form the evaluator Omega_i = sum of locator_j S_(i-j)
for i from 0 to 7 on the same multipliers. The locator is scaled by a
non-zero constant, which changes neither its roots nor the error values.

Chien search and Forney values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Position p (byte index) is the coefficient of x^(203-p), and its locator root
is alpha^(52+p). The search loads term j of the locator and the evaluator as
coefficient_j alpha^(52 j) and multiplies it by alpha^j each cycle, so it
visits positions 0 to 203 in order, one per cycle. Positions in the shortened
part (alpha^1 to alpha^51) are never visited.

Because the first consecutive root is alpha^0, the Forney value at a root
reduces to Omega(x) divided by the odd part of Lambda(x). The inverse comes
from a 256-entry constant table. Three pipeline registers follow the sums
(sums, inverse, product), and the stage loads its next packet in the cycle
that evaluates position 203.

Failure
~~~~~~~

A packet is corrected only if all of these hold. Otherwise it fails and
emits no fix.

- The locator length L is at most 8.
- The number of roots found among the 204 positions equals L. A locator
  whose degree is below L, a repeated root or a root in the shortened part
  all leave fewer roots than L.
- Every error value at a root is non-zero.

These are the conditions under which the corrected word is a codeword within
distance 8 of the received one. A received word more than 8 bytes from the
sent codeword can still lie within 8 bytes of another codeword. The decoder
then corrects it to that codeword and reports success, which no
bounded-distance decoder can avoid.

Correction output
~~~~~~~~~~~~~~~~~

Two banks of eight position and mask pairs sit between the search and the
output. The search writes one bank while the output drains the other. The
search may start a packet only when its bank is free, so a held
``i_fix_ready`` stalls the search, then the key equation, and at last the
input at a packet boundary.

Cycle counts
~~~~~~~~~~~~

=================  ==============================================  ======================
Stage              Busy per packet                                 Next packet taken
=================  ==============================================  ======================
Syndromes          one cycle per byte taken                        the next cycle
Key equation       57 cycles (load, 16 steps of 3, evaluator 8)    after the search loads
Chien search       204 cycles, result 3 cycles later               in its cycle 204
Correction output  one cycle per fix, one for the done             the cycle after done
=================  ==============================================  ======================

With the decoder empty and ``i_fix_ready`` high, the done pulse comes
267 + n cycles after the cycle in which byte 203 was taken, where n is the
number of corrections. Back to back at one packet per 204 cycles the latency
is the same, because the search finishes each packet in the cycle the next
one is ready for it. ``make test-rs`` checks this figure exactly on 40
isolated packets and on 40 packets back to back.

Multipliers and tables
----------------------

No product wider than 8 by 8 bits is used. The GF(256) multipliers are:

- 10 general multipliers: the nine shared ones of the key equation and one
  for the Forney product in the search.
- 45 multipliers by a constant, which reduce to XOR networks: 15 in the
  syndromes, 15 that step the search terms and 15 that scale them at load.
- One 256 by 8 inverse table, computed from the field at elaboration by a
  constant function in ``dh_rs_pkg``.

Assertions
----------

The modules carry concurrent assertions on the sop framing, ``o_in_ready``
staying high in mid-packet, every valid held stable until ready, the done
pulse being one cycle and never beside a fix, the done counts being
consistent, the key equation finishing in 57 cycles and the search closing
its packet 207 cycles after its load, bank allocation (a packet opens only a
free bank and writes only its own), and at most four packets in the decoder
(one arriving or waiting, one in the key equation and one in each bank).

Verification
------------

``make test-rs`` writes the vectors into ``build/rs/`` with reedsolo (fixed
seed) and runs the self-checking testbench ``tb_rs`` with the decoder's
registers starting from random values. The vectors are of four kinds:

- 0 to 16, 24, 40, 102 or 204 byte errors at random positions, with byte 0
  and a parity byte forced in for some
- words constructed to decode to another codeword, with 9 bytes of a
  weight-17 codeword added to a codeword
- words whose locator has a root in the shortened part, made with 0 to 7
  random errors plus one error at a degree from 204 to 254, folded into the
  parity bytes as its remainder modulo g(x)
- random packets

reedsolo decides whether each vector is decodable and gives the codeword it
decodes to. The testbench expects exactly that:

- Decodable vectors must pass, the fixes applied to the received packet must
  give reedsolo's codeword, and the testbench also checks that word against
  all 16 syndromes with its own field arithmetic. For up to 8 errors this is
  the sent codeword. For the constructed vectors (9 errors from one codeword,
  8 from another) it is the other codeword.
- Vectors that reedsolo refuses must fail with no fix and zero counts.
- ``o_done_bytes`` and ``o_done_bits`` must equal the number of bytes and
  bits changed, fixes must be in ascending order with non-zero masks, and
  descriptors must match.

The sequence runs 40 isolated packets with the exact latency check, all
vectors with random input gaps and 60 % fix readiness, 40 packets back to
back with the latency check, 300 packets back to back at 50 % readiness (in
both runs any cycle lost against one packet per 204 cycles is an error), 8
packets with corrections sent while ``i_fix_ready`` is held low for 1,500
cycles (the input must stop at a packet boundary and every packet must
finish once it is released), and eight resets in mid-packet with two packets queued behind, each followed by
three packets starting in the first cycle after the reset. Then a two-cycle
reset comes at every cycle from a packet's last byte to 8 cycles past its
done, so that each step of the decoder is cut once, and one packet must
complete after each.
A watchdog fails the test after 3,000 cycles without a done while packets
are outstanding.

``make test-rs-verilator`` runs the same testbench in Verilator with
assertions on and writes line coverage to ``build/rs/coverage.dat``. ``make mutant-rs`` copies the decoder into
``build/rs/mutant/``, changes the Berlekamp-Massey length condition from
2L <= r to 2L < r, and passes only if the testbench fails on the copy.
