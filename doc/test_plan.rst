Test plan
=========

The top-level testbench drives the whole block through its ports, with a C
reference model over DPI on both sides. The model transmits every channel
from its own packet source, and the testbench checks what comes out of the
block, and what passes between its stages, against what the model says
should.

Testbench
---------

The testbench (``dv/tb``) has one top, ``dh_tb``, with the eight-channel
build of ``dh_demod``. It runs in the simulator through ``sim_run`` and
builds and runs in Verilator with ``--binary --timing --assert``. Every run
uses a fixed seed, starts the registers of ``dh_demod`` from random values,
keeps assertions on and stops at a cycle watchdog.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Function
   * - Sample source
     - One AXI4-Stream master for all channels. Each channel's samples come
       from the model's transmitter at one sample every 3 x NUM_CHANNELS
       cycles on average, with TDEST the channel. An offset walks at random
       between plus and minus ``jitter`` samples, so the source runs ahead of
       and behind the cadence. The tests use a jitter of 6 samples, inside
       the interface bound of 8, which leaves two samples for the
       arbitration between channels at the single input port.
   * - Packet sink
     - Random TREADY, and per-channel credit. It grants four packets per
       channel after reset, one return per cycle from the first cycle after
       reset, and returns one credit per received packet after a random
       delay of 20 to 400 cycles. A packet started without credit, a TLAST
       off the 188th byte, or TUSER or TDEST changing inside a packet is an
       error.
   * - Scoreboard
     - Per channel. The packet counter that the source writes into bytes 4
       to 7 names each packet. The first packet of a channel must open an
       8-packet group, and every later one must be the next index, so a lost,
       repeated or reordered packet shows at once. Every byte is compared
       with the model's expected packet, and TUSER with the model's verdict.
   * - Software
     - C over DPI (``dv/tb/dh_tb_sw.c``). It includes ``sw/dh_demod_regs.h``
       and reaches the block only through the exported tasks ``apb_write``
       and ``apb_read``. Under Verilator, which cannot run a time-consuming
       exported task, the same C runs as a coroutine and the testbench
       performs each access it yields.
   * - Stage traces
     - Probes on the token wires of ``dh_demod`` feed each stage's input to
       the model's version of that stage and compare its output, channel by
       channel, in order. A token whose epoch is older than the model's is
       not compared. A trace that has no model for a stage, or sees no
       signal, fails.
   * - Port assertions
     - Output held while stalled, input ready outside reset, and input,
       APB and output idle from the first clock edge in reset through the
       cycle the reset rises.

Reference model
---------------

The model (``dv/model``) is written from the specification. The front end is
floating point where a unit note leaves the arithmetic open and bit-exact
where the note gives it. The back end is byte-exact.

- Transmitter: a 188-byte packet source per channel, randomizer, RS(204,188)
  encoder, I = 12, M = 17 interleaver, byte-to-symbol conversion, differential
  quadrant coding and the team's constellation tables, SRRC shaping at any
  symbol rate and roll-off, evaluated at each 16 Msps sampling instant.
- Channel: clock offset with drift, carrier offset and phase, complex
  echoes, AWGN at a given Es/N0 over the 16 Msps band, a 90-degree carrier
  slip from a given symbol, loss of signal, level steps, and the
  channelizer's 8 MHz slot filter and 12-bit quantizer.
- Stages: the decimator, AGC, derotator and matched filter bit-exact from
  their notes, and an interpolator reference that takes the band-limited
  value of its input at each wrap of a modulo-1 counter.
- Back end: demapper with differential decoding, frame sync, deinterleaver,
  RS decoder, descrambler, sync restoration and the error flag.

``dv/scripts`` holds the Python helpers: ``rs_check.py`` checks the model's
codewords with reedsolo, ``srrc_set.py`` makes SRRC coefficient sets with
SciPy, and ``qam_ser.py`` gives the theoretical symbol error rate of each
order.

Runs
----

Each run is a make target in ``TOP_TESTS``. The symbol and sample counts are
from the logs, and the wall times from one run on an otherwise idle machine.

.. list-table::
   :header-rows: 1
   :widths: 17 43 22 10

   * - Target
     - Checks
     - Length
     - Wall time
   * - ``test-tb-model``
     - RS round trips with 0 to 9 errors, the first PRBS bytes (03 F6 08 34),
       the built-in matched-filter set (centre 17,025, sum 32,767) against
       SciPy, transmitter to back end over hard decisions for every order
       with packets of 8 and 9 byte errors, a floating-point chain of
       transmitter, interpolator and matched filter at 44 dB MER, then 50
       codewords against reedsolo
     - 64 packets per order
     - 5 s
   * - ``test-tb-trace``
     - Stage traces on all eight channels (orders, rates and D of 1, 2 and 4
       mixed, spectral inversion on channel 3, the SciPy set for roll-off
       0.25 on channels 6 and 7, open-loop carrier words of both signs):
       decimator, AGC, derotator and matched filter bit-exact, every
       decision through the demapper
     - 153,000 cycles, 50,000 input samples, 14,000 decisions
     - 5 s
   * - ``test-tb-mode``
     - All channels at 256-QAM, then channel 3 stopped and restarted at
       64-QAM, D = 2, 3 MBaud, loaded set and inverted spectrum. A map write
       to the running channel must get PSLVERR and change nothing. All
       traces stay exact on all channels, and no channel counts an input
       drop or FIFO error.
     - 204,000 cycles, 67,000 input samples, 28,000 decisions
     - 5 s
   * - ``test-tb-one``
     - Channel 0, 64-QAM at 6.92 MBaud, loops open, through the real
       scheduler to the output: 17 packets checked byte for byte, counters
       read back against the model, and all traces
     - at most 3,000,000 cycles
     - not measured yet
   * - ``test-tb-all``
     - All eight channels with the orders, rates and D of the trace run,
       every packet checked, counters against the model
     - at most 6,000,000 cycles
     - not measured yet
   * - ``test-tb-verilator``
     - The testbench built in Verilator and the trace run for 20,000 cycles
     - 20,000 cycles
     - 90 s, nearly all of it the build

Open-loop alignment
-------------------

With LOOPCTL zero the symbol instants depend only on the start phase of the
interpolator and on the stage delays, counted from the first sample a channel
takes after its start. The software places the transmitter so that a symbol
centre falls on every on-time interpolant. Decimator output k is centred on
input sample D x k minus 0, 10 or 40 for D of 1, 2 and 4. The matched
filter keeps each sample's kind, and the equalizer's fresh centre tap passes
the on-time sample through unchanged, so neither moves the instants. The AGC
setpoint is the order's mean energy in level units times 256, which puts the
points at odd multiples of 512 at the slicer.

Cover points
------------

The runs above reach these cases. None is collected as a covergroup yet.

- D of 1, 2 and 4, all five orders, built-in and loaded filter sets,
  spectral inversion, carrier words of both signs
- a channel stopped and restarted with a new mode while seven run
- a table write to a running channel
- source running ahead of and behind the cadence within the bound
- output backpressure and credit returned in the first cycle after reset

Known issues
------------

- ``test-tb-one`` and ``test-tb-all`` cannot be aligned until the
  interpolator's start phase is specified. The software fails the run with
  that message rather than guess it.
- There is no interpolator trace yet, for the same reason.
