Architecture
============

All channels share one pipelined datapath on a single 384 MHz clock. The datapath works in beats of three cycles. A beat carries at most one 16 Msps input sample of one channel into the front of the pipeline, and every stage has three cycles of its shared arithmetic for that beat. Channels take turns in fixed slots of 16 beats (48 cycles), slot k serving channel k. A frame of eight slots lasts 384 cycles, which is 1 us or 16 input samples per channel, so the datapath runs at exactly the aggregate input rate and has no spare beat.

Behind the slicer the symbols of all channels go through one frame sync, deinterleaver, packet store, RS decoder and output stage. Their per-channel state is small and indexed by channel, except the deinterleaver cells and the packet slots, which are in SRAM.

``NUM_CHANNELS`` (a power of two from 2 to 8) sets the number of slots, the TDEST width and every per-channel array, so the formal proofs run at two channels on the same RTL.

Chain
-----

::

   AXIS in -> input FIFOs -> decimator -> AGC -> interpolator -> derotator -> matched filter -> equalizer, rotator, slicer -> demapper
                                                  ^ timing NCO      ^ carrier NCO        | timing detector       | phase loop per symbol
                                                  |                 | and FLL            | and loop filter       |
                                                  |_________________|____________________|                       |
                                                                    |____________________________________________|
                                                                          loop frequency offloaded to the front

   demapper -> frame sync -> deinterleaver -> packet store <-> RS decoder
                                                   |
                                                   +-> descrambler and output -> AXIS out

- The interpolator resamples to exactly two samples per symbol, so the matched filter, the timing detector and the equalizer run at T/2 and the SRRC coefficients depend only on the roll-off.
- Carrier recovery uses two rotations. The derotator sits ahead of the matched filter, so a carrier offset of up to 12% of the symbol rate is removed before the SRRC cuts the band edge, and its band-edge frequency loop pulls in that offset. A phase rotator between the equalizer's feed-forward sum and its feedback subtraction closes the carrier phase loop symbol by symbol, a few symbols from the slicer instead of the 25 symbols that a loop closed at the derotator would see. The phase loop's frequency term is moved to the derotator through a mailbox, slowly enough that the hand-over steps neither phase nor frequency, so the equalizer only sees what the front leaves.
- The feed-forward taps adapt on the error rotated back by the rotator's phase, and the feedback taps on the rotated side.
- Spectral inversion is a conjugation at the decimator input.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Note
   * - Scheduler and input FIFOs
     - ``dh_sched``
     - ``units/sched.rst``
   * - Context store
     - ``dh_ctx``
     - ``units/sched.rst``
   * - Decimator
     - ``dh_decim``
     - ``units/decim.rst``
   * - AGC
     - ``dh_agc``
     - ``units/agc.rst``
   * - Interpolator, timing NCO
     - ``dh_interp``
     - ``units/interp.rst``
   * - Timing detector, loop filter
     - ``dh_ted``
     - ``units/interp.rst``
   * - Derotator, carrier NCO
     - ``dh_derot``
     - ``units/derot.rst``
   * - Matched filter
     - ``dh_mf``
     - ``units/mf.rst``
   * - Equalizer and slicer
     - ``dh_eq``
     - ``units/eq.rst``
   * - Demapper
     - ``dh_demap``
     - ``units/demap.rst``
   * - Frame sync, deinterleaver, packet store, output
     - ``dh_fsync``, ``dh_deint``, ``dh_pktbuf``, ``dh_out``
     - ``units/backend.rst``
   * - RS decoder
     - ``dh_rs``
     - ``units/rs.rst``
   * - Registers, counters, status
     - ``dh_ctrl``, ``dh_ctrl_regs``, ``dh_ctrl_status``, ``dh_ctrl_count``
     - ``registers.rst``
   * - Acquisition sequencer, lock state
     - ``dh_seq``
     - ``units/seq.rst``
   * - MER and constellation capture
     - ``dh_meas_mer``, ``dh_meas_capture``
     - ``units/meas.rst``
   * - Epoch gates on stage inputs and loop posts
     - ``dh_epoch_gate``, ``dh_post_gate``
     - this note, under hazards
   * - Beat pipeline shared by the stages
     - ``dh_beat_pipe``
     - this note, under tokens

Tokens
------

Every three cycles the scheduler issues a token (``tok_t`` in ``dh_pkg``) carrying the channel, the beat index with first-beat and last-beat flags, the channel's epoch and, when the channel's FIFO gave one, a sample. A token without a sample still travels, so every stage sees the slot boundaries at a fixed offset from the scheduler. Each stage passes the token on at its own fixed latency and marks with ``data_valid`` whether it carries a sample. After the interpolator, ``strobe`` marks the on-time sample of each symbol. ``hold`` marks the tokens of an AGC level step, from the first clipped or out-of-window sample until the step has settled. Every loop, lock detector and the MER window behind the AGC holds for the flag and then for the span of the filters between it and the AGC, which each unit note states, so a level step neither drives a loop out of lock nor drops a lock bit. The decimator, AGC, derotator and equalizer carry their tokens through one shift register module, ``dh_beat_pipe``, with the stage's latency as its parameter.

A channel's slot yields at most 16 interpolants and so at most 8 symbols, one per pair of beats. The equalizer starts its sweeps on a fixed six-cycle grid (a symbol completed in beat 2k or 2k+1 is swept after beat 2k+1), because the last symbol of one channel and the first of the next can otherwise complete three cycles apart and collide on the shared multipliers.

Context store
-------------

Each stage owns one context RAM, addressed by channel and word, and one instance of ``dh_ctx``, which holds two register sets: the working set, and a second set that is the retired set until its write-back ends and then the shadow set that the prefetch fills.

- During the slot of channel c the stage computes on the working set.
- At the first beat of the next slot the sets rotate. The old working set becomes the retired set and stays writable for the stage's drain window, the cycles in which results of the channel's last beats still land.
- After the drain the retired set is written back, and then the context of the channel of the slot after next is prefetched into the same registers, which are now the shadow set.
- Drain, write-back and prefetch must fit in 48 cycles. This sets each context RAM's word width (``ceil(CTX_W / WORD_W)`` words each way).

Because the slot table is fixed, the next channel is always known a slot ahead. A stage reads and writes only its own RAM, and only at the address of the channel whose context it is writing back or prefetching.

Hazards
-------

- Write-back and prefetch of one channel. At two channels the retired context of channel 0 is written back in the slot in which channel 0's next prefetch is due. The store always writes before it prefetches, so the prefetch sees the write.
- Results that trail the slot. They land in the retired set during the drain window, never in the next channel's working set.
- Restart of one channel. Each store keeps a fresh flag per channel, set by reset and by the channel's restart. A prefetch of a fresh channel delivers the reset context instead of RAM data. No RAM content is relied on and no RAM is cleared by a loop. The loaded SRRC coefficients are the exception: they are configuration, kept apart from the matched filter's context, always read from their RAM and written only by APB, so an automatic restart cannot erase them.
- Stale data of a restarted channel. Every token, mailbox post and packet descriptor carries the channel's epoch, which increments the cycle after the restart pulse. A gate ahead of every stage input drops the sample (and its on-time flag) of a token whose epoch is old or whose channel restarts in that cycle, and a gate of the same rule drops such timing, carrier-frequency and lock-detector posts before they reach their mailbox or the sequencer, so nothing from before a restart seeds the channel's fresh contexts. The packet store discards items with an old epoch, and the output never starts a restarted channel's queued packet.

Mailboxes
---------

Loop terms that cross stages go through per-channel mailbox registers with one writer and one reader.

.. list-table::
   :header-rows: 1

   * - Mailbox
     - Writer
     - Reader
     - Rule
   * - Timing error
     - timing loop filter
     - timing NCO
     - The integrator (frequency term) is overwritten. Proportional terms are summed with a count, and the NCO applies the sum once as a phase step, limited so that the total advance per input sample stays between 0 and 1 and the remainder is carried. It reads and clears the sum, and a clear and an add in one cycle keep the add.
   * - Carrier frequency
     - phase loop at the equalizer output
     - derotator frequency integrator
     - the part of the phase loop's frequency term to be moved to the front, summed with a count, read and cleared by the derotator at the slot's first token, and a clear and an add in one cycle keep the add
   * - Loop controls
     - acquisition sequencer
     - stages
     - gear, equalizer mode and loop enables, sampled at the slot boundary
   * - Lock metrics
     - stages
     - register file
     - per-slot figures posted at the last beat

Modes
-----

Mode registers are staged. A software enable or restart copies them into the channel's active mode, which every stage reads. An automatic restart keeps the active mode, so reconfiguration of one channel is atomic and never half-applied.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Macro
   * - Input FIFOs
     - 8 x 64 x 24 bits
     - register file with write mask
   * - Stage contexts
     - one RAM per stage
     - flip-flops up to 4,096 bits, macros above
   * - Deinterleaver
     - 8 x 1,122 bytes
     - single-port SRAM
   * - Packet store
     - 8 x 4 x 204 bytes
     - single-port SRAM, 4 bytes per word
   * - Constellation maps
     - 8 x 256 x 8 bits
     - four ``fakeram_512x8``, two channels each
   * - Loaded SRRC sets
     - 8 x 21 x 16 bits
     - kept beside the matched filter's context

Every RAM sits behind ``dh_ram_sp`` or ``dh_ram_1r1w``. The ASAP7 macros have no write mask, so a partial write is a read-modify-write. The simulation models of the macros are the project's own (``rtl/ram/models``).
