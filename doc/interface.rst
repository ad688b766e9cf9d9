Interface
=========

The block takes eight complex-baseband DVB-C channels on one AXI4-Stream input and returns one MPEG transport stream per channel on one AXI4-Stream output. Software controls it over APB4 and sees one interrupt. Everything runs on one clock (384 MHz in the reference flow) with one synchronous, active-low reset.

``NUM_CHANNELS`` is a parameter, a power of two from 2 to 8, and ``CH_W`` is its base-2 logarithm. This document describes the 8-channel build. A smaller build behaves the same with fewer channels, and its input cadence scales with it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_s_tvalid``
     - in
     - 1
     - sample input valid
   * - ``o_s_tready``
     - out
     - 1
     - sample input ready, high whenever the block is out of reset
   * - ``i_s_tdata``
     - in
     - 32
     - I in bits 11:0 and Q in bits 27:16, two's complement, other bits ignored
   * - ``i_s_tdest``
     - in
     - ``CH_W``
     - channel of the sample
   * - ``o_m_tvalid``
     - out
     - 1
     - transport stream output valid
   * - ``i_m_tready``
     - in
     - 1
     - transport stream output ready
   * - ``o_m_tdata``
     - out
     - 8
     - one byte of a transport stream packet
   * - ``o_m_tlast``
     - out
     - 1
     - last (188th) byte of a packet
   * - ``o_m_tdest``
     - out
     - ``CH_W``
     - channel of the packet
   * - ``o_m_tuser``
     - out
     - 1
     - transport error flag, high on every byte of an uncorrectable packet
   * - ``i_credit_valid``
     - in
     - 1
     - returns one packet of output credit
   * - ``i_credit_chan``
     - in
     - ``CH_W``
     - channel of the returned credit
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 16
     - APB4 byte address, bits 1:0 ignored
   * - ``i_pwdata``, ``o_prdata``
     - in, out
     - 32
     - APB4 data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1
     - APB4 response
   * - ``o_irq``
     - out
     - 1
     - level interrupt

The AXI4-Stream ports follow the usual rules: a transfer happens in a cycle with valid and ready both high, and a source holds its data stable while valid is high and ready low.

Input signal
------------

Each channel carries a DVB-C signal framed as in EN 300 429: 188-byte transport packets randomized in groups of eight, RS(204,188) coded, convolutionally interleaved (I = 12, M = 17), cut into m-bit symbols (m = 4 to 8 for 16- to 256-QAM) and mapped with differential coding of the two most significant bits. The constellation tables are loaded by software. The block claims a bit-exact standard mapping for 16-QAM only. The mapping and the team's tables for the other orders are given in the demapper note (``units/demap.rst``).

An upstream channelizer delivers each channel as 12-bit I/Q at 16 Msps. The channel occupies at most 6.92 MBaud x 1.15 = 7.96 MHz at roll-off 0.15.

Sample input
------------

``o_s_tready`` is high in every cycle outside reset, so the input never stalls. A transfer is accepted and then dropped, and counted in the channel's input-drop counter with the ``IN_DROP`` status bit, when:

- its channel is disabled or restarting,
- its channel's FIFO is full,
- ``i_s_tdest`` is not below ``NUM_CHANNELS`` (counted against channel ``i_s_tdest mod NUM_CHANNELS``; only non-power-of-two builds can meet this, which the parameter excludes, so it cannot occur).

Each channel has a 64-sample FIFO. The datapath serves the channels in fixed slots of 48 cycles, channel k in slot k, and a frame of ``NUM_CHANNELS`` slots. A channel's slot takes 16 samples from its FIFO, one every 3 cycles. After an enable or restart a channel takes nothing until it holds at least 32 samples (the watermark) at the start of one of its slots. From then on every slot takes 16.

The source must keep each channel to a cadence of one sample every 3 x ``NUM_CHANNELS`` cycles on average (every 24 cycles at 8 channels, which is 16 Msps at 384 MHz), running at most 8 samples ahead of or behind that cadence. Within the bound no sample is dropped and none is repeated. Beyond it:

- An overflow is a sample arriving at a full FIFO. It is dropped and counted as an input drop. The first overflow of an episode also counts one FIFO error, and at the channel's next slot start its oldest samples are discarded until 32 remain (33 when the level is odd), which ends the episode.
- An underflow is a running channel that holds fewer than 16 samples at the start of its slot. The slot takes nothing and the channel waits for the watermark again, as after a start. It is counted as a FIFO error.

Both raise the ``FIFO_ERR`` status bit. Every sample that is taken enters the demodulator in order. The scheduler note (``units/sched.rst``) gives the cycle-exact timing.

Channel modes
-------------

Each channel has a staged mode (QAM order, decimation D, interpolator ratio, roll-off set, spectral inversion, linear or decision-feedback equalization) that takes effect only when software enables or restarts the channel. Live settings (carrier frequency, frame-sync hysteresis, credit enable, loop controls, loop gains including both phase-loop gears, the frequency offload shift, equalizer steps and thresholds, loss-of-signal threshold and margin, frame timeout and MER window) take effect at once. The AGC setpoint is applied as the register map gives, at once at a channel start and in held steps on a running channel. The tuning settings reset to the values chosen for the stages, and software is not required to write them: MODE, RATIO, CTRL.ENABLE and the constellation table are enough to run a channel.

- The decimation D is 1, 2 or 4. Software picks it so that the interpolator sees 2 to 4.6 samples per symbol: D = 1 above 3.48 MBaud, D = 2 from 1.74 MBaud to 3.48 MBaud, D = 4 also accepted where its ratio is in range.
- The ratio is the interpolator's step in output intervals (T/2) per input sample, ``RATIO = round(2^24 x 2 x Rs x D / 16 MHz)``. The block never divides, so software computes it.
- A mode outside the range (reserved order code, D code 3, a ratio giving fewer than 2.05 or more than 4.6 samples per symbol) does not start the channel and sets ``CONFIG_ERR``.
- An automatic restart of acquisition keeps the active mode. Staged values written since the last software enable or restart are ignored until the next one, so a half-written retune is never applied by a loss of signal.

Transport stream output
-----------------------

Every packet leaves as 188 consecutive transfers with ``o_m_tdest`` constant and ``o_m_tlast`` on the 188th. Packets of different channels are never interleaved within a packet. The first byte is always 0x47, the inverted sync byte of a group start being restored. The descrambling of each packet depends only on its position within its eight-packet group, so a lost packet or a corrupted sync byte never affects later packets.

An uncorrectable packet leaves unchanged apart from descrambling and sync restoration, with the transport error indicator (bit 7 of the second byte) set and ``o_m_tuser`` high on all 188 transfers. Correctable packets leave corrected with ``o_m_tuser`` low.

Per channel, packets leave in the order they were transmitted, each at most once. A packet is lost only by a counted ring-full drop, by a restart of its channel, or at a loss of frame lock, when the packets still inside the deinterleaver are discarded. The first packet after frame lock and the exact drop rules are given in the back-end note (``units/backend.rst``).

The output serves the channels with a ready packet in round-robin order. A channel without output credit never blocks another channel.

Credit
------

Output credit is kept per channel in packets. ``i_credit_valid`` with ``i_credit_chan`` returns one packet of credit, and every packet started on the output uses one. Credit is required only for channels whose ``CREDIT.ENABLE`` bit is set. Credit counters are zero after a block reset, and the sink grants its free buffers once the reset has ended. A channel without credit keeps decoding into its four-packet ring, and when the ring is full its newest packet is dropped and counted.

Registers and interrupt
-----------------------

The register map is in ``registers.rst`` and the C header ``sw/dh_demod_regs.h``. Unmapped addresses and refused accesses complete with ``o_pslverr`` high and no side effect, apart from a table write cut off by a reset (Reset). ``o_irq`` is high while any channel has a sticky status bit set whose interrupt enable is set, one cycle after the bit is set. The sticky bits include every lock gained and lost, each automatic restart and the end of a capture.

Each channel's MER is measured over windows of 2^N symbols and posted to its MER register at the end of each window. The constellation capture stores 4,096 slicer inputs of one channel and is read through the window at 0x8000 once it is done. A counter snapshot includes an event when it comes at least the delay given for that counter in ``registers.rst`` after the event.

Reset
-----

The block has one clock domain and one reset. While ``i_rst_n`` is low, and in the cycle it rises, the block takes no transfer: ``o_s_tready`` and ``o_pready`` are low and ``o_m_tvalid`` is low. From the next cycle on every port works.

An APB transfer that the reset cuts off, or whose setup phase falls in the reset, completes in the second cycle in which ``i_rst_n`` is high, with ``o_pslverr`` high and ``o_prdata`` zero. It has no side effect, except that a cut-off map or SRRC write may already have reached its table.

``i_rst_n`` must be low for at least one rising clock edge. A reset of one cycle resets every register, and ``test-tb-reset-short`` runs it in mid-traffic.

A block reset in mid-traffic:

- abandons a packet open on the output. Its remaining bytes are never sent, and the packet has no TLAST. The sink shares the reset and discards the partial packet.
- clears every channel's state, FIFO, counters, status and credit, and returns all registers to their reset values, so every channel is disabled.
- loses nothing else that software needs, because there is nothing else.

Channel restart
---------------

A channel restarts when software sets its ``ENABLE`` bit or writes its ``RESTART`` bit, or when the acquisition sequencer restarts it automatically (loss of signal, an acquisition step past its time limit, or frame lock lost for the frame timeout) while ``LOOPCTL.OVERRIDE`` is clear. An automatic restart keeps the active mode. A restart of channel c:

- flushes channel c's input FIFO and makes it wait for the watermark again,
- gives every stage a fresh context for channel c,
- discards channel c's queued packets, but completes a packet that has already started on the output,
- leaves the other channels untouched. Their samples, packets, counters and timing are the same as without the restart.

A loss of signal restarts a channel once. The channel then waits in its AGC step with ``LOCK.LOS`` set and its time limit stopped, makes no further automatic restart while the signal stays absent, and acquires in its active mode when the power returns. The sequencer note (``units/seq.rst``) gives the loss-of-signal rules and the gain margin.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same cycle
     - Outcome
   * - APB write-one-to-clear of a status bit and a hardware event setting it
     - the bit stays set
   * - APB write to a live register and the hardware reading it
     - the hardware sees the old value in that cycle and the new one from the next
   * - counter snapshot and an increment of the same counter
     - the snapshot holds the value before the increment, and the increment lands in the counter
   * - table write and a datapath read of the same table
     - cannot meet: a table is writable only while its channel is not running (``ACTIVE_MODE.RUNNING`` clear), and a running channel's table write gets PSLVERR
   * - APB table access and the datapath's use of the table RAM
     - the APB access waits (``o_pready`` low) for a free cycle, at most the bound given in ``registers.rst``
   * - credit return and a packet start on the same channel
     - both take effect, so the count is unchanged
   * - two credit returns for one channel
     - cannot meet, the port carries one per cycle
   * - capture read and capture write
     - a capture-window read while a capture is armed or runs gets PSLVERR
   * - software enable or restart and an automatic restart of the same channel
     - one restart, with the software's staged mode
   * - software stop (``ENABLE`` cleared, or a start with an invalid mode) and an automatic restart of the same channel
     - no restart, the channel stops
   * - capture ``START`` and the end of the running capture
     - the new capture starts, and the old one still sets ``CAPTURE_DONE``
   * - register read and a hardware update of the same register (LOCK, MER, STATUS, capture status)
     - the read returns the value before the update
