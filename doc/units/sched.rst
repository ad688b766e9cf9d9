Scheduler and context store
===========================

``dh_sched`` takes the AXI4-Stream input, queues each channel's samples in its
own FIFO and issues the beat tokens that drive the shared datapath. ``dh_ctx``
is the context store that every stage instantiates to swap its per-channel
state once per slot. Neither unit has a multiplier.

We count cycles from the first cycle in which ``i_rst_n`` is high (cycle 0).
The level L of a FIFO in a cycle is the number of samples it holds at the
start of that cycle, so pushes, pops and flushes of the cycle itself do not
count in it.

Scheduler
---------

Ports
~~~~~

=====================  ====  ===================  =====================================================
Port                   Dir   Bits                 Meaning
=====================  ====  ===================  =====================================================
``i_s_tvalid``         in    1                    input beat offered
``o_s_tready``         out   1                    input ready, low in reset and in cycle 0
``i_s_tdata``          in    32                   I in bits 11:0, Q in bits 27:16, two's complement
``i_s_tdest``          in    log2(NUM_CHANNELS)   channel of the beat
``i_enable``           in    NUM_CHANNELS         channel enabled
``i_restart``          in    NUM_CHANNELS         one-cycle restart pulse per channel
``o_tok_valid``        out   1                    token valid, one cycle in every three
``o_tok``              out   ``tok_t``            beat token
``o_epoch``            out   NUM_CHANNELS x 4     current epoch of each channel
``o_drop_valid``       out   1                    an accepted beat was dropped
``o_drop_chan``        out   3                    its channel
``o_fifo_err_valid``   out   1                    an overflow or underflow was detected
``o_fifo_err_chan``    out   3                    its channel
=====================  ====  ===================  =====================================================

Beats and tokens
~~~~~~~~~~~~~~~~

Beat n is decided in cycle 3n and its token is valid in cycle 3n + 2, so the
first token after reset is in cycle 2 and tokens follow exactly every three
cycles. Beat n belongs to slot n / 16 (integer division), which serves
channel (n / 16) mod NUM_CHANNELS. A frame is NUM_CHANNELS slots (384 cycles
at 8 channels).

==================  ===========================================================
Token field         Value
==================  ===========================================================
``hdr.chan``        channel of the slot
``hdr.beat``        n mod 16
``hdr.first``       beat 0
``hdr.last``        beat 15
``hdr.epoch``       ``o_epoch`` of the channel in the decision cycle
``data_valid``      a sample was popped in the decision cycle
``data.re``         I sign-extended to 16 bits, zero without a sample
``data.im``         Q sign-extended to 16 bits, zero without a sample
``strobe``          always 0
==================  ===========================================================

A beat accepted in cycle a is written to its FIFO in cycle a + 1 and counts in
the level from cycle a + 2. The shortest path from an accepted beat to its
token is therefore 4 cycles, and a sample normally waits longer behind the
samples queued before it.

Input
~~~~~

``o_s_tready`` is low while ``i_rst_n`` is low and in cycle 0, and high in
every other cycle. The input never stalls otherwise. An accepted beat for
channel c is dropped when:

- ``i_enable[c]`` is low in its acceptance cycle (disabled),
- ``i_restart[c]`` is high in its acceptance cycle (restarting),
- L of channel c is 64 in the cycle after acceptance (full).

A dropped beat pulses ``o_drop_valid`` with ``o_drop_chan`` in cycle a + 2.
``i_s_tdest`` is log2(NUM_CHANNELS) bits wide and NUM_CHANNELS is a power of
two, so every TDEST names a channel and the out-of-range drop cannot occur.
An upstream channel number of NUM_CHANNELS or more would arrive as its low
bits, that is as channel TDEST mod NUM_CHANNELS, and be queued there.

FIFO rules
~~~~~~~~~~

Each channel has a FIFO of 64 samples (``FIFO_DEPTH``) and is either idle or
running. Reset and flush leave it idle. The slot-start test of channel c is
made in the decision cycle of beat 0 of its slot, and the first rule that
applies decides the slot:

#. Flush pending (see below): nothing is popped.
#. Overflow flag set: the FIFO is re-centred. Its oldest samples are
   discarded in pairs until 32 remain, or 33 when L is odd. The discard is
   made at once, in the slot-start test's cycle, so a sample pushed in that
   cycle or later is kept. The channel runs and this slot pops 16 samples.
#. Running and L >= 16: this slot pops 16 samples.
#. Running and L < 16: underflow. It is reported, the channel becomes idle and
   nothing is popped. The samples stay queued.
#. Idle and L >= 32 (``FIFO_WATERMARK``): the channel runs and this slot pops
   16 samples.
#. Idle and L < 32: nothing is popped.

A slot that pops pops the oldest sample in the decision cycle of each of its
16 beats. It cannot run empty, since it starts with at least 16 samples. A
flush in mid-slot stops the rest of the slot's pops.

A beat that finds its FIFO full (L = 64) is an overflow. It is dropped, and if
the channel's overflow flag is clear it is reported and the flag is set.
Later beats that find the FIFO full before the re-centre are dropped without
a report. The re-centre happens at the channel's next slot start (rule 2), so
one slot start clears one overflow episode. An overflow found in the cycle of
that slot-start test with the flag already set is covered by the re-centre
and leaves the flag clear.

``o_fifo_err_valid`` reports an overflow in cycle a + 2 and an underflow in the
cycle after its slot-start test. An overflow report takes precedence, and an
underflow found in the same cycle is reported in the first following cycle
without an overflow report.

Within the cadence bound rules 2 and 4 never apply. A channel starts popping
at the first slot start with L >= 32, having had L < 32 one frame earlier, and
a source that stays within 8 samples of its average keeps every later
slot-start level between 16 and 63. Nothing is then dropped, discarded or
reported, and every sample is popped once and in order.

Restart, disable and epochs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A flush of channel c is pending in a cycle when ``i_restart[c]`` was high or
``i_enable[c]`` was low in the cycle before. A flush empties the FIFO at the
end of the cycle by resetting its pointers, makes the channel idle and clears
its overflow flag, so the channel waits for the watermark again. Beats accepted
before the restart cycle are flushed without a drop report, and the beat
accepted in the restart cycle is dropped as restarting. Pops decided up to and
including the restart cycle still leave with their tokens.

The epoch of channel c increments at the end of every cycle in which
``i_restart[c]`` is high or ``i_enable[c]`` falls, and wraps at 16.
``o_epoch[c]`` shows the new value from the next cycle. Since a token carries
the epoch of its decision cycle, every sample leaves with the epoch in which
it was accepted. Other channels are never touched by a restart or a disable
of channel c.

A block reset empties every FIFO, makes every channel idle, clears the epochs
to 0 and restarts the beat count at cycle 0.

FIFO memory
~~~~~~~~~~~

All FIFOs share one ``dh_ram_1r1w`` of NUM_CHANNELS x 32 words of 48 bits.
Word k of channel c (address c x 32 + k) holds samples 2k (bits 23:0) and
2k + 1 (bits 47:24) of the channel's ring, each as Q above I, and a push
writes its half with the write mask. A slot always starts at an even ring
position and pops in pairs, so each word is read once, on the even pop, and
its upper sample waits in a register for the next beat. A read and a write of
the same word in one cycle cannot happen, because the pair being read is
complete and the FIFO is not full.

At 8 channels the store holds 12,288 bits and the wrapper maps it onto two
``fakeregfile_128x64`` tiles, since one tile holds 8,192 bits. At 4 channels
it is one tile, and at 2 channels (3,072 bits) it stays in flip-flops.

Context store
-------------

Ports and parameters
~~~~~~~~~~~~~~~~~~~~

===================  =====  ==============  ===================================================
Port                 Dir    Bits            Meaning
===================  =====  ==============  ===================================================
``i_swap``           in     1               pulse in the cycle of the slot's first beat at the stage
``i_swap_chan``      in     3               channel of the slot that starts
``i_restart``        in     NUM_CHANNELS    restart pulses
``o_work_chan``      out    3               channel of the working set
``o_work``           out    CTX_W           working set
``i_work_we``        in     1               write the working set
``i_work_d``         in     CTX_W           its new value
``o_retired_chan``   out    3               channel of the retired set
``o_retired_open``   out    1               the retired set may be written
``o_retired``        out    CTX_W           retired set
``i_retired_we``     in     1               write the retired set, only while open
``i_retired_d``      in     CTX_W           its new value
===================  =====  ==============  ===================================================

================  ==============================================================
Parameter         Meaning
================  ==============================================================
``CTX_W``         context bits per channel
``WORD_W``        context RAM word, so W = ceil(CTX_W / WORD_W) words per channel
``DRAIN_CYCLES``  D, cycles after the swap in which the retired set stays writable
``RESET_CTX``     context delivered to a fresh channel
``MACRO``         macro tile of the context RAM, passed to ``dh_ram_sp``
================  ==============================================================

The store holds two register sets of CTX_W bits and a single-port RAM of
NUM_CHANNELS x W words, channel c at addresses c x W to c x W + W - 1. One
set is the working set. The other is the retired set from the swap until
its write-back has ended, and then the shadow set that the prefetch fills,
because the first prefetched word is captured only after the last word has
been written back. ``o_retired`` therefore shows the retired set up to phase
D + W + 2 and the incoming context after that, and a stage reads it only in
its drain window.

Slot timing
~~~~~~~~~~~

Phase p is the number of cycles since the swap cycle (p = 0). In the swap
cycle the working set goes to the retired set, a working-set write in that
cycle included, and the shadow set becomes the working set, which
``o_work`` shows from p = 1.

==========================  =====================================================
Phase                       Action
==========================  =====================================================
1 to D                      ``o_retired_open`` high, ``i_retired_we`` allowed
D + 1 to D + W              word k of the retired set written back at D + 1 + k
D + W + 1 to D + 2W         word k of the next channel read at D + W + 1 + k
D + W + 2 to D + 2W + 1     word k captured into the shadow set one cycle later
==========================  =====================================================

The next channel is (channel of the working set + 1) mod NUM_CHANNELS. The
word read at D + 2W may arrive in the next swap cycle, where it goes straight
into the working set. The cycle budget is therefore

    D + 2 x ceil(CTX_W / WORD_W) + 1 <= 48

which an elaboration check enforces. A context of 2,200 bits in 144-bit words
(W = 16), for example, leaves a drain window of at most 15 cycles.

At 2 channels the retired channel and the next channel are the same in every
slot. The write-back finishes before the prefetch starts, so the prefetch
reads what was just written.

Fresh contexts
~~~~~~~~~~~~~~

A restart of channel c in cycle t makes the first swap into c in cycle t or
later deliver ``RESET_CTX``. Writes to c's working or retired set between the
restart and that swap are lost. The cases are:

- c in the working set or draining: c is marked fresh. Its retired set is
  still written back, and the prefetch of c in the slot before c's next slot
  gives ``RESET_CTX`` instead of the RAM data.
- c already in the shadow set (from its prefetch start up to and including
  the swap cycle): the swap delivers ``RESET_CTX``, and c is not marked fresh
  again.

Reset marks every channel fresh. It leaves the store as if the slot of channel
NUM_CHANNELS - 1 had just ended, so the first swap after reset must be into
channel 0, and ``o_work`` is undefined until that swap. The context RAM is
never read for a fresh channel's benefit and never cleared.

Assertions
----------

``dh_sched`` checks that the input is not ready in reset or in cycle 0, that
every accepted beat is pushed or dropped exactly once, that no push goes to a
full FIFO and no pop beyond the queued samples, that the pointers of every
FIFO stay within 64 of each other, that a slot starts at an even position,
that a re-centre moves forward, that no word is read and written in one
cycle, that no underflow report is lost, and that tokens come every three
cycles with consistent flags and in slot order.

``dh_ctx`` checks that swaps come exactly 48 cycles apart and in slot order,
that the shadow set is complete at the swap, that the retired set is written
only while open, that no prefetched word is captured while the retired set is
open or being written back, and that every RAM access falls in the address
range of the channel being written back or prefetched.

Verification
------------

The unit testbench (``dv/unit/sched``) has a queue model of the FIFO rules
above and a model of the context store's delivery rule. Both compare every
cycle against the design. ``make test-sched`` runs four simulations on seed 1,
each from a random start of the registers of the design under test:

===============  ============================================================================
Top              Cases
===============  ============================================================================
tb_sched_n2/n8   first beat waiting at the end of reset, first token in cycle 2; enable at
                 every cycle of the frame with the source swung over the whole bound towards
                 early and towards late; 200 frames of random source gaps within the bound;
                 a burst and a gap beyond the bound on one channel, counted, then clean again;
                 an overflow report in the slot-start cycle of an underflow, behind a second
                 overflow report from 4 channels on; restart with a beat in the restart cycle,
                 restart in mid-slot, disable and enable, the other channels checked; block
                 reset in mid-traffic
tb_ctx_n2/n8     three dummy stages (200-bit context in 48-bit words with the largest drain
                 window, 64 bits without drain window, 130 bits on a ``fakeram7_256x32``
                 macro) keeping per-channel counters; writes in the swap cycle and in the drain
                 window; a restart of channel 0 at every cycle of the frame and random restarts;
                 block reset in mid-traffic
===============  ============================================================================

Both testbenches stop at a cycle watchdog. Within the bound the slot-start
level seen by ``make test-sched`` ranged from 17 to 62 at both sizes, and no
drop, discard or FIFO error occurred. ``make mutant-sched`` applies two
planted faults to copies of the RTL (a flush one cycle early in the
scheduler, a lost restart in the swap cycle in the context store) and both
were caught. ``make test-sched-verilator`` runs the same testbench under
Verilator, where all four tops passed as well.

Known limits
~~~~~~~~~~~~

- The out-of-range TDEST drop cannot be tested, because the port cannot carry
  such a value.
- The enable-phase test swings the source from 7 samples early to 7.5 samples
  late, to leave room for the input port's arbitration between channels. The
  testbench checks every accepted beat against the bound of 8 samples.
- The register that holds the upper sample of a pair could be replaced by
  the RAM output without a test failing, because the RAM models keep their
  output between reads. The wrapper does not promise that, so the register
  stays.
- The formal proofs of both units run at two channels, and those of the
  scheduler only at reduced sizes and mostly bounded (``formal/README.rst``).
