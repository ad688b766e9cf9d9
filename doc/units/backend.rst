Back end: frame sync, deinterleaver, packet store and output
=============================================================

Behind the demapper, the symbols of all channels pass through one shared chain:
the frame sync (``dh_fsync``) cuts each channel's bit stream into 204-byte
packets, the deinterleaver (``dh_deint``) undoes the I = 12, M = 17
interleaving, the packet store (``dh_pktbuf``) holds a ring of four packets per
channel while the RS decoder (``dh_rs``) reads and corrects them, and the output
stage (``dh_out``) descrambles each packet and sends it on the AXI4-Stream port.
None of these units swaps contexts. Their per-channel state is small and sits in
flip-flops indexed by channel, except the deinterleaver cells and the packet
slots, which are in single-port SRAM.

The equalizer starts a symbol only on every other beat, so the symbol stream
carries at most one symbol every 6 cycles, whichever channels it comes from.
A symbol holds up to 10 bits (1024-QAM) and can end two bytes. The frame sync
sends the first at once and holds the second for one beat, so bytes always
leave at least 3 cycles apart, and two bytes of one channel can come exactly
3 cycles apart. The frame sync asserts the symbol spacing, the byte spacing
and that no byte meets a held one. The deinterleaver asserts the byte
spacing again at its input.

Frame sync
----------

Each channel's bits are taken in wire order (bit ``nbits-1`` of a symbol first)
as one continuous stream, and bytes are read MSB first at whatever bit alignment
the sync bytes fall on.

Search and lock
~~~~~~~~~~~~~~~

The frame sync of a channel is in one of three states.

- Search. Every bit position of every symbol is tested for 0x47 or 0xB8 in the
  last eight bits. The earliest match in stream order becomes the candidate,
  and its last bit is taken as bit 7 of a packet.
- Verify. The byte that ends 1,632 bits (204 bytes) after each sync byte is
  checked. A hit is 0x47 or 0xB8. A miss returns the channel to search.
- Locked. Misses are counted, and a hit clears the count.

The hysteresis comes from the channel's live settings:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Rule
   * - ``fsync_hits``
     - Lock is declared at the ``fsync_hits``-th consecutive hit after the
       candidate. The candidate itself does not count. With 0 the channel locks
       on the candidate.
   * - ``fsync_misses``
     - Lock is dropped at the ``fsync_misses``-th consecutive miss. 0 acts as 1.

When a check misses in verify, or drops lock, the search resumes with the bit
after the checked byte, in the same symbol. ``o_lock[c]`` is high while channel
c is locked. It changes two cycles after the symbol that decides it.

A restart of the channel, a block reset, or a symbol whose epoch differs from
the one the channel was following, puts the channel back into search with its
bit history cleared to zeros.

Two bytes in one symbol
~~~~~~~~~~~~~~~~~~~~~~~

A 10-bit symbol ends a second byte when 6 or 7 bits of the current byte
came before it, which happens in every fourth symbol of an aligned channel.
Search looks at all 10 bit positions as above. At most one of the two bytes
can start a packet, and the rules of the single byte apply to it:

- If the first byte is checked, the second is byte 1 of the packet and
  leaves with the same verdict as the sync byte.
- If the second byte is checked, the first is byte 203 of the previous
  packet and leaves if the channel was sending before the symbol, whatever
  the check decides. At 8 bits that byte leaves in an earlier symbol, with
  the same outcome.
- A failed check on either byte resumes the search with the bit after that
  byte.

When both bytes leave, the second is held in a register and leaves one beat
(3 cycles) after the first. A restart of its channel while it is held
discards it. The next symbol comes at least 6 cycles after the previous one,
so a held byte never meets another byte, and bytes leave in the order they
were completed.

Group flywheel
~~~~~~~~~~~~~~

The group index (the packet's position in its 8-packet randomizer group) is
kept by a flywheel that advances by one at every checked sync byte.

- It is set to 0 by an inverted sync byte (0xB8), either the candidate or a
  checked byte. It is then tentative.
- A tentative flywheel is confirmed when the next 0xB8 arrives exactly where
  index 0 is expected, eight packets later. An 0xB8 elsewhere sets it again at
  that packet. Any other byte where index 0 is expected clears it.
- A confirmed flywheel only counts. Neither a 0x47 where the 0xB8 belongs, nor
  an 0xB8 where a 0x47 belongs, nor a corrupted sync byte moves it.
- Losing lock clears it.

Bytes leave from the first sync byte at which the channel is locked, the
flywheel is confirmed and the index is 0, and they keep leaving until lock is
lost. Every byte of a locked channel then leaves, including a corrupted sync
byte, so the deinterleaver always receives whole packets. The sync byte leaves
as received with ``sop`` set and ``group`` holding the index (0 to 7), and
``group`` is also valid on the other bytes.

Deinterleaver
-------------

Branch j (0 to 11) delays its bytes by (11 - j) x 17 cells. The commutator is
set to branch 0 by ``sop``, so the sync byte takes branch 0 and every byte is
delayed by 11 x 204 = 2,244 bytes of its channel. Each byte costs one read and
one write of its cell. The cells of branch j start at cell
base(j) = 17 x (j x 11 - j x (j - 1) / 2), and a per-branch pointer runs over
them. Branch 11 has no cell, and its byte passes straight through.

Cells are packed four to a 32-bit word (cell k in bits 8(k mod 4)+7 to
8(k mod 4)), and channel c owns words 281c to 281c+280. The store is one
``dh_ram_sp`` of ``NUM_CHANNELS`` x 281 words built from fakeram7_256x32 tiles
(nine tiles at eight channels). A byte is written by read-modify-write: the
word is read, the old byte leaves, and the new byte is written back two cycles
later. The next byte of any channel reads three cycles after the previous one,
so the port never has two requests in one cycle.

Priming
~~~~~~~

A channel sends nothing until it has been primed: after lock rises, after a
restart, or when its bytes change epoch, it counts the ``sop`` bytes it
receives. The first 11 packets only fill the cells. At the 12th ``sop`` the
channel is primed and the sync byte of the first packet that it received
leaves, followed by that packet's 203 other bytes.

The first packet out of the deinterleaver after lock is therefore the first
packet that the frame sync sent, which is the packet at the first confirmed
group start (group index 0). Its first byte leaves while the 12th packet
enters, 2,244 bytes later. The group index on the output is the input index
minus 11, modulo 8, which is the packet's own index.

When lock falls, the packets still inside the cells never leave. These are 11
packets once the channel is primed, and before that one packet for each
``sop`` byte it has taken. Lock low holds the channel unprimed.

The loss is reported on ``o_lost_valid`` with ``o_lost_chan`` and
``o_lost_count`` (1 to 11), one report per fall of lock, two cycles after the
first cycle in which ``i_lock[c]`` is low. Falls of several channels in one
cycle are reported on consecutive cycles, lowest channel first. A fall caused
by a restart, or one with nothing in the cells, is not reported, because a
restart discards the channel's packets by rule.

Packet store
------------

Each channel owns a ring of ``RING_SLOTS`` = 4 slots. Slot s of channel c
holds word w (0 to 50) of its packet at address (c x 4 + s) x 64 + w, byte k of
the packet being in word k / 4, bits 8(k mod 4)+7 to 8(k mod 4). The store is
one ``dh_ram_sp`` of ``NUM_CHANNELS`` x 256 words of 32 bits on
fakeram7_2048x39 (one macro at eight channels, 13 words per slot unused).

Input
~~~~~

Bytes whose epoch differs from ``i_epoch[chan]`` are ignored. A ``sop`` byte
allocates the slot after the newest one. If all four slots of the channel are
in use (filling, waiting for or in the RS decoder, decoded, or being sent), the
packet is dropped: ``o_drop_valid`` pulses with ``o_drop_chan`` one cycle after
its ``sop`` byte, and the rest of its bytes are ignored. A slot is in use from
its ``sop`` byte until dh_out has taken its 188th byte. Bytes are gathered per
channel and written four at a time, so every write is a whole word and
packets need no partial write.

When the 204th byte is written, the packet's descriptor (channel, epoch, slot,
group index) joins one queue shared by all channels, in completion order. The
queue has one entry per slot and cannot overflow.

RS decoder side
~~~~~~~~~~~~~~~

The store takes the oldest descriptor and streams that slot's 204 bytes on
``o_rs_valid``/``i_rs_ready`` with ``o_rs_sop`` on byte 0 and ``o_rs_desc``
held for the whole packet. A descriptor whose epoch is no longer the
channel's is dropped from the queue without being sent. Once a packet has
started it is sent to the end, even if its channel restarts. With the RS
decoder ready, the bytes of a packet follow one per cycle without a gap.

A fix (``i_fix_valid``/``o_fix_ready``) XORs ``i_fix_mask`` into byte
``i_fix_pos`` (0 to 203) of the slot named by ``i_fix_desc``. The store takes
one fix at a time: ``o_fix_ready`` is low from the cycle after an accepted fix
until its write-back, so fixes are at least four cycles apart. Fixes with an old epoch are accepted and
dropped. Every fix of a packet must come before its ``i_done_valid``, which
marks the packet decoded with ``i_done_fail`` as its fail flag (an assertion
checks the order). The group index in the fix and done descriptors is not read.

RAM port
~~~~~~~~

The single port serves five requesters in fixed order:

1. the input word write, which is always granted in the cycle after the
   fourth byte and therefore never waits,
2. the write-back of a fix,
3. the RS stream read,
4. the fix read and the output stream read, alternating.

Input writes come at most every third cycle, the RS stream and the output
stream each hold at most four words, and a fix makes one read and one write.
A fix write-back waits at most one cycle and an RS read at most two. In the
scratch regression described under Limits, the longest waits seen were 1
cycle for an RS read, 1 for a fix read and 6 for an output read.

Output side
~~~~~~~~~~~

``o_pkt_ready[c]`` comes from a register. It is high while channel c's oldest
packet is decoded, of the current epoch, not under a fix, and no packet is
being sent. Only a fix of that packet itself holds it back. The decoder
sends a packet's last fix before its done, so the packet waits at most for
that fix's write-back, and a fix takes at most 10 cycles from its acceptance
to the end of its write-back (an assertion checks the bound). Fixes of a
channel's later packets never hold back its oldest one, so the output
arbiter's round robin passes a ready channel over only while another channel
is being sent. The register holds the check of the cycle before, so the output
is also masked in the cycle that ``i_epoch[c]`` changes.
``i_pkt_start`` with ``i_pkt_chan`` starts that packet. Its first 188 bytes
follow on ``o_rd_valid``/``i_rd_ready``, ``o_rd_last`` on byte 188, with
``o_rd_chan``, ``o_rd_fail`` and ``o_rd_group`` held for the packet. The 16
parity bytes are never read. The slot is freed when byte 188 is taken.

Per channel, packets leave in the order they were completed, each once.

Restart and epoch
~~~~~~~~~~~~~~~~~

``i_restart[c]`` ends a packet that channel c is filling and frees its slot.
Slots whose epoch is no longer ``i_epoch[c]`` are freed at the head of the ring,
one per cycle, unless their packet has started on the output. A restart
therefore discards the channel's queued packets but finishes the one that has
started. The store expects ``i_epoch[c]`` to have its new value from the cycle
after the restart pulse. The epoch also moves when a channel is disabled,
without a pulse, and the mask on ``o_pkt_ready`` covers both cases. In the
restart cycle itself ``o_pkt_ready[c]`` can still be high, and the output
stage does not start channel c in that cycle (an assertion in the store
checks that no packet of an old epoch or a restarting channel starts).

Output stage
------------

Choice and credit
~~~~~~~~~~~~~~~~~

A channel is eligible when ``i_pkt_ready[c]`` is high, ``i_restart[c]`` is
low, and it holds credit or its ``credit_enable`` is clear. When no packet is
open, ``o_pkt_start`` is raised in the same cycle for the first eligible
channel after the one served last (round robin, channel 0 first after reset). A channel without credit is
simply not eligible, so it never blocks another. Its ring fills and the store
drops its newest packets.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Credit rule
     - Behaviour
   * - Counter
     - 8 bits per channel, zero after a block reset, kept across a channel
       restart.
   * - Return (``i_credit_valid``)
     - Adds one. At 255 a return is lost.
   * - Packet start
     - Takes one where ``credit_enable`` is set. A start without
       ``credit_enable`` leaves the counter alone.
   * - Return and start of one channel in one cycle
     - Both take effect, the counter is unchanged (also at 255).
   * - Return in the cycle the reset rises
     - Ignored. Returns count from the next cycle on.

Descrambler
~~~~~~~~~~~

The energy-dispersal PRBS (1 + x^14 + x^15, registers loaded with
100101010000000 at every group start) does not run across packets. Its state at
the first byte after the sync byte of packet g of a group is a constant, loaded
from an 8-entry table by ``o_rd_group``. The PRBS then advances eight bits per
byte over bytes 1 to 187, MSB first. A lost packet or a corrupted sync byte
therefore cannot move the descrambling of any other packet.

The table is generated by ``rtl/out/gen_prbs_table.py`` into
``rtl/out/dh_out_prbs_pkg.sv``. State bit k holds register bit k+1, and the
output bit is register 14 XOR register 15.

===== =========
Group State
===== =========
0     0x00A9
1     0x3A9D
2     0x058D
3     0x0DF8
4     0x04F8
5     0x5AC9
6     0x181F
7     0x0C03
===== =========

The first four descrambling bytes of a group are 0x03, 0xF6, 0x08 and 0x34.

Sync and error flag
~~~~~~~~~~~~~~~~~~~

The first byte always leaves as 0x47, whatever was received. When ``o_rd_fail``
is set, bit 7 of the second byte is set after descrambling and ``o_m_tuser`` is
high on all 188 beats. Otherwise the packet leaves as corrected and descrambled,
its transport error indicator as transmitted.

AXI4-Stream and reset
~~~~~~~~~~~~~~~~~~~~~

Beats carry 8 bits, ``o_m_tlast`` marks byte 188 and ``o_m_tdest`` the
channel. A two-entry buffer sits in front of the port, so data, last, dest and
user are held while ``o_m_tvalid`` is high and ``i_m_tready`` is low.
``o_sent_valid`` pulses with ``o_sent_chan`` one cycle after each TLAST
transfer.

The output stage shares the block reset with the sink. ``o_m_tvalid`` is
gated by ``i_rst_n``, so it is low in every cycle that ``i_rst_n`` is low and
also in the cycle the reset rises. A packet open at reset is abandoned: its
remaining bytes are never sent and it has no TLAST. Apart from the choice in
its restart cycle, a channel restart does not touch the output stage. Credit
is kept and a packet that has started is sent to its end.

Predicting the output
---------------------

For a testbench that knows the transmitted stream of a channel:

- Run the frame sync rules above bit by bit from the channel's first symbol
  (history zero) to find the first sync byte at which the channel is locked and
  its flywheel is confirmed at index 0. That packet is the first one out.
- Every later packet of the channel leaves in order, corrected or flagged,
  while lock holds, except the packets dropped at a full ring. Each drop pulses
  ``o_drop_valid``.
- Lock loss loses the packets inside the deinterleaver, reported with their
  number on ``o_lost_valid`` and counted in CNT_DEINT_LOST, never on
  ``o_drop_valid``.
  After lock returns the first packet out is again found by the rules above,
  from the bit after the failed check.
- A restart loses the channel's queued packets. One packet that had already
  started on the output may finish after it. The first packet of the new epoch
  follows the rules above from the first symbol of that epoch.

Latency
-------

Read from the RTL and seen in the scratch regression.

============================================ ======
Path                                         Cycles
============================================ ======
``i_sym_valid`` to ``o_byte_valid`` (fsync)  2, and 5 for a second byte
``i_byte_valid`` to ``o_byte_valid`` (deint) 3
last input byte to first ``o_rs_valid``      4 (queue empty, RS stream idle)
``i_done_valid`` to ``o_pkt_ready``          2
``i_pkt_start`` to first ``o_rd_valid``      3
``o_rd_ready`` transfer to ``o_m_tvalid``    1
============================================ ======

Time to lock
------------

With clean decisions the time from the first symbol of a channel to its first
packet out of the deinterleaver is random, because each false candidate of
the search costs one packet length before its check misses. We take the
bound from a Monte Carlo of the rules above over 20,000 random start
positions in scrambled data, with HITS = 3 (a scratch script, not a make
target):

================================== ======== ======== ========= ==========
Packets from the first symbol      median   90%      99.9%     largest
================================== ======== ======== ========= ==========
true candidate found               6.5      13.7     22.9      25.9
first packet out of the frame sync 18.0     25.7     35.9      40.0
first packet out of the block      29.0     36.7     46.9      51.0
================================== ======== ======== ========= ==========

The last row adds the 11 packets of priming. We specify 52 packets (10,608
bytes) as the worst case from clean decisions to the first packet. At
256-QAM that is 10,608 symbols, about a fifth of the 50,000-symbol lock-time
target, and at 16-QAM 21,216 symbols. The timing, carrier and equalizer
acquisition must fit in the rest. A relock after a loss of lock takes the
same time from the first clean symbol.

Occupancy at 1024-QAM
---------------------

Eight channels of 1024-QAM at 6.92 MBaud carry 69.2 Mbyte/s, one byte every
5.5 cycles on average and one RS packet every 1,132 cycles. One channel's slot
gives at most 8 symbols in 48 cycles. Since a channel ends two bytes in at
most every fourth symbol, that is at most 10 bytes. The figures below are
read from the timing of the RTL and the unit notes. No run reaches 1024-QAM
yet, so none of them is measured.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Stage
     - Eight channels at 6.92 MBaud
     - Slot burst, 10 bytes in 48 cycles
   * - Frame sync
     - One symbol in its two stages, one byte in the output register and at
       most one held byte. A byte is held for 3 cycles in about one symbol
       of four, 11% of the cycles.
     - The same, with at most two held bytes in the slot, one at a time.
   * - Deinterleaver
     - One byte in its read-modify-write stages and one in the output
       register. The RAM port is busy at most two cycles per byte, 36% of
       the cycles. Cells stay at 1,122 per channel.
     - 20 of the 48 cycles of the port, and 4 of 6 cycles behind a
       two-byte symbol.
   * - Packet store input
     - Up to 3 gathered bytes per channel, and a word write every fourth
       byte of a channel.
     - At most 3 word writes in the slot.
   * - Packet store ring
     - At most 2 of the 4 slots per channel with the sink ready and credit
       given (see below).
     - A slot burst is 5% of a packet, so it adds no slot.
   * - Output
     - 63.8 Mbyte/s of payload, one byte every 6 cycles, against one byte
       per cycle at the port.
     - As on the left, since output is per packet.

The ring figure is a bound. A channel completes a packet every 9,055 cycles.
In the worst case all eight channels complete one within a frame. The
decoder then reads them 204 cycles apart and gives the last done about
1,428 + 204 + 267 + 64 = 1,963 cycles later (16 fixes at most, each at
least 4 cycles apart), and the output has sent all eight 188-byte packets
within about 2,200 cycles. Each packet has therefore left before its
channel completes the next one, and a channel holds one filling and at most
one finished packet.

Storage and arithmetic
----------------------

======== ====================================== =============================
Unit     RAM                                    Flip-flops (synthesis, 8 ch.)
======== ====================================== =============================
fsync    none                                   366 (unit alone, see below)
deint    8 x 281 x 32 bits, 9 fakeram7_256x32   949
pktbuf   8 x 256 x 32 bits, 1 fakeram7_2048x39  1,498
out      none                                   126
======== ====================================== =============================

The frame sync figure comes from ``make synth TOP=dh_fsync`` on the unit
alone, with the held byte, where the block's synthesis of release 1.0 gave
342. That run also estimates a setup slack of +513 ps at 384 MHz at the slow
corner. The other rows are from the block's synthesis of release 1.0.

The back end has no multiplier. The only product, channel x 281 in the
deinterleaver's word address, is a constant and synthesizes to adds.

Limits
------

- The units were checked together, from symbols to the AXI4-Stream port, by a
  scratch testbench against a Python transmitter model, once with a stand-in
  for the RS decoder that corrects by comparison with the transmitted
  codewords and once with ``dh_rs``. They have not yet run inside
  ``dh_demod``.
- The restart rules of the store and the output stage were checked by a
  scratch testbench of the two units alone. It places a restart or a disable
  against the decoder's done and a credit return, each from 4 cycles before
  to 3 cycles after the restart, with and without credit.
- The search follows one candidate at a time. In random data about 13 false
  candidates fall in every packet length, so acquisition may try several
  before the true sync byte. Each false candidate costs one packet length
  (see Time to lock).
- The two-byte path of the frame sync is run only by its own bench
  (``make test-fsync``). No top-level run reaches 1024-QAM. The bench
  builds streams of packets in which a sync pattern appears only at a
  placed sync byte, and feeds two channels in slots of 16 beats, a symbol
  on at most every other beat. It runs 10-bit symbols at start offsets 0
  to 9 and three random offsets of each width from 4 to 8 bits, with random
  hit and miss settings, and a run of corrupted sync bytes in every trial
  that drops lock and is followed by a new acquisition. Two trials (10 and
  6 bits) send 0x47 at the second group start, where the tentative group
  expects 0xB8, so output must open at the fourth group start. Every byte
  is compared with the stream (data, sop, group and channel), and bytes
  must be 3 cycles apart or more. A last trial restarts a channel while its
  second byte is held, and that byte must not leave. On seed 7 in the
  simulator it met 33 second bytes that open a packet and 5 failed checks
  on a second byte. ``make coverage`` runs the bench again in Verilator.
  That the deinterleaver takes two bytes of one channel 3 cycles apart
  follows from its pipeline (the channel's branch and pointers are written
  in the cycle of the byte, and its cell write lands the cycle before the
  next byte's read), not from a run. The packet store proof
  (``formal/back``) drives bytes of either channel 3 cycles apart.
- The frame sync and deinterleaver have no epoch input. They start a channel
  afresh on its restart pulse and again when its symbols change epoch, so a
  few symbols of the old epoch that arrive after the pulse only restart the
  search.
