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
build of ``dh_demod``. The wrapper ``dh_tb_two`` (file list ``tb_two.f``)
instantiates it with ``NUM_CHANNELS`` = 2. It runs in the simulator through
``sim_run`` and builds and runs in Verilator with ``--binary --timing
--assert``. Every run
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
       between plus and minus a jitter, so the source runs ahead of and
       behind the cadence. The jitter is 6 samples, inside the interface
       bound of 8 with two samples left for the arbitration between channels
       at the single input port, except where a run says otherwise. It can
       send one beat with zero data in the first cycle after a block reset.
   * - Packet sink
     - Random TREADY (70 to 100% of cycles), and per-channel credit. It
       grants four packets per channel from the first cycle after reset, one
       return per cycle, and returns one credit per received packet after a
       random delay of 20 to 400 cycles. A packet started without credit, a
       TLAST off the 188th byte, or TUSER or TDEST changing inside a packet
       is an error. A packet open at a block reset is discarded and counted.
       For the reset run the sink can also return a credit in the cycle the
       reset rises, which it does not count as granted.
   * - Scoreboard
     - Per channel. The packet counter that the source writes into bytes 4
       to 7 names each packet. The first packet of a channel must open an
       8-packet group and every later one must be the next index, so a lost,
       repeated or reordered packet shows at once. A packet with TUSER low
       must equal the transmitted packet byte for byte. With the back-end
       trace on, every packet must also equal, with its TUSER, what the
       model's RS decoder and descrambler make of the design's own
       deinterleaver bytes, which decides the outcome when symbol errors
       reach the decoder. Gaps are allowed only where credit is held, and
       there they must equal the ring drops counted by the block. In the
       frame-loss run one channel may lose packets uncounted at a loss of
       frame lock, and the first clean packet after each loss must open a
       group. A software restart starts the channel's stream afresh.
   * - Software
     - C over DPI (``dv/tb/dh_tb_sw.c``). It includes ``sw/dh_demod_regs.h``
       and reaches the block only through the exported tasks ``apb_write``
       and ``apb_read``. Under Verilator, which cannot run a time-consuming
       exported task, the same C runs as a coroutine and the testbench
       performs each access it yields, the timed accesses of the register
       runs included. The APB requester sets the bus after a rising edge and
       puts it on the ports at the falling edge, so the block never samples
       a port in the timestep that it changes. At the end of a run the software takes
       a snapshot of each channel's counters and compares them with the
       sink and the model. The software can set the PSTRB of its writes.
   * - Stage traces
     - Probes on the token wires of ``dh_demod`` feed each stage's input to
       the model's version of that stage and compare its output, channel by
       channel, in order. A token of an older epoch than the model's is not
       compared. A trace that has no model for a stage, or sees no signal,
       fails. The demapper trace sets the model's previous quadrant to 0 at
       every restart pulse (``chan_restart``), as the demapper note
       specifies, so decisions still in flight from before the restart are
       decoded against the first quadrant.
   * - Equalizer trace
     - In the open-loop runs the equalizer holds its fresh taps, so the
       slicer input of each symbol must be the on-time filter output eight
       symbols earlier, and its decision must follow the slicer rule of the
       order, including the corner rule of 32- and 128-QAM.
   * - Measurements
     - Decision-directed MER at the slicer input per channel, and symbol
       errors against the transmitter. With fresh equalizer taps decision d
       of a channel carries transmitted symbol d - 20.
   * - Port assertions
     - Output held while stalled, input ready outside reset, and input,
       APB and output idle from the second clock edge in reset through the
       cycle the reset rises.

Reference model
---------------

The model (``dv/model``) is written from the specification. The decimator,
AGC, derotator and matched filter are bit-exact from their notes, the
interpolator is a floating-point reference, and the back end is byte-exact.

- Transmitter: a 188-byte packet source per channel, randomizer, RS(204,188)
  encoder, I = 12, M = 17 interleaver (started with random bytes),
  byte-to-symbol conversion, differential quadrant coding and the team's
  constellation tables, SRRC shaping at any symbol rate and roll-off,
  evaluated at each 16 Msps sampling instant. The pulse spans 12 symbols
  either side up to 256-QAM and 32 at 1024-QAM. It can force a number of byte
  errors into chosen packets, replace the sync byte of chosen packets, and
  start from any packet index, so at any position of the 8-packet group. It
  can also send up to 24 random bits ahead of the first byte, which places
  the first sync byte at any bit of a symbol.
- Channel: clock offset with drift, carrier offset and phase, complex
  echoes, AWGN at a given Es/N0 over the 16 Msps band, a 90-degree carrier
  slip from a given symbol, loss of signal, level steps, and the
  channelizer's 8 MHz slot filter and 12-bit quantizer. The runs below turn
  the slot filter off, because its delay would move the open-loop timing.
- Stages: the interpolator reference takes the band-limited value of its
  input (Kaiser-windowed sinc, 48 taps) at each documented output position.
- Slicer: the nearest point of the order on the level grid, with the corner
  rule of 32- and 128-QAM. Only the model's own checks use it.
- Back end: demapper with differential decoding, frame sync with its
  search, verify and flywheel rules, deinterleaver with priming, RS decoder,
  descrambler, sync restoration and the error flag. The frame sync reports
  the group position of the sync byte at which it declared lock, which it
  knows once the first group start after the lock leaves. Its hysteresis can
  be changed for a running channel.

The model also covers 1024-QAM (order code 5), which the design does not
carry yet: 10-bit symbols, 32 levels per rail, the test table of the
demapper note, and a frame sync that closes two bytes in one symbol where
the byte ends fall so. Against the model before the addition, the lower
orders gave the same 200,000 samples with noise, symbols and decoded bits
per order.

``dv/scripts`` holds the Python helpers: ``rs_check.py`` checks the model's
codewords with reedsolo, ``srrc_set.py`` makes SRRC coefficient sets with
SciPy, and ``qam_ser.py`` gives the theoretical symbol error rate of each
order and the Es/N0 for a given rate. It puts 1e-3 at 36.14 dB Es/N0 for
1024-QAM, which rounds to the 36.1 dB of the 1024-QAM SER target.

Open-loop alignment
-------------------

With LOOPCTL zero the symbol instants depend only on the start phase of the
interpolator and on the stage delays, counted from the first sample a channel
takes after its start. The software places the transmitter so that a symbol
centre falls on every on-time interpolant:

- decimator output k is centred on input sample D x k minus 0, 10 or 40 for
  D of 1, 2 and 4;
- interpolant k sits at decimated position k x 2^24 / RATIO - 1 and is on
  time for even k;
- the matched filter keeps each sample's kind, and the equalizer's fresh
  centre tap passes the on-time sample through, so neither moves the
  instants;
- the RATIO is rounded first and the transmitter runs at the symbol rate
  that the rounded RATIO gives exactly, so the timing does not drift.

The AGC setpoint is the order's mean energy in level units times 256
(2,560, 5,120, 10,752, 20,992 and 43,520 for 16- to 256-QAM), which puts
the points at odd multiples of 512 at the slicer, and the AGC shift is 6.

Runs
----

Each run is a make target on a fixed seed, in ``TOP_TESTS`` unless its row
says that it runs outside CI. Lengths are
from the logs. Wall times are from one run alone. In CI the list runs in
parallel on 8 cores beside the proofs, after the mutants and before the
coverage runs, less the runs that "Runs outside CI" below moves to
``make test-long``. ``TEST_JOBS`` sets how many runs go at once (every
core by default).

A failing run passes ``make test`` as a known failure only in the way
``dv/known_failures.txt`` lists it. Under its target and reason the file
holds one regular expression per failure line that the run is known to
print (a simulator ``ERROR`` or ``FATAL``, a software ``SW ERROR``, or a
``FAIL`` verdict of a C bench), with the measured numbers left open. The
test runner ``dv/scripts/run_tests.py`` judges such a run as follows:

* It must reach its closing verdict (``TEST FAILED``, or ``FAILED: N
  settings`` of the equalizer model bench), so a build error, a crash or
  the watchdog fails it.
* Every failure line of its log must match a listed expression, and every
  listed expression must match at least once.
* A listed run without expressions fails.

Anything else fails ``make test`` with the reason. A listed run that passes
does not fail it, but the summary names it. Because ``tb_run`` prints only
the last 40 lines of a run's log, it prints the failure lines above them
first.

.. list-table::
   :header-rows: 1
   :widths: 17 45 24 9

   * - Target
     - Checks
     - Length
     - Wall time
   * - ``test-tb-model``
     - The model alone: RS round trips with 0 to 9 errors, the first PRBS
       bytes (03 F6 08 34), the built-in matched-filter set (centre 17,025,
       sum 32,767) against SciPy, transmitter to back end over hard
       decisions for every order with packets of 8 and 9 byte errors, a
       floating-point chain at 44 dB MER, and 50 codewords against reedsolo.
       At 1024-QAM: the test table is a bijection onto 0 to 255 with
       one-bit neighbours along both axes, and a noiseless loopback from
       the transmitter's samples through the float receiver (see
       ``test-tb-model-1024``) and the back end is bit-exact with the first
       sync byte at each bit 0 to 9 of a symbol, where some symbols must
       close two bytes. Decisions turned by 90 degrees from one symbol on
       must change the decoded bits of that symbol alone.
     - 64 packets per order, 200 per 1024-QAM alignment
     - 7 s
   * - ``test-tb-model-1024``
     - The model's float receiver at 1024-QAM (4 MBaud, so four samples
       per symbol and no interpolator, roll-off 0.15, a 385-tap matched
       filter, the slicer) in AWGN. Noiseless it must give no symbol
       error and more than 65 dB MER. At the theoretical Es/N0 of
       1e-3 and 0.4 dB either side, each point takes enough symbols for
       2,500 errors at theory and must count at least 2,000, and
       ``ser_judge.py --model`` requires the 95% interval of each point's
       distance from theory to lie inside 0.1 dB. It also checks that
       theory reaches 1e-3 at 36.1 dB, the figure of the 1024-QAM SER
       target.
     - 8.6 million symbols
     - 46 s of CPU, 38 to 110 s on the loaded machine
   * - ``test-tb-trace``
     - Stage traces on all eight channels with orders, rates and D of 1, 2
       and 4 mixed, spectral inversion on channel 3 and open-loop carrier
       words of both signs. Every channel uses the built-in filter set. Decimator, AGC, derotator and matched filter bit-exact,
       interpolator within -40 dB of the reference, the held equalizer's
       slicer input and decision on every symbol, every decision through
       the demapper, frame sync and deinterleaver byte for byte.
     - 153,000 cycles, 14,000 decisions
     - 5 s
   * - ``test-tb-mode``
     - All channels at 256-QAM, then channel 3 stopped and restarted at
       64-QAM, D = 2, 3 MBaud, loaded set and inverted spectrum. A map write
       to the running channel must get PSLVERR and change nothing. Every
       trace stays exact on every channel, and no channel counts an input
       drop or FIFO error.
     - 204,000 cycles, 28,000 decisions
     - 6 s
   * - ``test-tb-cadence``
     - Channel 5's source up to 40 samples off the cadence, then back inside
       the bound. FIFO errors and FIFO_ERR on channel 5 only, none after its
       return, status cleared by W1C, all bit-exact traces exact.
     - 303,000 cycles, 28,000 decisions
     - 6 s
   * - ``test-tb-reset``
     - Block reset in mid-traffic, an APB read of ID whose setup phase is
       the first cycle after reset, every channel register and counter back
       at reset, then all channels started again with every trace exact.
     - 187,000 cycles, 17,000 decisions
     - 5 s
   * - ``test-tb-reset-short``
     - As ``test-tb-reset``, with the reset low at one clock edge, the
       shortest that the interface allows
     - 187,000 cycles, 17,000 decisions
     - 10 s
   * - ``test-tb-reset-sweep``
     - As ``test-tb-reset-short`` without the stage traces, with the reset
       at 48 offsets one cycle apart, so that it meets every phase of a
       slot at every stage. Outside CI.
     - 48 runs of about 187,000 cycles
     - 21 min with ``make -j2``
   * - ``test-tb-regs``
     - Every register with a defined reset value (all but MAP and SRRC) read
       after the first reset and again 400 cycles later with every channel
       disabled. The reset values of PHASE_GAIN_WIDE, PHASE_GAIN_NARROW,
       PHASE_OFFLOAD and LOS_MARGIN are typed in from the register map and
       the equalizer note, not taken from the header. STATUS of every channel is read first. Counters read zero
       before and after a SNAPSHOT, IRQ_SUMMARY and o_irq are low. The same
       after a block reset in mid-traffic on all eight channels. Then beats
       sent to disabled channel 2 give input drops that the source counts.
       Two snapshots without CLEAR must read the running total, a CLEAR with
       PSTRB of 0x1, 0x5 or 0xD must clear nothing, and a CLEAR with PSTRB
       of 0x3 or 0xF must latch the total and restart the live counter from
       zero. Over 48 CLEARs taken while beats arrive, the latched values and
       what is left live must add up to the beats sent. No other counter or
       channel may move.
     - 34,000 cycles, 2,100 APB accesses
     - 3 s
   * - ``test-tb-one``
     - Channel 0, 64-QAM at 6.92 MBaud, loops open, through the real
       scheduler to the output. Packet 30 carries exactly 8 byte errors and
       packet 41 nine, and the carrier slips by 90 degrees at symbol 9,000.
       Every packet checked, counters against the model, all traces.
     - 1,160,000 cycles, 21,000 decisions, 41 packets
     - 12 s
   * - ``test-tb-all``
     - All eight channels with the orders, rates and D of the trace run,
       every packet checked, counters against the model, all traces
     - 1,840,000 cycles, 174,000 decisions, 366 packets
     - 25 s
   * - ``test-tb-credit``
     - As ``test-tb-all``, with channel 2's credit held for 300,000 cycles
       once it has sent 5 packets. RING_DROP set, every missing packet a
       counted ring drop, the rest in order and correctly descrambled, no
       loss on any other channel.
     - 1,670,000 cycles, 158,000 decisions, 304 packets
     - 17 s
   * - ``test-tb-step``
     - Channels 0 to 3 step up by 20 dB at input sample 20,000 and back at
       36,000, from -32 dBFS. AGC and all other traces exact through the
       steps, every packet against the model's decoder.
     - 1,200,000 cycles, 114,000 decisions, 155 packets
     - 16 s
   * - ``test-tb-derot-sat``
     - Every channel at -32 dBFS with the plans and open-loop carrier words
       of both signs of the trace run, and a 20 dB step up at input sample
       1,500 and back down at 3,000. The AGC output clips for a window after
       the step up, and the carrier rotation takes the clipped samples past
       full scale at the derotator. Decimator, AGC, derotator and matched
       filter traces bit-exact. Derotator outputs at -32,768 and at 32,767
       must both occur, or the run fails. The interpolator trace is off,
       because the floating-point reference assumes a band-limited input.
       With the clipped input it was 23 to 33 dB off the design on seven
       channels in a run with that trace on, so the interpolator output is
       not checked in this run.
     - 123,000 cycles, 80 derotator outputs at a limit
     - 4 s
   * - ``test-tb-mer``
     - Noiseless 256-QAM at 6.92 MBaud on all channels, loops open: MER at
       the slicer must reach the 38 dB target on every channel
     - 1,500,000 cycles, 216,000 decisions (27,000 per channel, the first
       3,000 left out)
     - 16 s
   * - ``test-tb-ser``
     - 64-QAM on channels 0 to 3 and 256-QAM on 4 to 7 at the Es/N0 that
       SciPy gives for an SER of 1e-3 plus 0.5 dB (24.47 and 30.58 dB),
       loops open. The symbol errors of each order are pooled over its four
       channels, and ``dv/scripts/ser_judge.py`` gives the SER with its 95%
       (Clopper-Pearson) interval and the loss against theory that it
       implies. The run passes when theory expects at least 100 errors per
       order over the symbols counted and each order's interval lies below
       1e-3. An interval that contains 1e-3 decides nothing and fails.
     - 4,000,000 cycles, 69,000 symbols per channel, 276,000 per order
     - 44 s
   * - ``test-tb-closed``
     - 256-QAM at 6.92 MBaud on all channels, transmitter clock +4,000 ppm,
       carrier offset 10% of the symbol rate, software writing only the
       map, MODE, RATIO and CTRL. The rules are those of the blind
       acquisition runs below.
     - 3,000,000 cycles, 54,000 symbols per channel
     - 1 to 3 min
   * - ``test-tb-group``
     - Frame lock at each of the eight group positions, one per channel, on
       64-QAM at 6.92 MBaud with credit. A channel whose lock position
       another channel already holds is restarted with the same transmitter
       and FSYNC.HITS raised to move its lock to a missing position, before
       any of its packets leaves. Every position must be held, every packet
       from the first one out must open a group and descramble right,
       LOCK.FRAME set, counters against the model, all traces.
     - 1,664,000 cycles, 239,000 decisions, 474 packets, 4 restarts
     - 26 s
   * - ``test-tb-sync``
     - 64-QAM at 6.92 MBaud on all channels. After the output has started,
       source packet 64 arrives with its 0xB8 as 0xB9, packet 72 with its
       0xB8 as 0x47 and packet 83 with its 0x47 as 0xB8. Every packet of
       those groups and after must descramble right, each corrupted byte
       counts as a corrected byte against the model, no FRAME_LOCK_FALL.
     - 1,584,000 cycles, 228,000 decisions, 528 packets
     - 26 s
   * - ``test-tb-reset-packet``
     - Block reset while the sink holds a packet with at least 150 bytes to
       go. A credit return for channel 0 in the cycle the reset rises, then
       in the first cycle after it the sink's grant, a beat for disabled
       channel 5 and the access phase of an ID read. The packet must end
       without TLAST, the beat must count one input drop with IN_DROP, and
       after all channels start again channel 0's credit is held for
       900,000 cycles, so the block may start only the four granted packets
       and its ring drops must match the gaps. Every packet checked,
       counters against the model, all traces.
     - 1,687,000 cycles, 242,000 decisions, 266 packets
     - 29 s
   * - ``test-tb-loss``
     - 64-QAM at 6.92 MBaud on all channels, loss of signal on channel 2
       for 4,000 input samples from sample 30,000. LOCK.FRAME must clear and
       FRAME_LOCK_FALL set (and clear by W1C), lock must return, and the
       packets after it must be in order from a group start with one place
       of loss. Channel 5 keeps its signal but source packets 60 to 62
       carry 0x00 for their sync bytes, so its lock falls at the third miss
       and must return on the live stream with the same checks. No other
       channel may lose a packet or see FRAME_LOCK_FALL. Counters against the
       model, all traces but the interpolator's. CNT_DEINT_LOST of every
       channel must equal the packets that the model's deinterleaver, fed
       with the design's frame-sync bytes, holds at each loss of lock, 11
       per loss on the two channels (the back-end note's count for a primed
       channel), no more than the packets missing at the sink, and
       DEINT_LOST must be set exactly where it is not zero.
     - 1,560,000 cycles, 224,000 decisions, 439 packets (41 lost on
       channel 2, 37 on channel 5)
     - 23 s
   * - ``test-tb-coef``
     - As ``test-tb-trace`` with the SciPy set for roll-off 0.25 loaded on
       channel 6. Halfway, a software RESTART of channel 6 without writing
       SRRC again. ROLLOFF_LOADED stays in ACTIVE_MODE, the 21 words read
       back, and the matched-filter trace of channel 6 stays exact on the
       loaded set after the restart.
     - 204,000 cycles, 19,000 decisions
     - 5 s
   * - ``test-tb-staged``
     - 64-QAM at 6.92 MBaud on all channels. MODE and RATIO of channel 3 are
       written with D = 2, 3 MBaud and inverted spectrum while it runs. They
       read back, but ACTIVE_MODE and ACTIVE_RATIO, the traces and the
       packets stay those of the running mode for 8 more packets. The
       source then stops, the queued packets leave, and a RESTART applies
       the staged mode, after which a new stream (from packet 4,096) must be
       right. The stop counts exactly one FIFO underflow.
     - 2,194,000 cycles, 301,000 decisions, 779 packets
     - 33 s
   * - ``test-tb-backpressure``
     - As ``test-tb-all`` with TREADY high in 15% of cycles and credit on
       every channel, no packet lost
     - 1,844,000 cycles, 174,000 decisions, 380 packets
     - 19 s
   * - ``test-tb-saturate``
     - As ``test-tb-all`` with TREADY high in 5% of cycles, below the output
       rate of the eight streams. Every missing packet must be a counted
       ring drop, and the rest in order. The output then runs free until
       every channel has delivered two more packets, so that the last drops
       show at the sink.
     - 1,924,000 cycles, 182,000 decisions, 351 packets, 49 ring drops on
       five channels
     - 18 s
   * - ``test-tb-restart-packet``
     - 64-QAM at 6.92 MBaud on all channels, TREADY high in 12% of cycles.
       Channel 4's credit is held for 150,000 cycles so that its ring fills,
       and once it returns, a software RESTART is written while the first
       packet that opens has at least 150 bytes to go. That packet must end
       with TLAST, none of the packets queued behind it may leave, and the
       new stream (from source packet 4,096) must be right. Ring drops
       before the restart are counted against the CNT_RING_DROPS read then.
     - 1,516,000 cycles, 218,000 decisions, 495 packets. The model held 5
       packets of channel 4 at the restart, 3 of them ring drops.
     - 20 s
   * - ``test-tb-two``
     - ``test-tb-all`` on the two-channel build (channels 0 and 1 of its
       plans) with CONFIG.NUM_CHANNELS of 2 and all traces
     - 321,000 cycles, 40,000 decisions, 95 packets
     - 7 s
   * - ``test-tb-verilator``
     - The testbench built in Verilator and the trace run for 20,000 cycles
     - 20,000 cycles
     - 90 s, nearly all of it the build

Results
-------

The results are from the model with the AGC's tracking-window loop, which
the RTL also has, and every target in ``TOP_TESTS`` run in parallel. They
give an earlier build, before the mends of the equalizer hand-over, the
feedback, the level detector and the AGC, except the closed-loop row.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Target
     - Result
     - Figures
   * - ``test-tb-mer``
     - pass
     - MER 38.9 to 43.5 dB against the target of 38 dB
   * - ``test-tb-ser``
     - pass
     - 64-QAM: 131 errors in 276,440 symbols, SER 4.74e-4 (95% interval
       3.96e-4 to 5.62e-4), theory 4.61e-4, a loss of +0.02 dB (-0.09 to
       +0.12 dB). 256-QAM: 187 errors in 276,322 symbols, SER 6.77e-4
       (5.83e-4 to 7.81e-4), theory 4.57e-4, a loss of +0.24 dB (+0.15 to
       +0.34 dB). Both intervals lie below 1e-3. Per channel, 64-QAM gave
       4.2e-4 to 5.8e-4 and 256-QAM 5.8e-4 to 8.0e-4. The 256-QAM loss
       matches a noise floor near 43 dB at the slicer: the same chain gave
       41.4 to 43.6 dB noiseless once the AGC's gain error was taken out
       (a run not kept), and the gain error of the SER run itself (0.5% at
       most) moves its MER by 0.01 dB at most. Part of that floor is the
       testbench's: the transmitter's pulse spans 12 symbols either side,
       which with the 41-tap matched filter leaves intersymbol interference
       45.8 dB below the signal (47.8 dB with an untruncated pulse), worth
       about 0.1 dB at 30.6 dB Es/N0. The rest was not placed in a unit.
   * - ``test-tb-closed``
     - pass
     - See the blind acquisition results below.
   * - ``test-tb-group``
     - pass
     - all eight positions after 4 restarts
   * - ``test-tb-loss``
     - pass
     - lock fell 38,066 cycles into the loss of signal, 41 packets lost in
       one place on channel 2, and 37 on channel 5 after three missed sync
       bytes. CNT_DEINT_LOST read 11 on both, as the model gave, and 0 on
       the others.
   * - ``test-tb-reset-packet``
     - pass
     - one packet abandoned, 17 ring drops on channel 0 under the held
       credit, all counted
   * - ``test-tb-model-1024``
     - pass
     - Noiseless: 100,000 symbols, MER 70.1 dB, no error. At 35.74 dB
       Es/N0: 2,505 errors in 1,413,979 symbols, SER 1.772e-3 (95%
       interval 1.703e-3 to 1.842e-3), theory 1.768e-3, +0.001 dB from
       theory (-0.027 to +0.030 dB). At 36.14 dB: 2,641 in 2,501,572,
       SER 1.056e-3 (1.016e-3 to 1.097e-3), theory 9.99e-4, +0.037 dB
       (+0.011 to +0.063 dB). At 36.54 dB: 2,570 in 4,660,278, SER
       5.515e-4 (5.304e-4 to 5.732e-4), theory 5.364e-4, +0.017 dB
       (-0.007 to +0.041 dB). Every interval lies inside 0.1 dB, but at
       36.14 dB theory lies just outside the point's interval. Probes that
       were not kept, at that point over the same 2,501,572 symbols, gave
       2,439 errors on another seed (2,500 expected), and 2,531 and 2,469
       on the two seeds with uniformly random symbols in place of the
       stream, so we read the point as chance on top of a small loss of
       the stream itself. The stream's symbols have a mean power about
       0.3% below the constellation's (679 to 680 against 682 over
       1,000,000 symbols on two seeds), and the noise is set from the
       constellation's, so the MER at each point is 0.02 dB below its
       Es/N0. With uniformly random symbols it is not.
   * - all others
     - pass
     -

Cover points
------------

The runs above reach these cases. The cover groups of ``make coverage``
(see Coverage below) count a part of them.

- D of 1, 2 and 4, all five orders, built-in and loaded filter sets,
  spectral inversion, carrier words of both signs
- a channel stopped and restarted with a new mode while seven run
- a table write to a running channel
- the source within the cadence bound, and far beyond it on one channel
- block reset in mid-traffic and an APB access in the first cycle after it
- SNAPSHOT with and without CLEAR, with PSTRB[1] low, and with an input drop
  arriving near the snapshot cycle
- derotator output at both 16-bit limits
- output backpressure, credit from the first cycle after reset, credit
  withheld until the ring drops packets
- packets with exactly 8 and 9 byte errors, a 90-degree carrier slip,
  20 dB level steps up and down
- AWGN at the 1e-3 operating point of 64- and 256-QAM
- frame lock at each of the eight group positions, and corrupted sync
  bytes of three kinds after the output has started
- block reset with a packet open on the output, with a credit return in the
  cycle the reset rises and the grant, an input beat and an APB access in
  the cycle after
- loss of signal until frame lock falls, three missed sync bytes on a live
  stream, and re-lock after each
- a software RESTART of a running channel on the loaded filter set, one
  that applies a staged mode, and one while a packet of the channel is open
  on the output with more queued behind it
- TREADY high in 15% of cycles with credit on every channel, and at 5%
  with ring drops on several channels at once
- the two-channel build
- in the equalizer bench, self-holds of the level detector toward a higher
  and a lower gain, reverts of a self-restore by a flagged hold and outside
  LMS, figure caps, leak steps at their bound and the narrow gear's entry
  from the averaged phase advance

With the loops closed the equalizer takes up the AGC's scale error. A
single-channel study of the closed-loop run (not committed as a target)
gave 41 to 42 dB whenever the carrier was acquired: with either the clock
offset or the carrier offset alone, and with both when the phase loop ran
from the start. With the phase loop held open during constant modulus, no
channel locked at both offsets. Which channels lock with both offsets
depends on their start, so the acquisition without a frequency detector is
not reliable.

Not covered
-----------

- The closed-loop run steps the loop controls from software, because the
  acquisition sequencer is not built. Drift and echoes, which the model can
  produce, are not run. Loss of signal is run with the loops open only.
- The automatic restart of review cases S3 and S4 belongs to the sequencer.
  ``test-tb-coef`` and ``test-tb-staged`` use a software RESTART instead,
  which reaches the same fresh contexts but not the sequencer's own path.
- No run uses the channelizer's slot filter.
- The two-channel build runs the all-channel run only.
- ``test-tb-group`` takes the lock position from the model's frame sync run
  on the design's symbols. The frame-sync trace makes the two agree byte for
  byte, but the position is not read from the design. If the restarts do
  not reach all eight positions within the run, it fails rather than
  passing with fewer.
- In ``test-tb-reset-packet`` STATUS.IN_DROP was set while a SNAPSHOT a few
  cycles later still held CNT_IN_DROPS at 0, and 100 cycles later it held 1.
  The specification gives no latency from an event to its counter, so the
  run checks the later value only.
- Re-lock on a live stream took 37 packets in ``test-tb-loss``, as the
  model's frame sync also gives. After a false candidate the search resumes
  after the checked byte, one packet later, so it advances by about one
  false candidate per packet and a true sync byte between the two is
  skipped. This follows the back-end note and is not counted as a failure.
- The scoreboard skips at most 48 packets of the model's stream for ring
  drops between two packets that the sink receives.
- Gaps are allowed only on channels whose credit is held or, in the
  saturated and restart-in-packet runs, on all channels. The scoreboard
  cannot place a packet that is both uncorrectable and after a ring drop.

Blind acquisition
-----------------

These runs leave every channel to the acquisition sequencer. The software
loads the constellation map, and the loaded SRRC set where a plan uses it,
and writes MODE, RATIO and CTRL.ENABLE. Every other register keeps its reset
value (tuning, AGC, CARRIER_FREQ, FSYNC, CREDIT and LOOPCTL with OVERRIDE
clear). The transmitter starts each channel at a symbol phase and a carrier
phase drawn from the run's seed, with the slot filter off. The scoreboard
checks every packet against the transmitted stream and the model's back
end, as in the other runs. The code is in ``dv/tb/dh_tb_sw_acq.c``.

A run takes its seed from the test name (``closed_loop@3`` runs seed 3, no
suffix runs seed 1). Seed 1 keeps the stimulus of the first runs. Every
further seed draws other packets, noise and start phases, and starts the
channels one after another with random gaps of up to 30,000 cycles, so
each channel meets the slot frame at its own phase. The seeds run as
separate targets, so they run in parallel. Every acquisition prints one
``ACQ-ROW`` line with its plan, its front-end time (start to the first read
of LOCK.EQ_DD, from the software start and from the start of the
acquisition that locked), its first packet, its automatic restarts and its
MER. ``make acq-table`` collects these lines from every run log into one
table with the worst case of each run.

A probe (``dh_tb_acq``) hands every decision, demapped symbol and restart
pulse to the software:

- MER at the slicer over a window of decisions, as in the MER measurement
  above.
- Placement of the symbol stream. 48 demapped symbols in a row must equal
  the transmitter's bits at one distance, searched over the last 6,000
  transmitted symbols. From then on every symbol is compared with the
  transmitted symbol at that distance, and 24 wrong symbols in a row start
  a new search. Because the two MSBs are differential, the comparison does
  not depend on the carrier quadrant. The decision points are compared with
  the transmitted points to find the quadrant that the carrier loop holds.
- Interpolator skips, counted as the interpolator's input samples minus its
  outputs.
- A timing truth. The scheduler hands the interpolator a fixed number of
  input samples per slot, so the count of its inputs says how many
  transmitted symbols have arrived. A locked channel gives one decision per
  symbol. The decisions less the symbols carried by the inputs form a
  sawtooth of up to one slot's worth of symbols, of which each read keeps
  the peak. Over the last 2,048 decisions a slip of more than 2 symbols
  (about 1,000 ppm) means that the timing is not locked. The slipping case
  of the interpolator note (False verdicts) is a slip of at least one whole
  symbol in each of the last four intervals of 2,048 decisions, which
  leaves every sub-window of the lock detector with a contrast near zero.
  On locked channels the slip stayed within 0.6 symbol.
- Restart pulses. Once no packet of a restarted channel is open at the sink
  (and at least 4,096 cycles after the pulse, so that bytes of the old epoch
  have drained), the model's back end drops the packets it still holds for
  the channel, because the block discards them.

The software reads LOCK and STATUS of every running channel every 2,000
cycles and clears the STATUS bits it has read, so the lock events show in
order to within one read (36 symbols at 6.92 MBaud). Lock time is counted in
transmitted symbols from the software start, or from the last restart pulse
in the loss-of-signal run, to the last byte of the channel's first packet at
the sink. A channel passes when:

- its first packet comes within 50,000 symbols;
- the MER at the slicer over the 4,096 decisions after the first packet is
  at least 38 dB, and so is the MER register's figure. Software waits for
  a window to end, reads MER_INFO back to back near the end of the next
  one, and reads MER once the new window is posted. That window must be a
  decision-directed one, and its MER must lie within 0.1 dB of the
  testbench's figure over the same decisions (the 2^N decisions up to the
  last one at least 7 cycles before the read that showed the post), both
  taken with the register's formula. The
  specification gives 38 dB for noiseless 256-QAM and no separate figure
  for the other orders, so 16- and 64-QAM are held to 38 dB as well;
- LOCK ends at 0x53F (every lock bit set, state TRACK);
- STATUS shows no FRAME_LOCK_FALL, TS_LOCK_FALL or AUTO_RESTART after the
  first packet;
- the lock events follow the sequencer document. LOCK.AGC rises first and
  LOCK.TS not before LOCK.FRAME. On the normal path (state FRAME seen)
  TIMING and CARRIER rise no later than the state PHASE is seen, and EQ_DD
  no later than state FRAME and frame lock. At every read TS needs FRAME,
  EQ_DD needs a state from PHASE on, and the state never goes back without
  AUTO_RESTART. A read with AUTO_RESTART must also show the falls of every
  lock bit that the read before it found set.
- LOCK.TS rises no earlier than the channel's own deinterleaver can send
  its first packet after frame lock. The frame sync sends bytes only from a
  confirmed group start, and the deinterleaver then takes 11 packets (2,244
  bytes, 2,244 x 8 / m symbols at m bits per symbol) before the first one
  leaves. A TS rise read less than that, less 16 symbols for the burst of
  one slot, after the last read that found LOCK.FRAME clear fails, and so
  does a TS rise when neither that read, the one before nor STATUS shows
  frame lock. A rise more than two reads early is always caught, which other
  channels' packets during the priming would give.

A 90-degree carrier slip is allowed this damage. The transmitter turns its
signal by +90 degrees from the slip symbol on. The differential coding of
the two MSBs confines the damage to the symbols whose filter spans straddle
the slip, so at most 48 symbols may be wrong, all within 48 symbols of the
slip. At 256-QAM a symbol is one byte, and the deinterleaver spreads 48
bytes over 12 packets with at most 4 errors each, so the decoder corrects
every packet. CNT_CORR_BYTES may grow by at most 48 over the slip. No packet
may be uncorrectable or missing, no restart may follow, STATUS may show no
FRAME_LOCK_FALL, TS_LOCK_FALL or RS_FAIL, and LOCK must still read 0x53F.
The stream must keep its placement, the decisions must move exactly one
quadrant on and stay there, and the MER over 4,096 decisions from 2,000
symbols after the slip must be at least 38 dB.

.. list-table::
   :header-rows: 1
   :widths: 17 50 24 9

   * - Target
     - Checks
     - Length
     - Wall time
   * - ``test-tb-closed``, ``-2`` to ``-8``
     - All eight channels at 256-QAM, 6.92 MBaud, roll-off 0.15,
       transmitter clock +4,000 ppm and carrier offset +10% of the symbol
       rate, seeds 1 to 8. Every channel as above.
     - at most 3,150,000 cycles (56,900 symbols per channel)
     - 25 to 45 s each
   * - ``test-tb-closed-mirror``, ``-2`` to ``-8``
     - The same at -4,000 ppm and -10%
     - at most 3,150,000 cycles
     - 25 to 45 s each
   * - ``test-tb-pullin``, ``-2``, ``-3``, ``-4``
     - Seeds 1 to 4. Channels 0 to 3 at 6.92 MBaud (D = 1): 256-QAM at
       +4,000 ppm and +12%, 256-QAM at -4,000 ppm and -12%, 64-QAM at
       -4,000 ppm and +12%, 16-QAM at +4,000 ppm and -12%. Channels 4 to 6
       at 1.74 MBaud (D = 2): 256-QAM at +4,000 ppm and -12%, 64-QAM at
       -4,000 ppm and +12%, 16-QAM at -4,000 ppm and -12%. Channel 7 at
       64-QAM, 6.92 MBaud, +2,000 ppm and -6%. Every channel as above.
     - at most 12,150,000 cycles (55,000 symbols at 1.74 MBaud)
     - up to 176 s
   * - ``test-tb-pullin-odd``, ``test-tb-pullin-odd-2`` to ``-4``
     - Seeds 1 to 4. 128-QAM and 32-QAM at the four corners of +-4,000 ppm
       and +-12%, two of each order at 6.92 MBaud (D = 1) and two at 1.74
       MBaud (D = 2). Every channel as above.
     - at most 12,150,000 cycles
     - up to 176 s
   * - ``test-tb-lockdet``, ``test-tb-lockdet-011``
     - Lock verdicts at roll-off 0.15 (built-in set) and 0.11 (loaded
       set), 256-QAM at 6.92 MBaud, +-4,000 ppm and +-10%. Channels 0 to 2
       are restarted by software at every LOCK.TS read, so each adds
       pull-ins. Channels 3 and 4 are held by LOOPCTL.OVERRIDE with the
       timing loop enabled at zero gain (TIMING_GAIN_ACQ = 0), so their
       strobes slip at the clock offset. Channels 5 to 7 acquire once and
       stay locked. Counted against the timing truth: LOCK.TIMING rises in
       the slipping case per slipping verdict interval (2,048 symbols with
       LOCK.TIMING clear) against the interpolator note's 2.3%, the
       acquisitions with such a rise against its 6.8%, and TIMING, CARRIER
       and EQ_DD falls while LOCK.TS is set per locked verdict interval
       against the note's false-unlock rate. Carrier and EQ_DD rises that
       fall again before LOCK.TS are counted as false locks per
       acquisition, and the carrier counts are judged against the
       derotator note (False verdicts) and the EQ_DD counts against the
       equalizer note (Lock detector). A count fails when its chance under
       the stated rate is below 1%, and a count without a stated rate
       fails. Each count is
       printed with the rate that a zero count would bound (3 over the
       sample, 95%).
     - 8,000,000 cycles (144,000 symbols per channel)
     - about 70 s each
   * - ``test-tb-lockdet-128``
     - The same counts at 128-QAM and roll-off 0.15 with the ring-weighted
       detector. In CI, and a known failure (``dv/known_failures.txt``).
     - 8,000,000 cycles
     - not measured
   * - ``test-tb-lockdet-032``
     - The same counts at 32-QAM and roll-off 0.15, where the phase loop
       also runs the ring-weighted detector (transmitter seeds 6000 to
       6007). In CI.
     - 8,000,000 cycles
     - 91 s
   * - ``test-tb-lockdet-mixed``, ``test-tb-lockdet-mixed-two``
     - False locks over mixed orders on clean noiseless channels at 6.92
       MBaud and roll-off 0.15, eight acquisitions on the eight-channel
       build and six on the two-channel build. Each acquisition draws its
       order from 32- to 256-QAM and, with equal chance, small offsets
       (within 300 ppm and 2% of the symbol rate) or a corner of +-4,000
       ppm and +-10%. It starts with CTRL.ENABLE and ends four packets
       after LOCK.TS or at 50,000 symbols. The channel is then stopped and
       started with the next draw while acquisitions remain, so on the
       eight-channel build each channel acquires once. STATUS and LOCK are
       read every 100 to 300 cycles (longer around a start, whose table
       writes take up to about 650 cycles). Every LOCK.CARRIER or LOCK.EQ_DD
       rise that falls again before LOCK.TS fails the run (below 10^-9 per
       acquisition, sequencer, equalizer and derotator notes), also where
       an automatic restart clears it, with a line that names the channel,
       order, offsets, bit, LOCK before and after and the symbol count.
       Every lock fall while LOCK.TS holds and every acquisition without
       LOCK.TS within 50,000 symbols fails as well. A
       LOCK.FRAME rise that falls again before LOCK.TS is printed and
       counted but not judged, because no note states a rate for it. Each
       such event prints a LOCKMIX-EVENT line with the state before and
       after. ``test-tb-lockdet-mixed-256`` draws 12 acquisitions at
       256-QAM alone on the two-channel build, with the same offsets.
       Automatic restarts are counted, and one that clears no CARRIER or
       EQ_DD rise is not judged, because no note states a rate for a
       restart on a clean channel. Counts per order and in total. Seed 1
       of each run is in CI. ``MIXED_SEED=N`` selects other draws, data
       and start times.
     - at most 3,300,000 cycles (eight-channel) and 2,600,000 (two-channel)
     - 15 to 25 s and 11 to 14 s
   * - ``test-tb-slip``
     - Channel 0 at +4,000 ppm and +10% and channel 5 at -4,000 ppm and
       -10%, 256-QAM at 6.92 MBaud, slip at transmitted symbol 60,000 and
       62,000. Lock as above before the slip, then the slip damage above.
     - at most 4,350,000 cycles (78,000 symbols)
     - 49 s
   * - ``test-tb-los``
     - All eight channels at 256-QAM, 6.92 MBaud, with clock offsets of
       +-4,000 ppm and carrier offsets of +-10%. Channel 3 (-4,000 ppm,
       -10%) uses the loaded roll-off 0.25 set, and its signal is removed
       for 40,000 input samples (17,300 symbols) from input sample 150,000
       (64,900 symbols). Every channel locks as above before the loss. MODE
       (16-QAM, D = 2, inverted) and RATIO (3 MBaud) of channel 3 are then
       staged. During the loss channel 3 must get exactly one restart pulse,
       set AUTO_RESTART, LOS and TS_LOCK_FALL, and from then until the
       signal returns read LOCK with the state AGC, LOCK.LOS set and no lock
       bit but AGC, and 0x140 at least once. ACTIVE_MODE, ACTIVE_RATIO and
       CTRL must stay. Its stream must come back within 50,000 symbols of
       the signal's return and pass the checks above, with one place of
       loss that ends at a group start and the loaded set reading back. The
       other seven channels get no restart pulse, no lock rise or fall, no
       RS_FAIL, no corrected byte or uncorrectable packet, and lose no
       packet.
     - at most 7,750,000 cycles (139,000 symbols)
     - 105 s
   * - ``test-tb-los-noise``
     - As ``test-tb-los``, but channel 3 carries AWGN 30 dB below its
       signal over the 16 Msps band (Es/N0 33.6 dB), and the noise stays
       when the carrier goes, so the AGC lifts the noise instead of
       reaching its gain limit. LOCK.AGC may be set while the channel
       waits. The specification gives no MER in AWGN, so channel 3 is held
       to its Es/N0 less 3 dB (30.6 dB), our own bound.
     - at most 7,750,000 cycles
     - 105 s
   * - ``test-tb-skip``
     - Four channels at +4,000 ppm: 256-QAM at 6.92 MBaud (D = 1, +10%),
       64-QAM at 6.92 MBaud (D = 1, -10%), 256-QAM at 1.9 MBaud (D = 4,
       +5%, NCO step 0.95, so one input sample in about 20 is a skip) and
       16-QAM at 3 MBaud (D = 2, -8%). Lock and MER as above. Over the
       4,096 decisions after the first packet every demapped symbol must
       equal the transmitted symbol at one fixed distance, so there is
       exactly one decision per transmitted symbol, and at least one
       interpolator skip must fall in the window.
     - at most 11,150,000 cycles (55,000 symbols at 1.9 MBaud)
     - 152 s
   * - ``test-tb-acq-limit``
     - Channel 2 runs 16-QAM at 6.92 MBaud and carries no signal but a CW
       tone at the signal's power, 5% of the symbol rate off the carrier.
       The AGC settles on it, but every sample reaching the timing lock
       detector has the same power, so the contrast is zero and LOCK.TIMING
       cannot rise. At 16-QAM a decision held still repeats its four bits in
       every byte, which is never a sync byte. The channel must be restarted
       at the FREQ limit, within one frame of 2,426 frames from its start
       (16,750 symbols at the timer's step of 442/64 symbols per frame,
       16,784 symbols at 6.92 MBaud), the first read after the pulse must
       show AUTO_RESTART without LOS and a fresh AGC step, the read before
       it state FREQ with LOCK.AGC, and the next acquisition must end at the
       limit again. No read may show LOS, timing lock, frame lock or a state
       beyond FREQ. The register map gives no cause field, so ACQ_TIMEOUT
       is told from the other causes by LOS clear and by the channel never
       reaching TRACK. The other seven channels carry 256-QAM at +-4,000
       ppm and +-10%, and are held to every check above with no restart
       pulse within a frame of channel 2's and no packet lost.
     - 1,870,000 cycles, two limits (33,600 symbols) on channel 2
     - 37 s

A run ends once every channel has measured, or once every channel that has
not locked has run past its lock time, so a passing run is shorter than the
lengths above. The wall times are from runs made two at a time on a
shared machine in which no channel locked, so each ran until the lock times
of its channels had passed.

Every target below was run once on this build, at most four at a time on a
shared machine, and ``make acq-table`` collected the acquisition rows.
Seeds 3 to 8 of the closed-loop runs, seeds 2 to 4 of ``test-tb-pullin``,
seeds 2 and 3 of ``-pullin-odd`` and ``test-tb-los-noise`` are in ``make
test-long``. ``MIXED_SEED`` selects further draws of the mixed runs, and
seeds 2 to 6 of ``test-tb-lockdet-mixed-256`` have targets of their own
(``-mixed-256-2`` to ``-6``, seed 4 outside CI). Rows that give an earlier
build say so.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Target
     - Result
     - Figures
   * - ``test-tb-closed``, ``-2`` to ``-8``
     - pass
     - 64 of 64 acquisitions locked without a restart, front end at most
       10,987 symbols, first packet at most 20,451 symbols, MER at least
       43.5 dB. One LOCK.EQ_DD rise fell again before LOCK.TS (seed 6,
       channel 3, 0x40f to 0x407), which these runs do not judge.
   * - ``test-tb-closed-mirror``, ``-2`` to ``-8``
     - pass
     - 64 of 64 locked without a restart, front end at most 11,325
       symbols, first packet at most 20,448 symbols, MER at least 43.6 dB.
       One LOCK.EQ_DD rise fell again before LOCK.TS (seed 2, channel 6,
       0x40f to 0x407), not judged.
   * - ``test-tb-pullin``, ``-2`` to ``-4``
     - pass
     - 32 of 32 locked without a restart, front end at most 10,475
       symbols, first packet at most 18,819 symbols, MER at least 42.8 dB.
       No carrier or EQ_DD rise fell again.
   * - ``test-tb-pullin-odd``, ``-2`` to ``-4``
     - pass
     - 32 of 32 locked without a restart (16 of 32-QAM and 16 of 128-QAM),
       front end at most 11,471 symbols, first packet at most 24,836
       symbols (seed 2, channel 6, 32-QAM at 1.74 MBaud), MER at least
       43.2 dB. One LOCK.CARRIER rise fell again before LOCK.TS (seed 4,
       channel 5, 128-QAM at 1.74 MBaud, in PHASE), not judged.
   * - ``test-tb-lockdet``
     - pass
     - 32 acquisitions, no carrier or EQ_DD rise that fell again before
       LOCK.TS. 31 timing rises, none in the slipping case. 26
       acquisitions of channels 0 to 2 reached LOCK.TS, all within 50,000
       symbols and without an automatic restart.
   * - ``test-tb-lockdet-011``
     - pass
     - 32 acquisitions, no carrier or EQ_DD rise that fell again before
       LOCK.TS. 26 reached LOCK.TS, all within 50,000 symbols and without
       a restart.
   * - ``test-tb-lockdet-128``
     - fails (listed)
     - 30 acquisitions, no carrier rise and one EQ_DD rise (channel 2, in
       FRAME, 0x40f to 0x407) that fell again before LOCK.TS. 24 reached
       LOCK.TS, all within 50,000 symbols and without a restart.
   * - ``test-tb-lockdet-032``
     - pass
     - 36 acquisitions, no carrier or EQ_DD rise that fell again before
       LOCK.TS. 30 reached LOCK.TS, all within 50,000 symbols and without
       a restart.
   * - ``test-tb-lockdet-mixed``
     - pass
     - ``MIXED_SEED`` 1 to 12, 12 of 12 runs pass: 96 acquisitions, no
       carrier or EQ_DD rise that fell again before LOCK.TS, no frame lock
       lost before it, none restarted.
   * - ``test-tb-lockdet-mixed-two``
     - pass
     - ``MIXED_SEED`` 1 to 12, 11 of 12 runs pass: 72 acquisitions, no
       carrier rise and one EQ_DD rise that fell again before LOCK.TS
       (seed 2, channel 0, 256-QAM at -120 ppm and +0.62%, in FRAME,
       0x40f to 0x407), none restarted.
   * - ``test-tb-lockdet-mixed-256``
     - pass
     - ``MIXED_SEED`` 1 to 18, 15 of 18 runs pass (1 to 6 all pass): 216
       acquisitions, no carrier rise and three EQ_DD rises that fell again
       before LOCK.TS, each in TRACK with the fall of a frame lock (seed 7,
       channel 0 at +157 ppm and +0.31%; seed 14, channel 1 at -4,000 ppm
       and +10%; seed 15, channel 0 at -102 ppm and +0.23%). Frame locks
       lost before LOCK.TS without an EQ_DD fall, counted and not judged:
       5, all 0x515 or 0x511 in TRACK. None restarted.
   * - ``test-tb-slip``
     - pass
     - An earlier build, not run again after the mends of the equalizer
       hand-over, the feedback, the level detector and the AGC. 4 and 2
       wrong symbols, 4 and 2 corrected bytes, no uncorrectable packet,
       one quadrant on, both channels locked after 18,816 and 18,823
       symbols without a restart.
   * - ``test-tb-los``
     - pass
     - Channel 3 got one restart pulse, 459 symbols after the loss began,
       read the state AGC at all 455 reads while it waited, and its stream
       was back 16,955 symbols after the signal returned, with no restart
       after it. The other seven got no restart pulse.
   * - ``test-tb-los-noise``
     - pass
     - One restart pulse 494 symbols after the loss began, the state AGC at
       all 454 reads while waiting, stream back 16,955 symbols after the
       return, no restart after it. The MER bound of 30.6 dB held (the
       figure was not recorded on this build).
   * - ``test-tb-skip``
     - pass
     - An earlier build, not run again after the mends. Every decision
       after lock on its transmitted symbol (73,701, 79,412, 5,705 and
       23,973 compared), with 22,322, 24,052, 553 and 15,729 interpolator
       skips.
   * - ``test-tb-acq-limit``
     - pass
     - An earlier build, not run again after the mends. Channel 2 was
       restarted 931,344 and 931,584 cycles after the start of each
       acquisition (the window being 931,200 to 931,592), each time from
       FREQ with LOCK 0x205. The other seven locked without a restart,
       first packet after 13,918 to 15,556 symbols, MER 43.8 to 44.4 dB.

Over the mixed runs (``MIXED_SEED`` 1 to 18 of ``-mixed-256``, 1 to 12
of ``-mixed-two`` and of ``-mixed``, 384 acquisitions) no LOCK.CARRIER
rise and four EQ_DD rises fell again before LOCK.TS, all at 256-QAM, where
before these mends 22 CARRIER and 11 EQ_DD events were seen on the same
seeds. Every acquisition reached LOCK.TS within 50,000 symbols and no lock
fell while LOCK.TS held. The mixed runs that fail (``-mixed-256`` seeds
7, 14 and 15, ``-mixed-two`` seed 2) have no target of their own, so they
are neither in CI nor in ``dv/known_failures.txt``. Over the four
lock-detector runs 130 acquisitions gave no CARRIER and one EQ_DD event
(``test-tb-lockdet-128``, listed), so the rate of 1e-9 per acquisition is
not shown. The blind runs add three events that no run judges: two EQ_DD
rises in the 128 noiseless 256-QAM acquisitions of the closed-loop runs,
both falling about 1,500 symbols after the rise in FRAME with STATUS
0x00080000, and one CARRIER rise in the 16 acquisitions at 128-QAM of
``test-tb-pullin-odd``. The MER register equalled the testbench's figure
within 0.1 dB on every channel of the closed-loop, pull-in and
loss-of-signal runs.

Limits of these runs:

- The lock events are ordered only to within one read of 2,000 cycles, and
  a bit that rises and falls between two reads shows only in STATUS.
- The slip allowance of 48 symbols is our own bound from the filter spans.
  The architecture's figure of one wrong symbol ignores the spans. A
  scratch run with the loops set through LOOPCTL.OVERRIDE, not kept as a
  target, gave 6 wrong symbols and 6 corrected bytes at a slip on a locked
  channel, with the decisions one quadrant on.
- The skip run sees skips at every ratio below one, so it has no directed
  case of a single wrap. Its channel at D = 4 sets NCO_CLAMP again and
  again during pull-in, which no run here checks.
- Only ``test-tb-los-noise`` adds noise, and no acquisition run adds drift
  or echoes.
- The timing truth exists for the timing detector only. A carrier or
  EQ_DD rise that falls again before LOCK.TS is counted as false, which
  misses a false lock that holds, and the front residual of the carrier is
  not known to the testbench.
- The lock-detector runs count LOCK bit edges read every 2,000 cycles, not
  the verdicts themselves. Good verdicts that follow each other give one
  rise, so the false-lock count is a lower bound on the false good
  verdicts. The samples are small against the stated rates: about 130
  slipping and 190 to 230 locked verdict intervals per run, so a false
  unlock rate of 3.6e-6 per verdict can only be shown not to be grossly
  exceeded.
- The front-end time is printed and collected by ``make acq-table`` but not
  judged. The specification states no budget for it.
- The time-limit run reaches only the FREQ limit, on one channel and one
  seed, and ``test-tb-seq-steps`` reaches the PHASE and FRAME limits on
  purpose. The AGC limit and FRAME_TIMEOUT have no run that must reach
  them. The restart cause is not in the register map, so the run tells
  ACQ_TIMEOUT from the other causes only by LOS and by the state.
- The priming check bounds LOCK.TS from below only. A TS rise that comes
  late, or a bound met through another channel's packet that happens to
  arrive after the priming time, is not caught.

Mode sweep and sequencer steps
------------------------------

These runs leave the channels to the sequencer as the blind acquisition
runs do, and reuse their start, polling, MER and packet checks. The code is
in ``dv/tb/dh_tb_sw_modes.c`` and ``dv/tb/dh_tb_sw_seq.c``.

Mode sweep
~~~~~~~~~~

``make test-tb-modes`` runs every cross of order (5), rate band (D of 1, 2
and 4), filter set (built-in 0.15 or loaded), spectral inversion and
equalizer mode (linear or decision feedback), 120 in all, eight channels
to a run over 15 runs (``test-tb-modes-1`` to ``-15``). Runs 1 to 9 carry
the square orders and runs 10 to 15 the cross orders. Channel c takes the
filter set, inversion and equalizer mode from the bits of c. The order and
band come from a pair that advances by a fixed step per channel, so each
pair meets each of the eight settings in exactly one run, and every run
holds both equalizer modes and all orders of its kind.

Each channel draws its own symbol rate within its band (3.5 to 6.92 MBaud
at D = 1, 1.75 to 3.88 at D = 2, 1.75 to 1.95 at D = 4), a clock offset
within +-4,000 ppm and a carrier offset within +-12% of the symbol rate.
The loaded set of run N has roll-off 0.11, 0.25 or 0.40 in turn. Channels
start one after another with random gaps of up to 30,000 cycles.

Every channel must deliver its first packet within 50,000 symbols of its
start, reach an MER of 38 dB at the slicer and in the MER register over
4,096 decisions after it, end with every lock bit set in TRACK and show no
lock loss or restart after its first packet. The equalizer note gives no
noiseless MER figure per order, so the requirement's 38 dB is applied at
every order. The scoreboard checks every packet against the transmitted
stream and the model's back end. Every channel prints one ``MODES-ROW``
line, and ``make modes-table`` collects them into one table with a count
per order.

The sweep runs outside CI. CI runs ``test-tb-modes-1`` and
``test-tb-modes-10`` (``make test-tb-modes-ci``), which hold every order
and both equalizer modes.

``make test-tb-mode-seven`` acquires eight 256-QAM channels blind, then
stops channel 0 and starts it in 64-QAM at 3.8 MBaud and D = 2, an NCO
step of 0.95. The seven others must keep every lock bit, lose no packet
and set no loss or restart status while channel 0 reacquires, and channel
0 must skip interpolator inputs once locked.

Sequencer steps
~~~~~~~~~~~~~~~

``make test-tb-seq-steps`` is one run in which each channel follows its own
script, at 256-QAM and 6.92 MBaud with offsets of up to 4,000 ppm and 12%.
A probe (``dv/tb/dh_tb_seq_probe.sv``), bound into the testbench for this
run and the coverage build only, reports every state change with the LOCK
bits of the cycle of the change and the two cycles before it, and every
automatic request with its cause, which the register map does not show.

.. list-table::
   :header-rows: 1
   :widths: 6 24 70

   * - Channel
     - Script
     - Changes judged, and how
   * - 0
     - normal
     - IDLE to AGC to FREQ to PHASE to FRAME to TRACK, then a stop 100,000
       cycles after LOCK.TS (TRACK to IDLE). No packet may leave between
       20,000 and 60,000 cycles after the stop.
   * - 1
     - stops
     - A stop in AGC, FREQ, PHASE and FRAME, each after a fresh start.
       PHASE is held open by ENTER_LMS at 0 for that start.
   * - 2
     - restarts
     - A software RESTART in FREQ, FRAME and TRACK (after LOCK.TS), then
       LOCK.TS within 50,000 symbols of the last restart.
   * - 3
     - PHASE limit
     - An empty constellation map and ENTER_LMS at 0, so neither EQ_DD nor
       frame lock can come: the restart request must carry ACQ_TIMEOUT and
       come in the frame in which the timer reaches 20,000 symbols from the
       start (one frame either side allowed).
   * - 4
     - FRAME limit
     - An empty constellation map, so no sync byte can be formed: the same
       at 12,240 symbols from the entry into FRAME.
   * - 5, 6
     - AGC or FREQ to TRACK
     - OVERRIDE is set in AGC (or FREQ), software steps the loop controls
       as the sequencer would until LOCK.FRAME, then clears OVERRIDE. The
       state must stay put under OVERRIDE and change to TRACK within 8
       cycles of the write.
   * - 7
     - PHASE to TRACK
     - ENTER_LMS at 0 holds the channel in PHASE. If frame lock in constant
       modulus does not come within 3,000 symbols, software sets LMS
       under OVERRIDE with ENTER_LMS back at its reset value and clears
       OVERRIDE at frame lock, with EQ_DD also set, so the upper row of
       the table (TRACK) must win over PHASE to FRAME.

Every stop and restart is judged on the change the probe saw (from the
state read just before the write, within 8 cycles of it), the LOCK bits in
the cycle of the change (all clear), LOCK read 40 cycles later (the new
state, every bit and LOS clear), ACTIVE_MODE.RUNNING, the falls in STATUS
of every bit that was set, and AUTO_RESTART and LOS. At the end every
change in the log is checked against the transition table: the LOCK bits
of the cycle before it hold its condition and not the condition of an
upper row, and the cycle before that does not hold it, since a change
comes in the cycle after its bits are first seen. CNT_PKTS_SENT of every
channel must equal the packets at the sink. The run prints a
``SEQ-STEP`` line per change with how often it was seen and judged, and
fails unless all 17 were judged.

Results of the mode sweep and sequencer steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sweep ran once per target on this build, three targets at a time on
a shared machine. ``make modes-table`` gives, per order:

.. list-table::
   :header-rows: 1
   :widths: 12 14 26 24 24

   * - Order
     - Crosses passed
     - First packet (symbols)
     - MER at the slicer
     - Automatic restarts
   * - 16-QAM
     - 24 of 24
     - 14,718 to 21,255
     - 44.2 to 49.3 dB
     - none
   * - 32-QAM
     - 24 of 24
     - 9,173 to 17,021
     - 44.2 to 50.2 dB
     - none
   * - 64-QAM
     - 24 of 24
     - 9,828 to 20,706
     - 44.0 to 49.7 dB
     - none
   * - 128-QAM
     - 24 of 24
     - 14,026 to 23,363
     - 44.4 to 50.4 dB
     - none
   * - 256-QAM
     - 24 of 24
     - 10,644 to 22,072
     - 44.5 to 50.0 dB
     - none

So all 120 crosses acquired blind to LOCK.TS within 50,000 symbols
without an automatic restart, each on one channel and one seed, and every
packet was checked against the model. Before these mends three first
acquisitions (two at 128-QAM, one at 256-QAM) were restarted once at the
PHASE or FRAME limit. One channel per cross is one sample, so these
figures show that every cross can acquire, not how often it does.
``test-tb-modes-ci`` (runs 1 and 10) holds 16 of the crosses, with first
packets after 9,828 to 23,363 symbols and MER of 44.2 to 46.3 dB.

``test-tb-mode-seven`` passed on the earlier build: the eight 256-QAM channels locked after
13,919 to 15,557 symbols at 43.8 to 44.4 dB, channel 0 locked in its new
mode after 14,192 symbols at 44.2 dB with 11,462 inputs without an
interpolant, and the seven others kept LOCK 0x53f, lost no packet and
delivered 175 packets each meanwhile, with STATUS clear.

``test-tb-seq-steps`` passed on this build, with all 17 changes reached
and judged and 53 changes in all. The PHASE limit request came in the
2,896th frame, the one that the timer's step of 442/64 symbols gives for
20,000 symbols, and the FRAME limit in the 1,773rd frame after the entry
into FRAME, both with cause ACQ_TIMEOUT and AUTO_RESTART set without
LOS. Every hand-back from OVERRIDE changed the state to TRACK within the
8 cycles that the run allows (5 cycles after the start of the LOOPCTL
write on the earlier build). There the channel held in PHASE by
ENTER_LMS at 0 did not reach frame lock
in constant modulus within 3,000 symbols, so PHASE to TRACK was reached
through the hand-back.

Limits of these runs:

- The mode bins of the coverage build are reached by a run that only
  starts each cross and checks that it leaves AGC in 1,200 symbols. The
  acquisition of each cross is judged by the sweep in the simulator, which
  has no coverage counters.
- The note gives no latency from clearing OVERRIDE to the state change,
  nor how long packets of a stopped channel may still leave. The run holds
  them to 8 cycles and to no packet between 20,000 and 60,000 cycles after
  the stop.
- The restart cause is read from the probe, not from a register.
- The changes to AGC are judged for a software restart (FREQ, FRAME, TRACK)
  and for the PHASE and FRAME limits. A restart for loss of signal, frame
  timeout or carrier loss has no directed case here (``test-tb-los`` and
  ``test-tb-acq-limit`` reach LOS and the FREQ limit).
- Frame lock in constant modulus after PHASE was seen only in a trial of
  the script that kept ENTER_LMS at 0 through the hand-back, not in the
  committed run.

Signal-path runs
----------------

These runs (``dv/tb/dh_tb_sw_path.c``) cover restarts with old data still
in the pipeline and the signal-path scenarios of the requirements. A probe
(``dh_tb_path_probe``) hands the C side every sample token leaving the
scheduler and the first five stages, ahead of each epoch gate, every
decision and every restart pulse.

The three stale-data runs restart one channel 128 times and compare it with
a twin. Channel 6 is cold-started on a transmitter, and channel 2 is
restarted over and over on a transmitter that sends exactly the same
samples. A first restart, not counted, measures when the pulse lands after
the write, and each counted restart is then written so that its pulse lands
3 cycles (one beat) later in the frame than the one before, so the 128
pulses take every third phase of the 384-cycle frame. After every restart,
every value of the new epoch at every point (samples out of the scheduler,
decimator, AGC, interpolator, derotator and matched filter, and each
decision with its slicer input) must equal the twin's value at the same
place, for at least 300 values per point (150 decisions). The run also
counts, for every restart, the values of the old epoch that still left each
point in or after the pulse cycle, and whether an on-time sample had reached
the timing detector in the 8 cycles before it. It fails unless old-epoch
values met the pulse at every point in some restart. Channel 2 ends on a
stream of its own, because the twin's packets name channel 6. Each of the
three runs took about a minute alone.

The sequencer runs leave every channel to the acquisition sequencer from its
start (``LOOPCTL.OVERRIDE`` clear). Software writes only the map, the loaded
set where one is used, MODE, RATIO and CTRL.ENABLE, so every other register
keeps its reset value, and the transmitter's symbol timing and carrier phase
at the first sample are drawn from the seed. The probe matches each
channel's decisions to the transmitted symbols by searching an offset (over
the last 1,000 transmitted symbols) and a quarter turn over a window of 64
decisions, and a window of 512 with more than a quarter of them wrong starts
the search again. MER is decision-directed at the slicer input. Every packet
is checked by the scoreboard against the model's decoder on the design's
bytes, with the decimator, AGC, demapper and back-end traces on. A channel
that does not reach LOCK.TS fails the run, and the channels that do are
still measured. While a run waits for LOCK.TS it prints every change of
LOCK with the MER since the last change and the carrier frequency left at
the slicer input, taken from the mean turn of the fourth power of the
slicer input between successive decisions, which needs no decision. On
noiseless 256-QAM without echoes that estimate reads within 0.008 of the
symbol rate in FREQ and within 0.001 once locked. The decision probe also
carries the equalizer's hold flag, so the meter leaves held decisions out
of the MER and counts their errors apart. The RS counters of a sequencer
run are compared 5,000 cycles after one of the channel's packets has left
the deinterleaver, so that no packet is in the shared decoder, and a
channel that the sequencer restarted has its counters left unchecked,
since a beat that meets an automatic restart is dropped and counted.

The model gained for these runs a twin stream (a transmitter that sends
another channel's packets, interleaver fill and noise), a main path that
lags its echoes so that an echo can lead, QAM neighbours at any offset,
rate and level inside the channelizer's band, a clock ramp that stops at a
given offset, a carrier that ramps in frequency, and level steps and ramps
that start at the sample being drawn.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Target
     - Checks
     - Length
   * - ``test-tb-stale-sample``
     - 64-QAM at 6.92 MBaud on channels 2 and 6 with the loops open, the
       mixed plans of ``test-tb-all`` on the others. 128 restarts of
       channel 2 against its twin as above, then all traces, every packet
       and the counters of every channel.
     - 2,379,000 cycles, 128 restarts
   * - ``test-tb-stale-post``
     - The same with the timing and carrier loops of channels 2 and 6
       closed on their tracking gains and AWGN at an Es/N0 of 26 dB, so
       that every detector posts errors. The interpolator and derotator
       traces are off on those two channels. It also fails unless a timing
       post was in flight at some restart.
     - 2,379,000 cycles, 128 restarts
   * - ``test-tb-stale-lock``
     - Every channel on the plan of channels 2 and 6 under the sequencer
       from its start, each on its own stream apart from channel 2's
       counted epochs, AWGN at 26 dB. The same 128 restarts, so that lock
       posts of the old epoch are in flight as well. The equalizer,
       interpolator and derotator traces are off, no channel need deliver
       packets, and the counters of a channel that the sequencer restarted
       are not checked, because a beat that meets an automatic restart is
       dropped and counted.
     - 1,619,000 cycles, 128 restarts
   * - ``test-tb-stale-lms``
     - As ``test-tb-stale-post``, with both channels in LMS
       (LOOPCTL.EQ_MODE = 2 with OVERRIDE) and decision feedback
       (MODE.DFE), so that taps, feedback decisions and the equalizer's
       phase loop of the old epoch are in flight as well. No equalizer
       trace, since the taps adapt. A restart that differs prints the first
       differing value at every point and how many cycles after the pulse
       the last old-epoch value left each point.
     - 2,379,000 cycles, 128 restarts
   * - ``test-tb-neighbour``
     - Channels 2 and 6 cold-started on the same samples (64-QAM at
       6.92 MBaud, 26 dB) with the timing and carrier loops closed on their
       acquisition gears, so the carrier frequency detector runs. Every
       other channel sends the same samples with the same loops, except
       channel 3 on 128-QAM at 4 MBaud, inverted, with its loops open. The
       first 2,048 values of channel 2 at every token point and its first
       1,000 decisions must equal channel 6's.
     - 63,000 cycles
   * - ``test-tb-restart-slot``
     - The mixed plans of ``test-tb-all`` with the loops open. Channel 2 is
       restarted 77 times, each pulse 5 cycles later in the frame than the
       last. At every stage input the old-epoch samples of channel 2 that
       arrive after a pulse within its slot must be dropped by the epoch
       gate, and no sample of the new epoch may arrive in that slot, and
       every context store's next swap into channel 2 must give the reset
       context. The other seven channels' values at every probe point and
       their packets must equal those of a control run without restarts.
       Outside CI.
     - 1,713,000 cycles per run, 77 restarts, two runs
   * - ``test-tb-agc-step``
     - 16- and 256-QAM at 6.92 MBaud, +1,000 ppm and 2% carrier offset,
       linear and decision feedback, on eight channels. Once they hold
       LOCK.TS and 3,000 quiet symbols have raised no lock event, each
       channel steps by 20 dB between -32 and -12 dBFS four times,
       12,000 symbols apart (16 steps up, 16 down). After each step STATUS
       must show no lock event (a lock fall, AUTO_RESTART, LOS or
       DEINT_LOST), LOCK.TS must hold, and at most 4 packets may be
       uncorrectable in the 12,000 symbols (AGC note). Symbol errors, held
       decisions, their errors and the MER of unheld decisions are printed
       for every step. ``test-tb-agc-step-2``, ``-3`` and ``-4`` run the
       same on other transmitter seeds.
     - at most 6,800,000 cycles each
   * - ``test-tb-echo``
     - 256-QAM at 6.92 MBaud, +500 ppm, 2% carrier offset, eight channels.
       The in-span profile has a -20 dB echo 4 samples ahead of the main
       path and post-echoes of -15 dB at 4 and -25 dB at 9 samples. The
       long profile adds -15 dB at 14 samples (6 symbols, inside the
       forward taps), the far profile -25 dB at 19 samples (8.2 symbols,
       beyond the forward taps, within the feedback taps). Each profile runs
       linear and with decision feedback. Every channel must reach LOCK.TS
       within 50,000 symbols. MER over 8,000 symbols after LOCK.TS against
       the equalizer note's figure for the case, printed only where the
       note gives none (the long and the far profile in linear mode). Then
       a noise burst (Es/N0 12 dB for 1,000 symbols) on two more
       decision-feedback channels (long and far) must make EQ_DD fall, and
       the channel must regain LOCK.EQ_DD and LOCK.TS within 12,000 symbols
       without a restart and without a carrier lock event (a rise or fall
       of LOCK.CARRIER in STATUS) and meet the MER again. Each burst
       channel is read every 10,000 cycles to the end of the 12,000
       symbols, and STATUS covers the burst and the whole window. The
       return is the first read of the last span of reads with LOCK.EQ_DD
       and LOCK.TS set and no EQ_DD or TS fall in STATUS, and that span must
       reach the end of the window. The MER is taken from the return to the
       later of the window's end and 8,000 matched decisions.
     - at most 5,300,000 cycles
   * - ``test-tb-echo-orders``
     - The same checks on 64- and 32-QAM, four channels each: the in-span
       profile linear and with decision feedback, the far profile linear,
       and the far profile with decision feedback and the noise burst.
     - at most 5,300,000 cycles
   * - ``test-tb-ser-closed-64``, ``test-tb-ser-closed-256``
     - One order on all eight channels at 6.92 MBaud, half at +500 ppm and
       +2% carrier offset and half at -500 ppm and -2%, from reset at the
       theoretical Es/N0 of SER 1e-3 (SciPy) plus 0.5 dB. After LOCK.TS the
       noise steps to +0.5, 0 and -0.5 dB around it. After 1,000 symbols of
       settling, each point counts until the pooled errors reach 250 (at
       most 75,000 symbols per channel), which puts the 95% interval of
       each point's SER at about +-12%. The Es/N0 of SER 1e-3,
       interpolated on log SER between the points around it, must lie
       within 0.5 dB of theory. Every decision must be matched to the
       transmitter and no lock event may come during a point.
       ``test-tb-ser-closed`` runs both.
     - at most 16,500,000 cycles each
   * - ``test-tb-ser-edge-64``, ``test-tb-ser-edge-256``
     - The same at 1.8 MBaud with D = 2, with the channelizer's slot filter,
       the next slot (6.92 MBaud, 6 dB above the wanted signal, centred
       8 MHz away) and a 1.8 MBaud signal of equal power 2.9 MHz away inside
       the slot. The AWGN covers the whole 16 Msps band.
       ``test-tb-ser-edge`` runs both.
     - at most 62,000,000 cycles each
   * - ``test-tb-drift``
     - 256-QAM at 6.92 MBaud on channels 0 to 3 from -4,000 ppm and +5%
       carrier offset. After LOCK.TS the clock ramps to +4,000 ppm and the
       carrier to -5% over 4,000,000 cycles. No lock event, LOCK.TS held,
       no uncorrectable packet. The MER from lock to the ramp, which
       starts 4,000 symbols after the last channel locks, and during the
       ramp is printed. ``DRIFT_SEED`` selects other transmitter seeds
       (1 in CI).
     - at most 7,800,000 cycles
   * - ``test-tb-mode-load``
     - 256-QAM at 6.92 MBaud, +4,000 ppm and 10% carrier offset on seven
       channels. Once they hold LOCK.TS, channel 3 is stopped and
       started six times, 120,000 cycles apart: 16-QAM, 32-QAM at 6 MBaud
       inverted, 64-QAM at 5 MBaud with decision feedback, 128-QAM at
       4 MBaud on the loaded roll-off 0.25 set, 64-QAM at 1.74 MBaud with
       D = 4, and 256-QAM with decision feedback. The six changes take
       place between two MER windows of 30,000 symbols, the first
       20,000 symbols after the last of the seven locks. The same run
       without the changes (the control) goes alongside. The seven must
       raise no lock event and lose or flag no packet, and
       ``dv/scripts/mode_load_compare.py`` requires their decisions to
       equal the control's (a digest every 8,192 decisions) and each
       window's MER to be within 0.2 dB of the control's. The next mode's
       transmitter is set up 200 cycles after each stop, once the stopped
       channel's last decisions have been demapped, because the model's
       transmitter and demapper share the channel's table.
     - 9,600,000 cycles, two runs at once
   * - ``test-tb-mode-load-long``
     - The same with windows of 200,000 symbols, the first from 600,000
       symbols after the last lock, outside CI. The control must move by
       at most 0.05 dB from the first window to the second, and the run
       with the changes by at most 0.2 dB.
     - 62,500,000 cycles, two runs at once, 10 min
   * - ``test-tb-ratio-ends``
     - 256-QAM at +4,000 ppm and 10% carrier offset, 1.74 MBaud with D = 4
       on channels 0 and 1 and 6.92 MBaud with D = 1 on 2 and 3. LOCK.TS
       within 50,000 symbols and MER of at least 38 dB over 4,000 symbols
       after it.
     - at most 12,500,000 cycles

Results of the signal-path runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rows give this build, each run once on its fixed seeds and at most
four at a time, except the rows that name an earlier build. Those runs
were not made again after the mends of the equalizer hand-over, the
feedback, the level detector and the AGC.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Target
     - Result
     - Figures
   * - ``test-tb-stale-sample``
     - pass
     - Earlier build. 128 of 128 restarts equal to the cold start.
       Old-epoch values met the pulse in 16 restarts at the scheduler and
       AGC outputs, 17 at the decimator and derotator, 20 at the
       interpolator, 18 at the matched filter and 21 at the decisions.
   * - ``test-tb-stale-post``
     - pass
     - Earlier build. 128 of 128 restarts equal to the cold start, a
       timing post in flight at 17.
   * - ``test-tb-stale-lock``
     - pass
     - Earlier build. 128 of 128 restarts equal to the cold start.
       Channels 1 and 3 to 6 were restarted by the sequencer during the
       run.
   * - ``test-tb-stale-lms``
     - pass
     - Earlier build. 128 of 128 restarts equal to the cold start.
   * - ``test-tb-neighbour``
     - pass
     - Earlier build. All 2,048 values and 1,078 decisions equal.
   * - ``test-tb-agc-step``, ``-2``, ``-3``, ``-4``
     - pass
     - 32 channel steps a run, 128 in all. After every step each channel
       read STATUS 0x00000000 and LOCK 0x53f, with no uncorrectable packet
       in the window. The most symbol errors after a step up and a step
       down were 34 and 31, 38 and 44, 35 and 30, and 35 and 59 on the
       four seeds. The AGC trace was bit-exact.
   * - ``test-tb-ser-closed-64``
     - pass
     - Pooled SER 7.85e-4, 1.51e-3 and 3.17e-3 at +0.5, 0 and -0.5 dB from
       the theoretical Es/N0 (250, 250 and 251 errors in 318,612, 165,794
       and 79,294 symbols). SER 1e-3 at +0.31 dB from theory (+0.21 to
       +0.40 dB with both points at the ends of their 95% intervals).
   * - ``test-tb-ser-closed-256``
     - pass
     - Pooled SER 8.84e-4, 1.67e-3 and 3.25e-3 (251, 251 and 253 errors in
       284,014, 149,939 and 77,853 symbols). SER 1e-3 at +0.40 dB from
       theory (+0.30 to +0.49 dB), so the upper end lies 0.01 dB inside
       the limit.
   * - ``test-tb-ser-edge-64``
     - pass
     - Earlier build. Pooled SER 8.14e-4, 1.71e-3 and 2.83e-3 (250 errors
       each, in 307,128, 145,876 and 88,499 symbols). SER 1e-3 at
       24.33 dB, +0.36 dB from theory (+0.27 to +0.44 dB).
   * - ``test-tb-ser-edge-256``
     - pass
     - Earlier build. Pooled SER 8.16e-4, 1.61e-3 and 2.78e-3 (250 to 252
       errors, in 306,377, 154,878 and 90,753 symbols). SER 1e-3 at
       30.43 dB, +0.35 dB from theory (+0.25 to +0.44 dB).
   * - ``test-tb-drift``
     - pass
     - ``DRIFT_SEED`` 1 to 16, 16 of 16 runs pass: 64 channel ramps, none
       with a lock event, a LOCK.TS fall or an uncorrectable packet, and
       every channel read STATUS 0 and LOCK 0x53f after the ramp. MER over
       the ramp 30.83 to 30.91 dB, mostly from the phase loop's lag
       (printed only). Before these mends seed 1 failed with a lock loss
       and 2 uncorrectable packets on channel 1.
   * - ``test-tb-ratio-ends``
     - pass
     - Earlier build. LOCK.TS after 16,986 and 15,347 symbols at
       1.74 MBaud and 21,924 and 18,658 symbols at 6.92 MBaud, MER 44.17
       to 44.35 dB after it.
   * - ``test-tb-echo``
     - pass
     - Both burst channels regained LOCK.EQ_DD and LOCK.TS and held them
       to the end of the window without a restart or a carrier lock
       event, the long-profile one after 8,845 symbols and the
       far-profile one after 8,846.
   * - ``test-tb-echo-orders``
     - pass
     - Both burst channels back without a restart or a carrier lock event,
       the 64-QAM one after 722 symbols and the 32-QAM one after 542.
   * - ``test-tb-echo-64``
     - pass
     - Burst channels back after 8,304 (long) and 10,470 symbols (far)
       without a restart or a carrier lock event.
   * - ``test-tb-echo-128``
     - pass
     - Both burst channels back after 9,568 symbols without a restart or
       a carrier lock event.
   * - ``test-tb-echo``, ``test-tb-echo-seed-2`` to ``-8`` (seeds 5 to 8
       with ``ECHO_SEEDS``, Runs outside CI)
     - 4 of 8 pass
     - Seeds 1, 5, 7 and 8 pass. 15 bursts were sent (channel 6 of seed 2
       took none), and all 15 channels were back after 5,055 to 10,470
       symbols without a restart or a carrier lock event. The four failures are acquisitions, none a burst
       return. On seed 2 the long-profile burst channel (6) reaches no
       LOCK.TS within 50,000 symbols, so its burst is never sent: it holds
       EQ_DD in FRAME without a frame lock and falls to LOCK 0x201 at
       22,225 symbols and to 0x100 at 44,228. On seeds 4 and 6 the linear
       long-profile channel (2) reaches no LOCK.TS within 50,000 symbols.
       On seed 3 that channel holds LOCK.TS from 15,392 symbols at 26.3 dB
       with 124 of its 191 packets uncorrectable and a gap of 52 packets,
       so LOCK.TS held on a stream that the decoder could not correct. The
       run reports only the gap. Seeds 2, 3 and 4 are listed, and seed 6
       has no target of its own.
   * - ``test-tb-echo-orders``, ``test-tb-echo-orders-seed-2`` to ``-8``
       (seeds 5 to 8 with ``ECHO_SEEDS``)
     - 6 of 8 pass
     - 14 of 16 burst channels were back without a restart or a carrier
       lock event, after 361 to 11,193 symbols. On seeds 2
       and 3 (both listed) the 32-QAM far-profile decision-feedback burst
       channel (7) regains LOCK.EQ_DD (903 symbols after the burst on seed
       2) and LOCK.FRAME at 6,499 and 6,860 symbols, but not LOCK.TS within
       12,000 symbols (LOCK 0x51f), without a restart or a carrier lock
       event. The back-end note bounds frame sync and priming at 52
       packets from clean decisions, 16,973 symbols at 32-QAM (equalizer
       note, Known limitations).
   * - ``test-tb-mode-load``
     - pass
     - Earlier build. All seven held LOCK.TS, after 13,810 to 70,994
       symbols (channel 7 beyond the 50,000 of the lock target, which this
       run does not judge). Their decisions equal the control's at all 140
       digest points, so each window's MER is the control's to 0.00 dB,
       with no lock event and no uncorrectable packet. From the first
       window to the second both runs moved by -0.02 to +0.25 dB, which is
       the channels' own drift.
   * - ``test-tb-mode-load-long``
     - fails (listed)
     - Both runs reach their end, and the decisions equal the control's
       at all 448 digest points, so the run with the changes is the
       control to 0.00 dB on every channel. The control moved by +0.09,
       +0.08 and +0.08 dB on channels 0, 6 and 7 between its two windows,
       above the 0.05 dB of the rule. With the first window 20,000
       symbols after lock instead, the control moved by +0.11 to +0.28 dB
       on an earlier build: the loaded channels' MER rises for several
       hundred thousand symbols after lock, which is why
       ``test-tb-mode-load`` judges the rule on the paired comparison.

Not covered by these runs:

- The stale-data runs restart channel 2 only, at 6.92 MBaud and D = 1.
  The pulse phases step by one beat, so a window of one or two cycles can
  be missed.
- The measurements of the sequencer runs have run only on the channels that
  locked.
- Each AGC-step figure comes from one run on fixed seeds, and the AGC
  run counts 32 steps. The echo runs take one burst per burst channel and
  seed, so the 8 seeds of ``test-tb-echo`` and ``-echo-orders`` gave 15
  and 16 bursts. The SER points of ``test-tb-ser-closed-*`` pool eight
  channels and 250 errors on one seed, and the release SER runs below
  count 1,000 or 2,000 errors on two seeds.
- The lock lost in the restart cycle, the sequencer's own restart and a
  restart in the equalizer's drain window are not aimed at.
- The sequencer runs measure MER in the testbench, not through the MER
  register.

Release SER runs
----------------

The requirement's SER figure is measured outside CI with more errors than
``test-tb-ser-closed-64`` and ``-256`` count, so that the 95% interval of
the distance from theory is narrow enough to decide the 0.5 dB limit. The
runs repeat the closed-loop SER run (eight channels of one order at
6.92 MBaud, half at +500 ppm and +2% carrier offset and half at -500 ppm
and -2%, acquisition by the sequencer from reset, then the noise at +0.5,
0 and -0.5 dB around the theoretical Es/N0 of 1e-3). Each point counts
until the pooled errors reach 1,000 at 64-QAM or 2,000 at 256-QAM. We
count more at 256-QAM because its distance lies nearer the limit. The
name's seed (``ser_release_256@2``) moves every transmitter seed, so the
data, the noise and the start phases change, and seed 1 keeps the
transmitters of ``test-tb-ser-closed-*``.

``ser_judge.py --points`` judges each seed on its own. The distance of a
point from theory is its Es/N0 less the Es/N0 at which theory gives its
SER, and the distance at 1e-3 is interpolated on log SER between the two
points around it. Its interval is the range over every corner of the two
points' Clopper-Pearson intervals at a level of 0.975 each (the square root
of 0.95), so it holds with at least 95% confidence. The run passes when
every point has its errors, every decision is matched to the transmitter,
no lock event comes during a point, and the interval lies inside +-0.5 dB.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - Runs
   * - ``test-tb-ser-release-64``
     - Seeds 1 and 2 as two jobs (``test-tb-ser-release-64-1`` and
       ``-64-2``), at most 80,000,000 cycles each
   * - ``test-tb-ser-release-256``
     - The same at 256-QAM (``-256-1`` and ``-256-2``)
   * - ``test-tb-ser-release``
     - both orders

Results on this build, each run once beside other runs on the shared
machine. The distance is read at 1e-3 between the points at +0.5 and 0 dB
from theory, with its 95% interval.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Order
     - Seed
     - Distance at 1e-3 (95% interval)
   * - 64-QAM
     - 1
     - +0.31 dB (+0.26 to +0.35)
   * - 64-QAM
     - 2
     - +0.28 dB (+0.22 to +0.33)
   * - 256-QAM
     - 1
     - +0.41 dB (+0.38 to +0.45)
   * - 256-QAM
     - 2
     - +0.39 dB (+0.35 to +0.42)

Every run passed. All eight channels of each run reached LOCK.TS without a
restart, after 9,581 to 18,439 symbols at 64-QAM and 13,758 to 18,628
symbols at 256-QAM. The interval covers the noise of the count only, and
two seeds say little about how the distance varies from one acquisition to
the next.

Level steps at the cross orders
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs (``dv/tb/dh_tb_sw_step.c``) take the judgement of
``test-tb-agc-step`` to 32- and 128-QAM. Every channel is left to the
sequencer at +1,000 ppm and 2% carrier offset. A channel that holds
LOCK.TS after a quiet stretch steps by 20 dB and back, 12,000 of its own
symbols apart, four times at 6.92 MBaud and twice at 1.74 MBaud. After each
step STATUS must show no lock event (a lock fall, AUTO_RESTART, LOS or
DEINT_LOST), LOCK.TS must hold and at most 4 packets may be uncorrectable.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Channels
   * - ``test-tb-agc-step-odd``
     - 0 to 3 at 6.92 MBaud: 32-QAM linear and decision feedback, 128-QAM
       linear and decision feedback. 4 and 5 at 1.74 MBaud (D = 2): 32- and
       128-QAM, one linear and one decision feedback. 6 takes one step
       while it is still in constant modulus (the first poll in FREQ after
       3,000 symbols, or in PHASE, with LOCK.EQ_DD clear) and must then
       reach LOCK.TS within 60,000 symbols with no lock fall and no
       restart. 7 gets a live write of AGC.SETPOINT 1.5 dB below or above
       the built-in value once it holds LOCK.TS, judged as a step. The
       model takes the write at the cycle the register takes it, so the
       AGC trace follows the setpoint moves.
   * - ``-odd-2`` to ``-odd-4``
     - The same on other transmitter seeds (3800 + 50 k). The order of
       channels 6 and 7, the mode of channels 4 to 7, the sign of the
       setpoint write and the direction of every first step change from run
       to run. In ``-odd-3`` and ``-odd-4`` the 32-QAM channels carry a
       fixed noise floor, 22 dB Es/N0 at -32 dBFS and 42 dB at -12 dBFS.
       These three run outside CI.
   * - ``test-tb-agc-double``
     - 16-QAM on channels 0 to 3 and 32-QAM on 4 to 7 at 6.92 MBaud from
       -12 dBFS, linear and decision feedback mixed. Every channel steps
       20 dB down, and 20 dB down again 2, 6, 9 or 12 ms later, to
       -52 dBFS. From the first step to 12,000 symbols after the second
       the step rules above apply to each step.

On 32-QAM a slicer input in a missing corner (both axes beyond four
levels) is decided with one axis at 3, which the equalizer's amplitude
restore reads as an inner level. The runs count such inputs among the held
decisions, among the last 24 held decisions of each hold (where the
restore steps) and in the 1,000 decisions after the hold, and print the
MER and symbol errors of those 1,000 decisions.

The double step is aimed at the loss-of-signal margin. The held gain follows
the posted gain by 0.094 dB every 64 frames (1.47 dB per ms) while LOCK.TS
is set, so a second step down t ms after the first leaves the gain about
40 - 1.47 t dB above the held gain, more than the 26 dB of LOS_MARGIN at
reset for t below about 9.5 ms. The margin rule asks for a restart only once
LOCK.TS has fallen (sequencer note), so a second step that keeps the
locks raises no LOS.

``test-tb-agc-step-odd`` and ``test-tb-agc-double`` were run once on this
build. The three further seeds of the cross-order run were not run again
after the mends of the equalizer hand-over, the feedback, the level
detector and the AGC, and their rows give an earlier build.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Target
     - Result
     - Figures
   * - ``test-tb-agc-step-odd``
     - pass
     - No uncorrectable packet and no lock fall in any step window. After
       every step each channel read STATUS 0x00000000 and LOCK 0x53f,
       except the channel stepped in constant modulus, whose STATUS showed
       only rises (0x00003a00) before it reached LOCK 0x53f. The setpoint
       write left no symbol error, and the 1,000 decisions after each of
       the 29 holds (15 at 32-QAM, 14 at 128-QAM) had no symbol error and
       no uncorrectable packet.
   * - ``-odd-2``
     - pass
     - Earlier build. LOCK.TS after 8,896 to 17,558 symbols. The 32-QAM
       step in constant modulus (linear, up) raised no lock fall, LOCK.TS
       at 16,818 symbols. 28 step windows passed, with at most 32 symbol
       errors in a step, and the +1.5 dB write on 128-QAM with decision
       feedback left no symbol error among 288 held decisions and none
       after them.
   * - ``-odd-3``
     - pass
     - Earlier build. LOCK.TS after 11,609 to 19,553 symbols. The 128-QAM
       step in constant modulus (decision feedback, down) raised no lock
       fall, LOCK.TS at 17,542 symbols. 28 step windows passed, with at
       most 37 symbol errors in a step, and the -1.5 dB write on 32-QAM
       (linear) left no symbol error.
   * - ``-odd-4``
     - pass
     - Earlier build. LOCK.TS after 11,494 to 19,379 symbols. The 32-QAM
       step in constant modulus (decision feedback, up) raised no lock
       fall, LOCK.TS at 14,110 symbols. 28 step windows passed, with at
       most 36 symbol errors in a step, and the +1.5 dB write on 128-QAM
       (linear) left no symbol error.
   * - ``test-tb-agc-double``
     - pass
     - Every channel read STATUS 0x00000000 and LOCK 0x53f after both
       steps at 2, 6, 9 and 12 ms apart, on 16- and 32-QAM, with no
       uncorrectable packet, no LOS and no restart.

The AGC trace was bit-exact on every channel. On the earlier build the
four seeds gave 112 step windows (56 at each order, 16 at 1.74 MBaud)
without an uncorrectable packet or a lock event. On the 32-QAM channels
with the noise floor of ``-odd-3`` and ``-odd-4``, 13 steps down to
-32 dBFS left symbol errors after the hold, at the MER of that level
(about 21.7 dB). The restore window met 3 corner inputs on one noisy
32-QAM step down of ``-odd-3`` (channel 4), whose next 1,000 decisions had
no symbol error and 21.6 dB MER, and 3 corner inputs on 128-QAM steps. The
other 429 corner inputs fell among the held decisions before the restore
starts, and one in the 1,000 decisions after a hold, with no symbol error
there. The runs therefore show the misread as rare and, where met,
without effect, but they do not load it enough to show it harmless in
general.

Level steps and setpoint writes on two channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs (``dv/tb/dh_tb_sw_step.c``) use the two-channel build
(``dh_tb_two``), where each channel takes a sample every 6 cycles, so a
run covers four times the symbols of the eight-channel build in the same
cycles. Both channels carry noiseless 256-QAM (channel 0 at 32-, 64- or
128-QAM in the order runs) at 6.92 MBaud with roll-off 0.15 and linear
equalization, with a clock offset within +-300 ppm and a
carrier offset within +-2% of the symbol rate drawn from the seed, channel
0 from -12 dBFS and channel 1 from -15 dBFS. They are started by
CTRL.ENABLE and left to the sequencer. Once a channel holds LOCK.TS and has
delivered 13 packets, LOCK, STATUS and AGC_GAIN of both channels are read
every 50 cycles (at drawn spacings of 100 to 300 cycles in the ladder and
order runs). A window starts at a level step or setpoint write and is
judged by the AGC note's rule (Performance, "Allowed transient at the top
level"), which the requirements' 20 dB figure extends to every step of up
to 20 dB. The note judges a step over the 12,000 symbols after it. Only
the ladder's windows are that long. The other runs close a window at the
channel's next step or write, 3,000 to 9,000 symbols later (the last lasts
8,000 symbols, or 12,000 in the order runs), so a loss that comes late is
counted against the next window. A window meets the rule when:

- no LOCK bit (AGC, TIMING, CARRIER, EQ_DD, FRAME, TS) falls in any read,
- STATUS shows no lock fall, AUTO_RESTART or LOS,
- no packet is lost and every packet equals the model's,
- at most 4 packets are uncorrectable.

A lost packet is counted when the next packet of the channel arrives, so a
loss can be counted in the window after the one that caused it. Every
window prints its symbol errors, held decisions, uncorrectable packets
(also those of its first 4,000 symbols), the symbol of its first lock fall
and the AGC gain range read, and a ``TWO-WINDOW`` line for tables. Every
run prints a ``TWO-TALLY`` line per step size and direction or per write,
and the ladder a ``TWO-STEP`` line per step of both channels.

In the setpoint runs the AGC_GAIN reads are checked against the register
map (AGC, SETPOINT). A change of 0.1 dB or more between two reads that
lies within 16 LSBs of 2 (L(Sa') - L(Sa)) is taken as the next move of the
applied setpoint Sa toward SETPOINT (AGC note, Applied setpoint), and it
must come at least 1,088 AGC samples after the last move, less one read
spacing. A move below 0.1 dB at the end of a write counts as made when the
gain change left over in the window lies nearer to it than to zero. Other
changes come from other AGC rules, such as a further jump in SETTLE, and
are printed and counted, not judged here, since the AGC trace checks them.
In the order runs every move of a write must be made within its window. The AGC
trace follows both channels through level steps and setpoint writes. The
testbench keeps a copy of each channel's AGC register, which takes a write
from the cycle after the access, and hands the model its value in the
cycle before a slot's last token leaves the AGC, where the AGC note (Gain
update) has the design read S. The model's gain update for the slot waits
for that token, and the model applies the setpoint moves of the AGC note
(Applied setpoint).

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Stimulus
   * - ``test-tb-agc-step-256-1``, ``-1p5``, ``-2``, ``-3``, ``-6``,
       ``-10``, ``-15``
     - The input of each channel steps down by 1, 1.5, 2, 3, 6, 10 or
       15 dB and back up, eight steps a channel, each followed by a dwell
       of 3,000 to 8,000 of its own symbols drawn from the seed (16
       windows a run). ``STEP_SEED=N`` runs seed N (transmitter seeds
       4,100 + 100 X + 1,000 (N - 1)); CI runs seed 1, as for every run
       below. ``test-tb-agc-step-256-2-4`` runs the 2 dB steps on seed 4
       in CI, as a listed known failure.
   * - ``test-tb-agc-step-256-ladder``
     - Both channels step down together by X dB and, once both hold
       LOCK.TS again and have sent 13 more packets, back up, for X = 1,
       1.5, 3, 6, 10, 15 and 20 dB (14 steps, 28 windows a run). STATUS
       is cleared before every step, and each step is judged over the
       12,000 symbols after it. A step that does not find both channels
       in LOCK.TS with 13 packets since within 52,000 symbols ends the
       run. Transmitter seeds 5,900 + 1,000 (N - 1).
   * - ``test-tb-agc-step-256-sizes``
     - The ladder's course for X = 1, 1.5, 3, 6 and 10 dB (10 steps, 20
       windows a run), each step judged over the 4,000 symbols after it.
       Transmitter seeds 7,700 + 1,000 (N - 1). Seeds 2 to 10 have
       targets of their own (``-sizes-2`` to ``-sizes-10``), of which
       ``-sizes-4`` and ``-sizes-9`` run in CI.
   * - ``test-tb-agc-step-orders``
     - The ladder's course for X = 3, 6 and 10 dB with channel 0 at 16-QAM
       and channel 1 at 32-QAM, then after a stop of both channels and a
       new start with channel 0 at 64-QAM and channel 1 at 128-QAM (24
       windows a run), each step judged over 12,000 symbols. Transmitter
       seeds 8,300 and 8,400 + 1,000 (N - 1). Seeds 2 to 4 have targets
       of their own (``-orders-2`` to ``-orders-4``).
   * - ``test-tb-agc-setpoint``
     - Fourteen writes of the AGC register (SHIFT 6, SETPOINT =
       round(43,520 x 10^(d / 10))), 3,000 symbols apart, with d = +1.5,
       0, -3, 0 dB and so on (28 windows a run).
   * - ``test-tb-agc-setpoint-slow``
     - Fourteen writes 8,000 symbols apart, with d = -2, 0, -2, 0, +2, 0,
       -3, 0, -3, 0, +1.5, 0, -1.5, 0 dB. SETPOINT has 16 bits, so +2 dB
       (68,975) is written as 65,535 (+1.78 dB).
   * - ``test-tb-agc-setpoint-32``, ``-64``, ``-128``
     - Channel 0 at 32-, 64- or 128-QAM and channel 1 at 256-QAM. Ten
       writes of both channels' AGC register (SHIFT 6, SETPOINT =
       round(S0 x 10^(d / 10)), S0 the built-in setpoint of the channel's
       order), 9,000 symbols apart, with d = half the way up (at most
       +3 dB), 0, all the way up (+6 dB or the field's limit), 0, -3, 0,
       -4.5, 0, -6 and 0 dB. The field's limit is +1.78 dB at 256-QAM and
       +4.94 dB at 128-QAM, so half the way up is +0.89 and +2.47 dB
       there. The last window lasts 12,000 symbols (20 windows a run).

A run passes when every window meets the rule and the AGC trace is
exact. The runs below were made on this build, at most four at a time,
with the seeds that each row gives. ``-1``, ``-1p5``, ``-6``, ``-10`` and
``-15`` were not run again after the mends of the equalizer hand-over,
the feedback, the level detector and the AGC, on which they passed on
seed 1.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Target
     - Windows met
     - Result and the windows that break the rule
   * - ``test-tb-agc-step-256-2``
     - 90 of 96 on seeds 1 to 6
     - Seeds 1, 2 and 5 pass. On seed 3 channel 1 has 8 uncorrectable
       packets after its fifth step (down). On seed 4 (listed as
       ``-2-4``) channel 0 loses EQ_DD, frame and transport-stream lock
       after its seventh step (down, LOCK.TS clear in 1,845 of 1,972
       reads), and 38 packets are lost before the step back up. On seed 6
       channel 1 loses the same three locks after its fifth step (down),
       LOCK.TS stays clear through the sixth (up), and after the seventh
       (down) 36 packets are lost. Six windows miss, in both directions.
   * - ``test-tb-agc-step-256-3``
     - 95 of 96 on seeds 1 to 6
     - Fails on seed 2: channel 1 has 10 uncorrectable packets after a
       step down, without a lock fall.
   * - ``test-tb-agc-step-256-ladder``
     - 166 of 168 on seeds 1 to 6
     - Fails on seeds 2 and 3: one 3 dB step up each (channel 1 and
       channel 0), with 10 and 7 uncorrectable packets and no lock fall.
       The steps of 10, 15 and 20 dB met 72 of 72 windows.
   * - ``test-tb-agc-step-256-sizes``
     - 596 of 600 on seeds 1 to 30
     - 26 of 30 runs pass. Seed 8 (listed as ``-sizes-8``): channel 1
       loses EQ_DD 684 symbols into a 3 dB step up (LOCK 0x53f to 0x537),
       with 484 symbol errors in 3,882 matched symbols and 14
       uncorrectable packets, while LOCK.TS holds in all 258 reads and no
       packet is lost. Seed 10 (listed as ``-sizes-10``) and seed 24: 11
       uncorrectable packets after a 3 dB step up on channel 1, without a
       lock fall. Seed 26: 8 after a 3 dB step down on channel 0.
       Before these mends seeds 1 to 30 met 597 of 600.
   * - ``test-tb-agc-step-orders``
     - 96 of 96 on seeds 1 to 4
     - pass on every seed (16-, 32-, 64- and 128-QAM, 3, 6 and 10 dB each
       way)
   * - ``test-tb-agc-setpoint``
     - 28 on seed 1
     - pass
   * - ``test-tb-agc-setpoint-slow``
     - 28 on seed 1
     - pass
   * - ``test-tb-agc-setpoint-32``, ``-64``, ``-128``
     - 20 each on seed 1
     - pass, the writes of -4.5 and -6 dB included

Per size and direction, ``-sizes`` on seeds 1 to 10 met:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Step
     - Down
     - Up
   * - 1 dB
     - 20 of 20
     - 20 of 20
   * - 1.5 dB
     - 20 of 20
     - 20 of 20
   * - 3 dB
     - 20 of 20
     - 18 of 20
   * - 6 dB
     - 20 of 20
     - 20 of 20
   * - 10 dB
     - 20 of 20
     - 20 of 20

No window of these runs raised AUTO_RESTART or LOS. Every window that
breaks the rule is a step of 2 or 3 dB. The 3 dB misses number seven, five
of them steps up, and only one lost a lock bit (EQ_DD). The 2 dB misses
come in both directions, and three of them lose transport-stream lock and
packets. A step of 2 dB down lies beyond the reach of the equalizer's
restore (about 1.9 dB) and below the AGC's step sums, so it is taken by
the level change after about five 64-sample windows (AGC note, Level
change). The misses at 3 dB are not traced. The failing seeds that have no target of their own
(``-2`` seeds 3 and 6, ``-3`` seed 2, the ladder's seeds 2 and 3 and
``-sizes`` seeds 24 and 26) are neither in CI nor listed.

Every passing run had a bit-exact AGC trace, which the run requires. The
failing runs' traces were not read apart from their window checks.

Returns on two channels
~~~~~~~~~~~~~~~~~~~~~~~

These runs (``dv/tb/dh_tb_sw_two.c``) also use the two-channel build, with
noiseless channels at 6.92 MBaud and roll-off 0.15, started by CTRL.ENABLE
and left to the sequencer. LOCK and STATUS of both channels are read from
the start at drawn spacings of 200 to 300 cycles. Each target takes its
transmitter seed from its own variable (``DRIFT_TWO_SEED``,
``DRIFT_FIRST_SEED``, ``BURST_TWO_SEED`` and ``FALL_SEED``), and CI runs
the seed given in the table.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Stimulus and checks
   * - ``test-tb-drift-two``
     - Both channels 256-QAM, linear, from -4,000 ppm and +5% carrier
       offset. From 4,000 symbols after both hold LOCK.TS the clock and
       carrier ramp at the rate of ``test-tb-drift`` (8,000 ppm and 10% of
       the symbol rate over 72,072 symbols) for 30,000 symbols and then
       hold. Over the ramp and the 3,000 symbols after it every read must
       show LOCK.TS, no LOCK bit may fall, STATUS must show no lock event
       and no packet may leave with TUSER set. The channel's count of
       uncorrectable packets must grow by as many as left with TUSER set.
       CI seed 1.
   * - ``test-tb-drift-two-first``
     - The same with each channel's ramp started at the first read after
       its first packet. CI seed 4.
   * - ``test-tb-burst-two``
     - Channel 0 64-QAM with decision feedback on the in-span profile of
       ``test-tb-echo``, channel 1 256-QAM linear without echoes, both at
       +500 ppm and +2%. Once both hold LOCK.TS with 13 packets since its
       rise, white noise over the whole 16 Msps band at the main path's
       signal power (Es/N0 3.64 dB) is added to both for 500 symbols. Over
       the 12,000 symbols after the burst STATUS may show no AUTO_RESTART
       and no LOCK.CARRIER rise or fall, and at their end each channel
       must hold LOCK.EQ_DD and LOCK.TS, as in ``test-tb-echo``. A channel
       that holds both through the burst meets this too. The MER over
       8,000 symbols from the return must reach the equalizer note's 30 dB
       (in-span) on channel 0 and the requirements' 38 dB on channel 1.
       CI seed 11, and ``test-tb-burst-two-7`` runs seed 7 in CI as a
       listed known failure.
   * - ``test-tb-fsync-fall``
     - Both channels 256-QAM, linear, with a clock offset within 300 ppm
       and a carrier offset within 2% drawn from the seed. Once both hold
       LOCK.TS with 13 packets, each channel's FSYNC is written with its
       own HITS h and MISSES m (seed N gives channel c the pair
       2 (N - 1) + c modulo 16, so seeds 1 to 8 cover all 16). Three times
       a channel the transmitter replaces m - 1 sync bytes in a row before
       RS coding, sends six good packets and replaces m in a row, each
       time once the channel holds LOCK.TS with 13 packets. Frame lock
       must not fall before the m-th broken byte is sent and must fall
       within 2 packets after it. Within 52 packets of the fall, one more
       for each hit above 3 (back-end note, Time to lock), LOCK.FRAME,
       LOCK.TS and LOCK.EQ_DD must be set again, all three at one read.
       Up to the next run of breaks FRAME and TS may not fall again once a
       read has shown both, and EQ_DD may not fall again once a read after
       the fall has shown it. Before FRAME and TS are back, an EQ_DD fall
       read with a FRAME fall is not judged, since a frame lock taken on a
       false candidate at low HITS can fall and take EQ_DD with it
       (sequencer note, Equalizer fallback). From one run of breaks to the
       next STATUS may show no AUTO_RESTART and no event beyond the falls
       of FRAME, TS and EQ_DD and DEINT_LOST (so no LOS), and LOCK.AGC,
       TIMING and CARRIER must not fall. Each fall prints a ``FALL`` line
       and each run ``FALL-TALLY`` lines. CI seed 1.

Results on this build, every run once, at most four at a time:

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Target
     - Seeds
     - Result
   * - ``test-tb-drift-two``
     - 1 to 24
     - 24 of 24 pass. 48 channel ramps, none with a lock event, a read
       without LOCK.TS or a packet with TUSER set, and the register count
       of uncorrectable packets did not grow. MER over the ramp 30.77 to
       30.89 dB. Before these mends seed 6 failed.
   * - ``test-tb-drift-two-first``
     - 1 to 16
     - 16 of 16 pass, 32 channel ramps without a break of the rule. On
       seed 6 channel 1 took LOCK.TS at 7,199 symbols with LOCK.TIMING
       still clear, and LOCK.TIMING rose 975 symbols into the ramp
       (STATUS 0x00000200 after it). The run counts a first rise as no
       lock event, so it passes.
   * - ``test-tb-burst-two``
     - 1 to 36
     - 30 of 36 pass (CI seed 11 among them), 66 of 72 burst channels
       met. Seeds 1 and 7 (listed as ``-two-7``): channel 1 has LOCK.EQ_DD
       back soon after the burst but no frame lock, later loses EQ_DD and
       LOCK.CARRIER and is not back in LOCK.TS at the end of the window. Seed 19: channel 0 at LOCK 0x51f at the end
       of the window, without a carrier event. Seeds 17, 28 and 31:
       channel 1 back after 11,487, 9,846 and 10,952 symbols, but with a
       LOCK.CARRIER event. No burst run restarted a channel. Before these
       mends 28 of 36 passed.
   * - ``test-tb-fsync-fall``
     - 1 to 60
     - 60 of 60 pass. 360 falls (21 to 24 for each HITS and MISSES pair)
       met the checks, with FRAME and TS back after 26 to 50 packets
       (median 36). No fall showed LOS, an automatic restart or a fall of
       LOCK.AGC, TIMING or CARRIER, and no EQ_DD fall followed a full
       return. In 10 of the 90 windows at HITS 1 a frame lock was taken on
       a false candidate and lost with EQ_DD before LOCK.TS, then taken
       again within the limit. Before these mends 356 of 360 falls met.

The burst channels of ``test-tb-burst-two`` ended as follows over seeds 1
to 36 (channel 0 is 64-QAM with decision feedback and echoes, channel 1
256-QAM linear):

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Outcome
     - Channel 0
     - Channel 1
   * - EQ_DD alone fell and was back (483 to 3,076 symbols, MER 35.2 to
       39.6 dB after it)
     - 28
     - 0
   * - EQ_DD, frame and transport-stream lock fell and were back without
       an event (6,060 to 11,675 symbols)
     - 7
     - 31
   * - Not back at the end of the window, no restart
     - 1
     - 2
   * - Back, but with a LOCK.CARRIER event
     - 0
     - 3
   * - Held every lock through the burst
     - 0
     - 0

The back-end note's worst case from clean symbols to the first packet,
52 packets, is 14,144 symbols at 64-QAM, more than the 12,000 that the
test plan allows a burst return. The failing seeds of ``test-tb-burst-two``
other than 7 have no target of their own, so they are neither in CI nor
listed.

Register and measurement runs
-----------------------------

These runs (``dv/tb/dh_tb_sw_regs.c``) check the register file, the
counters, MER, the capture and the interrupt against ``registers.rst`` and
the header. The reset value, access type and read-back mask of every
register come from the header's ``_RESET``, ``_ACCESS`` and ``_RW_MASK``
macros, so the runs also hold the header to the RTL.

A probe (``dh_tb_regs``) logs the block's port events by clock edge: every
input beat taken, every output transfer with TLAST, every restart pulse,
every change of ``o_irq``, and the decisions of chosen channels with their
slicer input and epoch. It samples on the falling edge, so it never races
the software, and reads the APB ports once the requester has set them at
that edge. It can also start an APB access whose access phase ends a
given number of edges after the next input beat, TLAST or restart pulse of
a channel, which is how a write is made to meet a hardware update in one
cycle. The simulator's software calls these timed accesses over DPI, and
the Verilator build's request loop calls the same tasks, so both run every
test of this section.

We count edges as the registers do. An input beat taken at edge B lands in
CNT_IN_DROPS and sets IN_DROP at edge B + 3, so a SNAPSHOT whose access
phase ends at B + 4 holds it, a W1C ending at B + 3 meets it, a read ending
at B + 5 is the first to show it (a read returns the setup cycle's value),
and ``o_irq`` rises at B + 4. A packet whose TLAST transfer is at edge T is
in a SNAPSHOT ending at T + 3.

.. list-table::
   :header-rows: 1
   :widths: 17 50 24 9

   * - Target
     - Checks
     - Length
     - Wall time
   * - ``test-tb-regmap``
     - Every register of the global block and of every channel at its
       header reset value after the first reset and after three more.
       RW words take five patterns and read back through their
       ``_RW_MASK``, RO words ignore a write of their complement, SNAPSHOT
       reads zero, STATUS of an idle channel ignores ones, MAP and SRRC
       words of every channel read back within 3 and 23 wait states. All
       256 entries of every channel's map window read back 8 bits within 3
       wait states, and MAP and the window's first 64 entries read the same
       after writes through either. CTRL: ENABLE reads back, RESTART reads
       zero, a start with RATIO 0 sets CONFIG_ERR alone, RESTART and W1C
       with PSTRB[0] low do nothing, and a start with order code 5, 6 or 7
       sets CONFIG_ERR and leaves the channel stopped.
       Byte lanes of EQ_THRESH and the ignored PADDR[1:0], and on every RW
       word of one idle channel each lane alone and none, setting ones over
       zeros and zeros over ones. PSLVERR with no
       wait state on all 9,250 unmapped words, read and written, with no
       change to any register or table word. Table writes, the map window's
       among them, refused with a lane missing and while the channel runs. Writes meeting an input
       drop: W1C at B + 2, B + 3 and B + 4, STATUS reads at B + 4 and
       B + 5, SNAPSHOT with CLEAR at B + 2 to B + 5, every beat accounted
       for between the latched and the live value, and a SNAPSHOT with
       PSTRB[0] low latching nothing. The capture window read
       with 2 wait states when idle, writes ignored, CAPTURE_STATUS BUSY and
       PSLVERR on a window read while a capture is armed on an idle channel.
       IRQ_ENABLE written, and CONFIG and FSYNC read, in the first cycle
       after a reset.
     - 128,700 cycles, 34,100 APB accesses
     - under 25 s
   * - ``test-tb-regmap-two``
     - ``test-tb-regmap`` on the two-channel build, where SNAPSHOT and
       CAPTURE_CTRL naming channels 2 to 7 with PSTRB[0] set must get
       PSLVERR, and a SNAPSHOT with PSTRB[0] low must not. The beats of a
       channel come every 6 cycles here, and the expected values follow
       from the log.
     - 91,200 cycles
     - 9 s
   * - ``test-tb-counters``
     - All eight channels at 64-QAM, 6.92 MBaud, loops open. Channel 5's
       coded packet 44 carries exactly 8 byte errors and packet 47 nine.
       Every counter of every channel is read: CNT_CORR_BYTES 8,
       CNT_CORR_BITS 34 (the bits of the injected error values) and
       CNT_UNCORR_PKTS 1 on channel 5, zero on the others, and the model's
       decoder on the design's bytes agrees. CNT_PKTS_SENT equals the
       TLAST transfers at least 3 edges before the SNAPSHOT. RS_FAIL on
       channel 5 only. SNAPSHOT one edge before and at the stated delay
       after an input drop (4) and a TLAST (3), and a SNAPSHOT with CLEAR
       ending 2 edges after a TLAST, which must latch the count without
       that packet and leave it alone in the live counter.
     - 971,000 cycles, 140,000 decisions
     - 29 s
   * - ``test-tb-mer-reg``
     - 256-QAM at 6.92 MBaud, loops open, noiseless on channels 0 to 3 and
       at 30 dB Es/N0 on 4 to 7. MER_WINDOW is left at reset (2^10) on
       channel 0, set to 0 (clamped to 2^4) on channel 2 and to 2^12 or
       2^13 on the others. Channel 3 changes from 2^10 to 2^12 just after a
       window starts, and channel 7 is restarted by software in mid-run.
       Channel 0 is switched to LMS (LOOPCTL.EQ_MODE 2 with OVERRIDE) and
       later back to held taps, and channel 4 at the same time to constant
       modulus (EQ_MODE 1) and back. At each switch the window in progress must
       be discarded and the measurement note's guard applied: the
       decisions that leave the slicer from four cycles before the new mode
       reaches the unit (the cycle after the LOOPCTL write) on, the first 8
       are left out and the next opens a window. MER and MER_INFO read 6
       edges after the third LMS window's last decision must hold that
       window's exact sum, EQ_DD and the count of windows. Channel 1 steps
       down by 12 dB and later back up: the decisions that the equalizer
       marks held (``dec.hold``, logged by the probe) must neither add to
       a window nor count toward its length, at least one must be held, and
       every packet is checked against the model's decoder. EQ_THRESH keeps
       LOCK.EQ_DD still. The sources then stop, and MER and
       MER_INFO must equal what the testbench computes from the logged
       decisions: the exact error sum of the last window over 256, the
       count of windows posted, LOG2 and EQ_DD. On windows of 2^12 symbols
       or more the register's MER in dB must be within 0.3 dB of the
       testbench's own decision-directed MER on the same symbols. A
       MER_INFO read ending 5 edges after the last decision of a
       16-symbol window must show the old POSTS and one ending 6 edges
       after it the new.
     - 1,304,000 cycles
     - 16 s
   * - ``test-tb-capture``
     - Every channel at 6.92 MBaud, orders mixed, loops open. A capture
       armed on channel 0 before it starts, then one capture of each other
       channel with the other seven running. Every entry must equal the
       slicer input of the logged decision, ``s >> 5`` saturated to 9 bits,
       starting with the first decision after the START write, and
       CAPTURE_DONE must be set on the captured channel only. A window read
       while BUSY gets PSLVERR. A CAPTURE_CTRL write without START leaves
       the running capture alone, and a second START after 1,000 entries
       starts the new capture at once. A capture ended 2 edges after its
       last decision, found from CAPTURE_STATUS read at every edge after
       it in two captures, and a START written at that edge must start the
       new capture while CAPTURE_DONE of the old one is still set. A software restart after 1,500 entries
       leaves CUT, an even ENTRIES and CAPTURE_DONE, and the entries held
       must match. A capture with WAIT_LOCK stays armed while LOCK.EQ_DD is
       clear and starts with the first decision after it rises. Its channel
       is put in LMS under OVERRIDE (the phase loop does not run with the
       loops open), where EQ_DD must rise with the reset thresholds, fall
       with EXIT_LMS at 0 and rise again with ENTER_LMS at 0xFFFF.
     - 3,614,000 cycles, 49,000 APB accesses
     - 57 s
   * - ``test-tb-irq``
     - Input drops on idle channel 0: IRQ_SUMMARY read at B + 4 and B + 5,
       ``o_irq`` rising at B + 4 and falling one edge after a W1C, IN_DROP
       set with its enable clear and ``o_irq`` rising one edge after the
       enable is written. Then one source per channel: CONFIG_ERR, then
       frame and TS lock and their falls and DEINT_LOST through a loss of
       signal (1), FIFO_ERR from a stopped source (2), NCO_CLAMP from the
       timing loop closed on 16-QAM at the largest RATIO and AGC setpoint
       with the symbols half a symbol off the strobes (3), RS_FAIL from a packet
       with nine byte errors (4), RING_DROP with credit held (5), the lock
       rises and falls, AUTO_RESTART and LOS from the sequencer with its
       reset settings, whose signal is taken away once the AGC, timing,
       carrier and EQ_DD lock bits have all risen or after 1,700,000 cycles
       (6), and CAPTURE_DONE (7). Each set bit is then enabled alone: IRQ_SUMMARY
       and ``o_irq`` must follow it, and a W1C must clear the bit and both.
     - 650,000 cycles
     - 23 s
   * - ``test-tb-apb-reset``, ``test-tb-apb-reset-two``
     - A block reset of one, two and three cycles meets one APB access of
       each kind on channel NUM_CHANNELS - 1: reads of ID and AGC, writes
       of AGC, MODE, CTRL.ENABLE and a capture START, reads and writes of an SRRC word
       and of a map entry, a read and a write of the capture window, an
       unmapped read and write, and an SRRC write without lane 1, then an
       SRRC read and write while the channel runs on its loaded set with
       no samples, where a read waits for 2 to 23 cycles and a write is
       refused. The reset falls in the access phase, in its first cycle
       and, for the table accesses and the capture read, after each of the
       two wait states, for the read of the running channel after every
       third cycle up to 18, or the setup phase lies in one of the reset
       cycles with PENABLE raised in the next. The testbench drives the access and the
       reset cycle by cycle and holds the access phase until PREADY. Such
       an access must end with PREADY in the second cycle with the reset
       high (a read of the running channel may instead end before the
       reset with its word), PSLVERR high, PRDATA zero and PSLVERR low in the cycles
       before, and must leave no side effect: the register reads its reset
       value, CAPTURE_STATUS stays zero, and the capture entry and the
       table word keep their values. A map or SRRC write cut in its access
       phase may leave the new word instead, as the interface allows, and
       the run names each one that does. An access set up in the rise
       cycle must be served with its wait states. A read follows every
       access at once, of the same word after a table access, which must
       return what the word holds afterwards within 2 to 23 wait states,
       and of ID after any other. Then ID is read, an AGC and an SRRC word
       are written and read back, and every register is checked at its
       reset value after each kind. A requester that sees no PREADY 64 cycles after the
       rise gives up and fails the run. 252 accesses per build.
     - 26,500 cycles (14,900 at two channels)
     - 9 s

Results of the register and measurement runs
--------------------------------------------

These runs were not made again after the mends of the equalizer
hand-over, the feedback, the level detector and the AGC. The rows give
the earlier builds that they name.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Target
     - Result
     - Figures
   * - ``test-tb-regmap``, ``test-tb-regmap-two``, ``test-tb-regs``
     - pass
     - With the phase-loop, offload and margin registers and the new
       equalizer merged, the four new registers read the reset values of
       the register map and the equalizer note on every channel and read
       back their masks, and the header's copies agree. An earlier merge
       read CARRIER_GAIN_TRK as 0x140B0D0D, the equalizer note's gains,
       while the register map and the header still gave 0x080D0807, and
       the header's copies of the three equalizer words were 0. A build
       without the four registers fails all three runs. Earlier builds read
       back CARRIER_FREQ sign-extended to 32 bits and held other reset
       values of CARRIER_GAIN_ACQ, CARRIER_GAIN_TRK and EQ_THRESH than the
       header.
   * - ``test-tb-apb-reset``, ``test-tb-apb-reset-two``
     - pass with the refusal of cut-off access phases
     - On the build whose register file refuses an access phase it took
       no setup phase for, all 252 accesses end as stated on both builds
       (and in the Verilator build at eight channels, run by hand),
       and 15 of the 21 reads of the running channel were cut by the reset
       (the other 6 ended before it). All 18 map and SRRC writes of an
       idle channel cut in their access phase reached the table, even with
       the reset in their first access cycle. For the SRRC writes this
       depends on the slot phase: an earlier form of the run, with other
       accesses between the resets, saw it in 1 of 9. On the build before
       it, each of the 183 accesses still open when the reset fell waited
       for PREADY until the requester gave up, on both builds.
   * - ``test-tb-counters``
     - pass
     - 8 bytes, 34 bits and 1 uncorrectable packet on channel 5, none on
       the others. Output started at packet 32 on channel 5.
   * - ``test-tb-mer-reg``
     - pass
     - With the new AGC, equalizer and measurement unit merged: the exact
       sum on every channel, the windows of channel 0 restarting 8
       decisions after the first guarded one at both switches, the third
       LMS window's sum read 6 edges after its end, and 147 held decisions
       on channel 1 left out. Register against testbench 45.83 against
       45.95 dB and 40.01 against 39.98 dB (channel 1 after its steps)
       noiseless, 29.81 to 29.89 against 29.70 to 29.86 dB at 30 dB Es/N0.
       On the build without the guard the run fails: the window after the
       switch to LMS restarts at the first guarded decision, 8 earlier
       than the rule, and no decision is held. With the whole equalizer
       mode at the measurement unit, channel 4's windows restart at both
       constant-modulus switches and the run passes; on the build whose
       unit saw only LMS it fails on channel 4.
   * - ``test-tb-capture``
     - pass
     - 15 captures, every entry equal to the slicer input
   * - ``test-tb-irq``
     - pass
     - Every source set its bit, and every bit followed its enable to
       IRQ_SUMMARY and ``o_irq`` and cleared on W1C. Channel 6 reached
       frame lock in constant modulus before the timing detector's first
       verdict, so it went to TRACK and EQ_DD rose there with LOCK.TIMING
       still clear (LOCK 0x51D after 330,000 cycles). The signal is now
       taken away once LOCK.TIMING has risen too, which came after 450,000
       cycles (LOCK 0x51F), and its removal then cleared every lock bit. A
       20 dB level step with the timing loop closed, tried first for
       NCO_CLAMP, never reached the clamp.

Not covered by these runs:

- CNT_SAT needs 2^32 events, and no top-level run sets it. The unit test
  ``test-ctrl-count`` (``dv/unit/ctrl``) drives the counter unit alone
  against a model of the counter rules for 200,000 cycles, with random
  events on every input, snapshots with and without CLEAR, reads, a block
  reset in mid-traffic, and counts put into the live counters' storage a
  little below the limit or at it. Every counter kind reached the limit
  exactly 27 to 384 times and took 675 to 4,801 increments at it, and
  7,776 snapshots met an event landing on their channel in the same
  cycle. The snapshot reads, the registered events and o_saturated
  matched the model in every cycle.
- The delays of the counters fed by the RS decoder, the packet store, the
  scheduler's FIFO errors and the deinterleaver count from an internal
  report, which the testbench does not see, so only their totals are
  checked.
- An automatic restart meeting a CTRL write is not aimed at, because its
  request cannot be seen at the ports ahead of its restart pulse.
- A window cut by a change of LOCK.EQ_DD with OVERRIDE clear is not
  checked, nor the saturation value of MER.
- A capture of the AGC output does not exist, and SOURCE is checked only as
  reading zero.

Probe and audit runs
--------------------

These runs (``dv/tb/dh_tb_sw_probe.c``, targets in ``dv/tb/probe.mk``)
follow up two probes that were seen once and not analysed, check the MER
window at every kind of equalizer mode change, and add the seeds and
orders that the acquisition, AGC-step and echo conditions ask for. The
acquisition probe now carries the equalizer's hold flag with each decision.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Target
     - Checks
     - Length
   * - ``test-tb-probe-mer-odd``, ``-2``
     - Eight 128-QAM channels at 1.74 MBaud (D = 2), two at each corner of
       +-4,000 ppm and +-12%, seeds 1 and 2, blind start. From each
       channel's first packet, 8 register windows (N = 10) are followed.
       MER must equal the testbench's sum over some run of 1,024 unheld
       decisions that ends between the two MER_INFO reads around the post,
       divided by 256 and rounded down (register map, MER), which is an
       exact check. The slicer figure over the 4,096 decisions after the
       first packet and its four blocks of 1,024, and LOCK at the first
       packet, are printed beside the posts. A channel that delivers no
       packet is printed and not judged.
     - at most 12,150,000 cycles
   * - ``test-tb-probe-dip``, ``-2``
     - The eight channels of ``test-tb-agc-step`` (16- and 256-QAM, linear
       and decision feedback) at -12 dBFS, transmitter seeds 3700 and 3750.
       Once locked, every channel dips by 20 dB and comes back three times:
       for 16 input samples, 100 symbols and 1,000 symbols, 12,000 symbols
       apart. Through each dip, every change of the model's corrected bytes
       or bits is followed by a SNAPSHOT of the channel every 20 cycles
       until CNT_CORR_BYTES and CNT_CORR_BITS equal the model, and the lag
       is printed. After each dip the counters are compared with the model
       at a quiet point as in every sequencer run (CNT_CORR_BYTES,
       CNT_CORR_BITS and CNT_UNCORR_PKTS equal, CNT_PKTS_SENT and
       CNT_RING_DROPS against the sink). A dip is two 20 dB steps, so it
       may raise no lock event and cost at most 8 uncorrectable packets.
     - at most 6,800,000 cycles
   * - ``test-tb-probe-mer-mode``
     - Eight 256-QAM channels at 6.92 MBaud with the loops open, OVERRIDE
       set and MER_WINDOW = 10. Half a window after a post, one write of
       LOOPCTL.EQ_MODE per channel: CMA to HOLD, HOLD to CMA, CMA to LMS,
       LMS to HOLD, HOLD to LMS, LMS to CMA, HOLD to 3 (no change) and no
       write. A window never spans a change of equalizer mode (register
       map, MER), so after each real change the next post must close a
       window of 1,024 decisions from the change, within 1,000 to 1,056
       decisions of the write (the guard of 8 and the poll of 200 cycles
       included), with MER_INFO.EQ_DD set only after a change to LMS.
       Without a change it must close the old window, within 1,000.
     - at most 1,000,000 cycles
   * - ``test-tb-pullin-odd-3``, ``-4``
     - ``test-tb-pullin-odd`` on seeds 3 and 4. The cross-order runs now
       also fail a channel that has an automatic restart, since every 32-
       and 128-QAM channel must lock within 50,000 symbols without one.
     - at most 12,150,000 cycles
   * - ``test-tb-agc-step-3``, ``-4``
     - ``test-tb-agc-step`` on transmitter seeds 3600 and 3650
     - at most 6,800,000 cycles
   * - ``test-tb-echo-64``, ``test-tb-echo-128``
     - ``test-tb-echo`` on 64- and 128-QAM, with the same profiles, cases
       and 30 dB floors (the equalizer note states its echo figures at
       256-QAM only). The echo runs now also fail a LOCK.TS later than
       50,000 symbols from the start (they still wait 60,000) and a carrier
       lock event after the forced fallback.
     - at most 5,300,000 cycles

The transmitter now takes up to eight level steps per channel. With four,
it dropped the third dip of the dip run without notice (that dip showed
no held decision and no symbol error), and the dip run now fails when it
needs more steps than the transmitter takes.

The lock-detector runs judge EQ_DD falls while locked against the
equalizer note's false-unlock rate (below 10^-9 per verdict) and fail a
LOCK.TIMING rise that came before the timing truth spanned one verdict
interval.

Results of the probe and audit runs
-----------------------------------

These runs were not made again after the mends of the equalizer
hand-over, the feedback, the level detector and the AGC. Every target was
run once on the RTL of main 5ef3304, and three targets also on the
level-step branch, whose restore and measurement changes later reached
main. Neither ``test-tb-probe-dip`` nor ``-probe-mer-mode`` is listed in
``dv/known_failures.txt`` now, and neither was run on this build.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Target
     - Result
     - Figures
   * - ``test-tb-probe-mer-odd``, ``-2``
     - pass
     - 48 posts on 6 channels, every one equal to the testbench's sum over
       a window of 1,024 decisions (within 0.001 dB), no decision held.
       Only 6 of the 16 acquisitions delivered a packet: the other 10 were
       restarted from PHASE without EQ_DD (21 automatic restarts), and the
       slicer MER logged in PHASE without EQ_DD was 20.0 to 20.7 dB at all
       31 such events.
   * - ``test-tb-probe-dip``
     - fails
     - The counters equal the model at all 24 quiet points, but the
       1,000-symbol dip drops frame and transport-stream lock on channel 4
       (256-QAM, linear) with 418 symbol errors, 3 uncorrectable packets
       and 11 packets lost in the deinterleaver (CNT_DEINT_LOST 11, model
       11), which the scoreboard also reports as a gap. The other 23 dips
       keep every lock with at most 4 uncorrectable packets. Seen twice on
       this seed.
   * - ``test-tb-probe-dip-2``
     - pass
     - 24 dips, no lock event and no uncorrectable packet, counters equal
       the model at all 24 quiet points.
   * - ``test-tb-probe-dip``, ``-2`` on the level-step branch (789d2ab,
       with the slicer amplitude restore)
     - pass
     - 48 dips, no lock event, 3 uncorrectable packets in all and at most
       2 in one dip. Channel 4's 1,000-symbol dip on seed 3700 has 55
       symbol errors and no uncorrectable packet.
   * - ``test-tb-probe-mer-mode``
     - fails
     - CMA to HOLD and HOLD to CMA post 512 and 508 decisions after the
       write, so the old window runs on across the change. The four
       changes to or from LMS post after 1,036 to 1,038 decisions, and the
       two channels without a change after 512.
   * - ``test-tb-probe-mer-mode`` on the level-step branch (789d2ab, the
       unit takes the whole equalizer mode)
     - pass
     - Every one of the six changes posts after 1,036 to 1,038 decisions,
       and the two channels without a change after 512.

The results of ``test-tb-agc-step-3`` and ``-4``, ``test-tb-pullin-odd``
to ``-4``, ``test-tb-lockdet``, ``-lockdet-011``, ``test-tb-echo-64`` and
``-echo-128`` on this build are under Blind acquisition and Results of the
signal-path runs.

The two probes, analysed:

- 128-QAM at 1.74 MBaud, 20.1 dB at the slicer against 38.5 dB in the MER
  register. This is a false alarm: the two figures cover different
  symbols. The acquisition runs take the slicer figure over the 4,096
  decisions after the first packet, in whatever equalizer mode, and the
  register figure from a later window that must have MER_INFO.EQ_DD set.
  In ``test-tb-probe-mer-odd`` the slicer MER of a 128-QAM channel in PHASE
  without EQ_DD was 20.0 to 20.7 dB at all 31 such events, the probe's
  figure, so the probe's span lay mostly in constant modulus. That is
  possible after the first packet because the sequencer lets a channel that
  reaches frame lock before EQ_DD go to TRACK, and because EQ_DD falls once
  after its first rise in about a third of the acquisitions (equalizer
  note). The register was exact against the testbench over its own window
  at all 48 posts compared, and within 0.1 dB at every channel of the four
  cross-order seeds. The acquisition runs did sum the last 2^N decisions
  without regard to the hold flag, and they now leave held decisions out
  as the register does; no acquisition run held a decision, so no figure
  moved. None of the 33 cross-order channels that locked in these runs
  showed the probe's low slicer figure after its first packet, so the
  event itself was not seen again.
- CNT_CORR_BITS and CNT_CORR_BYTES below the model in a level-dip run.
  Also a false alarm, of timing. The model counts a packet's corrections as
  its last byte leaves the deinterleaver, and the design after the shared
  decoder has finished it. Through the dips of ``test-tb-probe-dip`` and
  ``-2``, 427 packets with corrections left the model, and the design's
  snapshot reached the model's count at most 778 cycles later (the slowest
  case of each channel and dip with a corrected packet took 491 to 778
  cycles, over 47 such cases).
  In that gap 6,837 snapshots read the design below the model. At every
  quiet point, 5,000 cycles after a packet, all 48 comparisons were equal.
  The sequencer runs compare only at such a point, so they are not
  affected, but a read at any other time will show the probe's figure.

Limits of these runs:

- The MER probe accepts a post when any window ending between the two
  reads around it gives the register's value exactly, which is 10 to 16
  candidate ends at 1.74 MBaud. A register value off by less than the
  error of one decision could still find a match, so the check catches a
  window that covers other symbols or a wrong sum, not an error of a few
  LSBs. Only 6 of its 16 channels delivered a packet, so 48 posts were
  compared.
- The mode-change run makes one change of each kind on one seed with the
  loops open. A change of LOCK.EQ_DD with OVERRIDE clear is still not
  aimed at.
- The dip run covers three dip lengths on two seeds at 6.92 MBaud and
  -12 dBFS. The counter lag is read every 20 cycles, so it is known to
  within about 30 cycles.
- The probe's own 128-QAM event was not seen again. Its analysis rests on
  the constant-modulus figure at the slicer and on the register's exact
  match, not on a rerun of that acquisition.

Stage benches and other targets
-------------------------------

Three benches drive one stage on its own against a model of its rule, and
each kills rows of the mutant table (``dv/mutants/mutants.tsv``), so CI
keeps them. Two more, ``test-fsync`` and ``test-demap``, run the parts of
1024-QAM that no top-level run can reach while a start refuses the order.
No mutant row names them yet. ``test-ctrl-apb`` drives the register file
alone through block resets that cut APB transfers. The other targets below are described in their own sections
and are listed here with their place in CI.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Target
     - Checks
     - CI
   * - ``test-tb-derot-nco``
     - The derotator on two channels at the tracking gear with offload
       posts, empty beats and flagged tokens. Every output bit-exact
       against a model of the NCO and its offload step, the held-output
       count, and every lock post at its slot end once 4,096 outputs were
       taken. Kills m66 and m67.
     - ``make test``
   * - ``test-tb-eq-gear``
     - The phase loop's lock figure placed exactly on the enter and exit
       thresholds and one below and above them, from either gear. Kills
       m59.
     - ``make test``
   * - ``test-tb-eq-ring``
     - Single 32- and 128-QAM symbols in the innermost ring with the
       largest weight, past the modulus limit and held, against the rules
       for Q and for dropped symbols of the ring-weighted detector. Kills
       m103 and m104.
     - ``make test``
   * - ``test-fsync``
     - The frame sync alone on two channels fed in slots, 10-bit symbols at
       every start offset and 4- to 8-bit symbols at random ones, each
       trial with a lock loss and a new acquisition, two trials in which
       the second group start carries 0x47 while the group is tentative,
       and a restart while a second byte is held. Every byte against the
       stream, and the byte spacing (``doc/units/backend.rst``, Limits).
       It is the only run of the frame sync's two bytes per symbol, and
       ``make coverage`` runs it again in Verilator.
     - ``make test``
   * - ``test-demap``
     - The demapper read unchanged with 6-bit decision rails in a copy of
       the package, random tables over the map port, 1024-QAM beside each
       lower order against the decoding rule (``doc/units/demap.rst``).
       It is the only run of the 1024-QAM table path, and ``make
       coverage`` runs it again in Verilator.
     - ``make test``
   * - ``test-ctrl-apb``
     - The register file alone at eight and two channels, with table
       owners that answer after 2 and 12 cycles. Reads of ID, a refused
       address, a map entry, an SRRC word and the capture window, and
       writes of AGC and of a map entry, each cut by a reset of one to three
       cycles in its first access cycle or after a wait state, or with its
       setup phase in the reset (29 cases per build). Each must complete
       with PSLVERR and zero read data in the second cycle after reset,
       with no table request and AGC unchanged, and a setup phase in the
       first cycle after reset must be served normally.
     - ``make test``
   * - ``test-tb-agc-step-odd``, ``test-tb-agc-double``
     - Level steps at the cross orders, and two steps down on one channel
       (Level steps at the cross orders)
     - ``make test``
   * - ``test-tb-agc-step-odd-2`` to ``-4``
     - further transmitter seeds of ``test-tb-agc-step-odd``
     - ``make test-long`` (``OUTSIDE_CI``)
   * - ``make test-tb-modes-ci``
     - runs 1 and 10 of the mode sweep (Mode sweep)
     - ``make test``
   * - ``make test-tb-modes``
     - all 15 runs of the mode sweep
     - outside CI, own target only
   * - ``test-tb-mode-seven``, ``test-tb-seq-steps``
     - a mode change beside seven locked channels, and the sequencer's
       17 state changes (Mode sweep and sequencer steps)
     - ``make test``
   * - ``test-tb-restart-slot``, ``test-tb-reset-sweep``
     - restarts within a slot, and the one-cycle reset at 48 offsets
       (Signal-path runs, Runs)
     - outside CI, own targets only
   * - ``test-tb-ser-release-64``, ``-256``
     - the release SER runs (Release SER runs)
     - ``make test-long`` (``OUTSIDE_CI``)
   * - ``make eq-ring``, ``make eq-ring-echo``
     - C model studies of the equalizer (``dv/unit/eq``): the plain against
       the ring-weighted fourth power at the cross orders over interference
       and scale, the phase loop alone over seeds, and blind acquisition of
       the whole model on the echo profiles against the model of build
       93272e3. They print figures, and ``make eq-ring`` fails only when
       the committed ring table differs from its generator rule.
     - outside CI
   * - ``make interp-study``, ``make noise-budget``
     - the interpolator's prototype figures with the form proposed for
       1024-QAM (interpolator note), and the 1024-QAM fixed-error shares of
       the signal path on bit-true stage models (architecture note, 1024-QAM
       noise budget). Both print figures and fail when a target is missed.
     - outside CI
   * - ``make mutants-proofs``
     - the proofs of the equivalent mutant rows that need a harness of their
       own (``dv/mutants/README.rst``)
     - outside CI
   * - ``make coverage-gain``
     - each run of ``LONG_TESTS`` in the coverage model, against the runs
       that CI keeps (Runs outside CI). Needs ``make coverage`` first.
     - outside CI

Runs outside CI
---------------

``make test`` runs every unit and top-level test of ``UNIT_TESTS`` and
``TOP_TESTS`` except those of ``LONG_TESTS`` in the ``Makefile``. ``make
test-long`` runs ``LONG_TESTS`` and ``OUTSIDE_CI``, which holds the release
SER runs, ``test-tb-mode-load-long``, the three further cross-order
level-step seeds (``test-tb-agc-step-odd-2`` to ``-4``) and three further
transmitter seeds of each echo run (``test-tb-echo-seed-2`` to ``-4`` and
``test-tb-echo-orders-seed-2`` to ``-4``, the checks of ``test-tb-echo``
and ``-echo-orders`` on transmitter seeds 10,000 apart, to which ``make
ECHO_SEEDS="2 3 4 5 6 7 8"`` adds seeds 5 to 8). It also holds the
further seeds of ``test-tb-agc-step-256-sizes``, ``-orders`` and
``test-tb-lockdet-mixed-256`` that CI does not run (``-sizes-2``, ``-3``,
``-5`` to ``-8`` and ``-10``, ``-orders-2`` and ``-3``,
``-mixed-256-4``). A few runs are in
neither list and run only by their own targets: the restart run within a
slot (``test-tb-restart-slot``), the reset sweep (``test-tb-reset-sweep``),
the whole mode sweep (``make test-tb-modes``, all 15 runs, of which CI
keeps runs 1 and 10) and the 1024-QAM runs (1024-QAM runs). Every run keeps
its own target, so each figure that a moved run measures is still reached
by name. A run of ``LONG_TESTS`` may move only when both hold:

- it kills no mutant. ``dv/mutants/mutants.tsv`` names the one run that
  each row is tried against, and none of the moved runs is named there, so
  no moved run has been run against a mutant. Every row is killed by a run
  that CI keeps or proved equivalent, except m24 and m83, which are waived
  as equivalent by reasoning (``dv/mutants/README.rst``). No row is
  therefore left for a moved run to kill, unless that reasoning is wrong.
- it adds no line, branch or cover bin to the runs that CI keeps. In CI only
  the coverage runs of ``dv/tb/cover.mk`` count, and a simulator run of
  ``make test`` counts nothing, so we ask whether the run would add a point
  if it were a coverage run. ``make coverage-gain`` runs the moved runs in
  the coverage model and compares each with the merge of ``make coverage``
  and the runs that stay in CI (``dv/scripts/coverage_gain.py``).

CI keeps the mutant killers, the simulator twins of the coverage runs, the
first seed of every scenario, and every run that was seen to add a point.

Coverage gain of the moved runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran ``make coverage`` and ``make coverage-gain`` on an earlier build,
after the ring-weighted detector was merged, for the 27 runs that ``LONG_TESTS`` held. Before this, seven of them
(``test-tb-closed-3``, ``-4``, ``test-tb-closed-mirror-3``, ``-4``,
``test-tb-pullin-2``, ``test-tb-agc-step-2`` and ``test-tb-los-noise``)
had been measured on the build before the ring-weighted detector, and the
other 20 had been moved by reasoning. The base is the merge of ``make
coverage`` (the 15 top-level runs and the unit benches) and the eight runs of
``COV_GAIN_KEEP``: ``closed_loop@2``, ``closed_mirror``,
``closed_mirror@2``, ``acq_pullin``, ``acq_pullin_odd``, ``agc_step``,
``probe_mer_odd`` and ``probe_dip``. Lines, branches and bins are counted
as ``make coverage`` counts them, with assertion code and the arms that end
in a return left out. The base hits 4,165 of 4,177 lines, 1,682 of 1,697
branches and 162 of 162 bins.

Some notes on the method:

- The other runs of ``make test`` (the lock-detector, echo, SER, drift,
  stale-data and cross-order level-step runs among them) are not in the
  base. A point that a moved run adds over the base could still be hit by
  one of them, but a run that adds nothing to the base adds nothing to CI.
- Each coverage run takes the test, seed and plusargs of its simulator
  target. It starts from Verilator's random register state for that seed,
  not the simulator's, so the two runs are not cycle-identical.
- ``test-tb-verilator`` builds the testbench without coverage counters. We
  measured its trace run in the coverage model instead, on its seed and
  plusargs and cut at its 20,000 cycles (``verilator`` in
  ``COV_GAIN_RUNS``).

.. list-table::
   :header-rows: 1
   :widths: 34 11 11 11 33

   * - Run
     - Lines added
     - Branches added
     - Bins added
     - Decision
   * - ``test-tb-closed-3``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-closed-4``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-closed-5``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-closed-6``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-closed-7``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-closed-8``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-closed-mirror-3``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-closed-mirror-4``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-closed-mirror-5``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-closed-mirror-6``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-closed-mirror-7``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-closed-mirror-8``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-pullin-2``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-pullin-3``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-pullin-4``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-pullin-odd-2``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-pullin-odd-3``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``, a known failure
   * - ``test-tb-pullin-odd-4``
     - 2
     - 1
     - 0
     - back in ``make test``, a known failure
   * - ``test-tb-agc-step-2``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-agc-step-3``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-agc-step-4``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-probe-mer-odd-2``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-probe-dip-2``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-ser-edge-64``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-ser-edge-256``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-los-noise``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``
   * - ``test-tb-verilator``
     - 0
     - 0
     - 0
     - stays in ``LONG_TESTS``

On that build ``test-tb-pullin-odd-3`` and ``-4`` were known failures.
Both pass on this build and are no longer listed, and the coverage gain
was not measured again. They failed in the coverage model as in the
simulator, on the automatic restart of 128-QAM
channel 5, and ended after 11,000,551 and 10,160,753 cycles. Verilator stops at the closing
``$error`` before it writes its counts, so ``make coverage-gain`` runs
them under a rule of their own with ``+verilator+error+limit+10``, which
lets the run reach ``$finish`` (``COV_GAIN_FAILING`` and
``COV_GAIN_KEEP_FAILING`` in ``dv/tb/long.mk``). Their counts are those of
a failing run.

``test-tb-pullin-odd-4`` is the only run that adds a point. It reaches the
negative clamp of the timing loop's integrator step once
(``interp/dh_ted.sv``, the ``elsif`` at line 402 and its two lines), which
no other run of the base reaches. The clamp reads only registers that an
error beat has loaded, so the hit does not come from the random start
state. It went back into ``make test``. Note that the clamp
still counts in no ``make coverage`` figure, because a run of ``make test``
counts nothing and a failing run cannot be a coverage run. The base of
``make coverage-gain`` now holds it, with 4,167 of 4,177 lines and 1,683
of 1,697 branches, and against that base none of the 26 runs left in
``LONG_TESTS`` adds a point. The 10 lines and 14 branches that remain
missed (``build/coverage/uncovered.txt`` less the clamp) are missed by
every measured run as well. The three further cross-order level-step
seeds of ``OUTSIDE_CI`` (``test-tb-agc-step-odd-2`` to ``-4``) stay
outside CI for their length, and their gain was not measured.

``make test-tb-pullin-odd-4`` took 179 s of wall time in the simulator,
as our only job on the shared machine at a load average of about 14. That
is about as long as ``test-tb-pullin-odd``, which
CI already runs. Spread over the eight jobs of CI's test step it adds
about 22 s to a CI run, and at most its own 179 s if it were the last run
to end. A whole ``.ci/run`` was not run with it.

The eight runs of ``COV_GAIN_KEEP`` add no point over ``make coverage``
either, each measured alone against it. On the build before the
ring-weighted detector the same comparison, against the twelve top-level
runs without the unit benches, found one point in ``closed_loop@2`` (an
``elsif`` of ``interp/dh_interp.sv``), one in ``closed_mirror@2`` (the
carrier cause of a TRACK restart in ``ctrl/dh_seq.sv``), three in
``agc_step`` (two decision-feedback mode bins at D = 1 and a branch of the
sequencer) and one in ``acq_pullin`` (the 16-QAM mode bin at D = 2), so
those runs stayed in CI. ``test-tb-closed-2`` and ``test-tb-closed-mirror-2``
are not first seeds, so on that build they would meet both conditions for
``LONG_TESTS``. We left them in CI, because this change measured the
moved runs only.

Each coverage run took 79 s (``closed_loop@3``) to 1,706 s
(``ser_edge_64``) of wall time, three at a time on the shared eight-core
machine at a load average of 10 to 20. The whole measurement, from the
model build to the last run, took about 95 minutes, and the two known
failures under their own rule 12 minutes more.

The 27 moved runs took about 2,300 s of the roughly 5,100 s that the runs
of ``make test`` take one at a time on a free machine (the wall times of
this plan), so the test step of CI carried a little over half its former
load. ``test-tb-pullin-odd-4`` (up to 176 s in the run table) now runs in
CI again.

1024-QAM runs
-------------

The runs below measure the 1024-QAM targets. They are written and have not
been run, because the design does not carry order 5 yet. A start with
ORDER 5 is refused with ``CONFIG_ERR``. They are in neither ``TOP_TESTS``
nor ``LONG_TESTS`` and run only by name (``make test-tb-qam1024`` runs them
all). The testbench loads a 1024-QAM table through the map window, entry
(a, b) of the model at the window index of ``registers.rst``, so each of them
now fails at the refused start.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Target
     - Checks
     - Length
   * - ``test-tb-qam1024-closed``, ``-closed-mirror``
     - All eight channels at 1024-QAM, 6.92 MBaud, roll-off 0.15, +4,000 ppm
       and +10% carrier (mirrored: -4,000 ppm and -10%), acquired by the
       sequencer from reset. First packet within 50,000 symbols, no lock
       loss or restart, MER at least 44 dB from the testbench and from the
       register.
     - 3,000,000 cycles
   * - ``test-tb-qam1024-pullin``
     - Eight channels at the four corners of +-12% carrier and +-4,000 ppm,
       at 6.92 MBaud (D = 1) and 1.74 MBaud (D = 2). Lock within 50,000
       symbols with no automatic restart. Like the other acquisition runs
       it also asks for the MER target (44 dB) at every corner, which the
       1024-QAM targets state only at +-10% and +-4,000 ppm.
     - 12,000,000 cycles
   * - ``test-tb-qam1024-ser``
     - Eight channels acquired from reset at theory + 1.0 dB, then points at
       theory + 1.0, + 0.5 and + 0 dB with at least 2,000 pooled errors
       each. The crossing of 1e-3 must lie within 1.0 dB of theory, and
       ``ser_judge.py`` requires the 95% interval of that distance to lie
       inside 1.0 dB. The points bracket 1e-3 only when the loss is 0 to
       1.0 dB, so a larger loss fails as an extrapolation.
     - up to 160,000,000 cycles
   * - ``test-tb-qam1024-agc-step``
     - Eight locked channels, linear and decision feedback, 20 dB steps up
       and down, four per channel. No lock event, LOCK.TS held, at most 4
       uncorrectable packets after each step.
     - 6,800,000 cycles
   * - ``test-tb-qam1024-echo``
     - The in-span, long and far echo profiles, linear and decision
       feedback, with the noise burst on two channels. LOCK.TS within
       50,000 symbols. The MER floors are those of the lower orders (30 dB
       with decision feedback), because the equalizer note states no
       1024-QAM figure yet.
     - 5,300,000 cycles

Two values that these runs need are not specified for 1024-QAM, so the
testbench follows the rule of the lower orders and the runs will show
whether the design agrees:

- the built-in AGC setpoint, which the AGC trace of the signal-path runs
  models as 682 x 256 = 174,592 (512 LSBs per level). SETPOINT has 16 bits
  and cannot hold it, so an open-loop start at 1024-QAM fails its setpoint
  check.
- the MER reference P_ref, taken as 1,024 x 682 = 698,368 for the MER
  register check.

The model's chain study (``DH_CHAIN_STUDY=1`` on the model check) includes
1024-QAM at 6.92 MBaud and D = 1. The release 1.0 stage models (bit-exact
decimator, AGC, derotator and 41-tap matched filter, with the reference
interpolator) give 45.8 dB MER on a noiseless signal at the on-time matched
filter outputs, 46.9 dB at the best scale, before any equalizer, where the
1024-QAM error budget gives the fixed error of the whole signal path 50 dB.
The study sets the AGC model to the setpoint of 512 LSBs per level
(174,592), which SETPOINT cannot hold.

The SystemVerilog side of the testbench takes its decision and symbol types
and the bits per symbol from the design's package, so it should follow the
wider decisions and 10-bit symbols once the package carries them. That has
not been tried.

Coverage
--------

The simulator counts no line or branch coverage, so ``make coverage``
builds the same testbench in Verilator 5.052 with ``--coverage-line`` and
``--coverage-user``, runs a set of top-level runs and the unit benches,
merges their counts with ``verilator_coverage --write`` into
``build/coverage/merged.dat`` and reports them per unit with
``dv/scripts/coverage_report.py``. Every point left at zero is written to
``build/coverage/uncovered.txt``. The target fails on a build error, a run
that fails or crashes, a missing or empty coverage file and a line of the
coverage file that the script cannot parse. It also fails when a unit is
below 90% of its lines or of its branches (``COV_GOAL``) or a cover bin is
never hit, and the report then ends with one ``MISS`` line per miss.

A listed miss is written once, in ``COV_FLOORS`` of ``dv/tb/cover.mk``,
with its reason and its current figure as the floor. The unit then fails
only below that floor, and a floor that the unit has outgrown is reported
as a note. No miss is listed on this build.

What Verilator counts
~~~~~~~~~~~~~~~~~~~~~

We read what ``--coverage-line`` records from the coverage file of a small
probe module and of the design. Each point carries its file, line, column,
a kind (``o``) and the source lines it stands for (``S``):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Kind
     - Point
   * - ``block``
     - every process and function body, with the lines of its own statements
   * - ``if``, ``elsif``, ``else``
     - each arm of an if that has an else, with the lines of the arm
   * - ``if``, ``else`` (type ``branch``)
     - an if without an else; the else point has no lines
   * - ``case``
     - each case item, ``default`` included
   * - ``cond_then``, ``cond_else``
     - the two sides of every ``?:`` operator

The line figure of a unit is the share of the source lines named by any of
its points that have a count above zero. The branch figure is the share of
the decision outcomes (``if``, ``elsif``, ``else``, ``case``,
``cond_then`` and ``cond_else`` points) above zero. Counts are merged over
instances and over runs, so a line counts once however many channels or
benches reach it.

An arm that ends in a ``return`` (a saturation clamp such as
``if (value > MAX) return MAX;``, or a case item in a function) always
reads zero in this Verilator: on the probe every such arm read zero
although the probe took each of them. The script lists these arms as not
measured and leaves them out of both figures, rather than counting them as
missed. The implicit else of such an if is counted normally.

The figures leave out, by rule and without line numbers, so that edits to
the RTL do not move them:

- the testbench, the unit benches and the macro models (``rtl/ram/models``)
- assertion code: each module from its ``// ASSERTIONS`` label to
  ``endmodule``, and every ```ifndef SYNTHESIS`` region
- code in a generate branch that no build elaborates, which has no points.
  The top level runs at ``NUM_CHANNELS`` = 8. The unit benches add other
  sizes of their own units (the scheduler and context store at 2 and 8, the
  interpolator, equalizer, frame sync and demapper at 2). A tile choice of
  the RAM wrappers that no build makes is not counted.

Runs
~~~~

The top-level runs reuse the simulator targets' tests, seeds and plusargs,
with the same SRRC set. The register runs time their accesses to exact
edges as they do in the simulator (see the register section), and every
run must print ``TEST PASSED``.

.. list-table::
   :header-rows: 1
   :widths: 22 50 14 14

   * - Run (test)
     - Reaches
     - Cycles
     - CPU time
   * - los (``acq_los``)
     - loss of signal on channel 3 with a retune staged, the sequencer's restart, wait and reacquisition while seven channels run
     - 5,619,273
     - 195 s
   * - seven (``acq_mode_seven``)
     - a mode change beside seven 256-QAM channels in frame lock, then a channel locked at an NCO step of 0.95
     - 3,679,370
     - 224 s
   * - seq (``seq_steps``)
     - all 17 state changes of the sequencer, the PHASE and FRAME limits, OVERRIDE hand-backs
     - 2,205,323
     - 129 s
   * - modes (``acq_modes_start``)
     - each of the 120 mode crosses started, eight at a time
     - 3,893,966
     - 236 s
   * - capture
     - the constellation capture: armed before the start, on every channel, a second START, a START meeting the end of a capture, a restart in mid-capture and a wait for LOCK.EQ_DD
     - 3,621,868
     - 108 s
   * - closed (``closed_loop``)
     - blind acquisition from reset on eight 256-QAM channels at +4,000 ppm and +10% carrier offset
     - 2,182,819
     - 78 s
   * - lms (``stale_lms``)
     - 128 restarts of channel 2 in LMS with decision feedback and the loops
       closed, beside channel 6 cold-started on the same transmitter
     - 2,380,843
     - 77 s
   * - one (``one_channel``)
     - one channel end to end, packets with exactly 8 and 9 byte errors, a 90-degree carrier slip
     - 1,160,546
     - 36 s
   * - counters
     - the error and packet counters against the model, SNAPSHOT meeting a beat or a TLAST
     - 986,109
     - 34 s
   * - irq
     - every STATUS source alone through IRQ_SUMMARY and ``o_irq``, W1C
     - 649,658
     - 22 s
   * - cadence
     - the source within and far beyond the cadence bound
     - 303,392
     - 10 s
   * - mode (``mode_change``)
     - one channel retuned while seven carry 256-QAM
     - 204,160
     - 8 s
   * - trace
     - stage traces on every channel
     - 153,308
     - 5 s
   * - regmap
     - every register's reset value and access type, byte lanes, unmapped
       offsets, refused table writes, writes meeting hardware updates, the
       first cycle after a reset
     - 98,813
     - 3 s
   * - regs (``registers``)
     - reset values and SNAPSHOT
     - 33,997
     - 1 s

Each of these runs reaches a coverage point or a cover bin that the others
miss. We also ran ``all_channels``, ``credit``, ``frame_loss``,
``level_step``, ``block_reset`` and ``mer_register`` in that build, and
all passed, but together they added no point and no bin to the twelve
above, so they are left out. They took 262 s of CPU time in the loaded
eighteen-run measurement. We found them by leaving out one run at a
time, longest first, and merging the rest with the unit benches. A run can
be put back by adding its name and plusargs in ``dv/tb/cover.mk``.

The unit benches run as in their own Verilator targets: ``tb_eq`` with
settings 1 to 8 at two channels and its cover group bound in,
``tb_interp`` and ``tb_timing``, ``tb_rs``, the four scheduler and context-store tops at two and eight
channels, ``tb_ctrl_count``, ``tb_fsync`` and ``tb_demap`` (with the
package copy of ``make test-demap``). Most of them add little to the
top-level runs (the RAM wrappers at two channels, a few interpolator and
counter branches). ``tb_fsync`` alone reaches the frame sync's second byte
per symbol, its hold register, a candidate that locks at once at
FSYNC.HITS of 0 and a group start without its inverted sync byte while the
group is tentative. Without it frame sync stands at 90.0% of lines and
83.3% of branches.

The whole target with the twelve runs took 9 min 11 s of wall time from a
clean build folder with ``make -j2 coverage`` (``COV_BUILD_JOBS`` = 2), on
the shared 8-core machine at a load average of 3 to 10. The top-level
build took 185 s of that and the twelve runs 577 s of CPU time. With all
eighteen runs it had taken 12 min 7 s at a load average of 20 to 29. We
did not measure it on 8 free cores. There the
top-level build and the loss-of-signal run, which depends on it, form the
longest chain. The runs are listed longest first so that a parallel make
starts them first.

Results
~~~~~~~

The goal is 90% of lines and 90% of branches. The line, branch and
cover-bin figures of this build are given in the README under ``make
coverage``.

Cover groups
~~~~~~~~~~~~

``dv/tb/dh_tb_cover.sv`` is bound into ``dh_tb`` by the coverage build only,
so the simulator's build is unchanged. It samples the top-level nets that
the testbench already probes (``chan_enable``, ``chan_mode``,
``chan_lock``, ``seq_state``, the sequencer's restart and loss-of-signal
outputs, the RS decoder's result and the interpolator's tokens) and asks
the transmitter model whether its carrier slip has begun. In the same way
``dv/unit/eq/tb_eq_cover.sv`` is bound into ``tb_eq``, whose coverage
build alone adds ``--coverage-user``. It samples the equalizer's sweep
start (``go`` and the self-hold, revert and cap terms beside it), the leak
of ``dh_eq_gain`` at its read stage and the gear step of ``dh_eq_phase``.
Verilator's ``get_coverage()`` returns 0, so the script reads the bins
from the coverage file.

- ``cg_mode``: order (5) x D (3, the rate band) x filter set (built-in 0.15
  or loaded) x spectral inversion x equalizer (linear or decision feedback),
  sampled at each channel start and mode change, 120 crossed bins.
- ``cg_seq``: the 17 state changes that the sequencer's next-state logic
  can make, sampled on every change of a channel's state.
- ``cg_corner``: a skip (an interpolator input without an interpolant) with
  the timing lock set, and the same at an NCO step of 0.9 or more; a mode
  change while the seven other channels run 256-QAM, and while they are also
  in frame lock; a 90-degree carrier slip reaching a channel in frame lock,
  and frame lock still held 100,000 cycles later; a packet with exactly
  eight bytes corrected and an uncorrectable packet; a sequencer restart
  for loss of signal, the wait for the power, and transport-stream lock
  after it.
- ``cg_eq`` (unit bench): a self-hold triggered toward a higher gain and
  toward a lower gain, a self-restore reverted by a flagged hold, one
  reverted outside LMS without a flagged hold, a capped lock figure, a
  leak step clamped to ``LEAK_MAX`` from a gain above one and from a gain
  below one, and a switch to the narrow gear that loads the averaged phase
  advance (neither decision directed nor after a fallback).

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Bin
     - Hits
     - Run that hits it
   * - skip with the timing lock set
     - 301,408
     - los, closed, lms, irq
   * - skip at an NCO step of 0.9 or more
     - 1,210
     - seven
   * - mode change while seven channels run 256-QAM
     - 1
     - mode
   * - the same with the seven in frame lock
     - 1
     - seven
   * - 90-degree slip on a channel in frame lock
     - 1
     - one
   * - frame lock held 100,000 cycles after the slip
     - 1
     - one
   * - exactly eight bytes corrected
     - 2
     - one, counters
   * - uncorrectable packet
     - 5
     - one, counters, irq
   * - restart for loss of signal
     - 2
     - los, irq
   * - wait for the power to return
     - 2
     - los, irq
   * - transport-stream lock after that restart
     - 1
     - los
   * - self-hold toward a higher gain
     - 56
     - ``tb_eq`` settings 1 to 7
   * - self-hold toward a lower gain
     - 138
     - ``tb_eq`` settings 1 to 7
   * - revert by a flagged hold
     - 2
     - ``tb_eq`` setting 7
   * - revert outside LMS
     - 5
     - ``tb_eq`` settings 5, 6 and 7
   * - figure cap
     - 285
     - ``tb_eq`` settings 1 to 7
   * - leak step at ``LEAK_MAX``, gain above one
     - 2,485
     - ``tb_eq`` settings 1 to 7
   * - leak step at ``-LEAK_MAX``, gain below one
     - 7,076
     - ``tb_eq`` settings 1, 3, 4, 6 and 7
   * - narrow gear from the averaged phase advance
     - 10
     - ``tb_eq`` settings 5 to 8

The seq run reaches all 17 sequencer changes and the modes run all 120
mode bins. The hit counts above of the two corner bins that the seven run
reaches come from a merge of the los, seven, seq, modes and one runs alone
(the other bins' counts are those of the full target before these runs
were added). After the
three runs were added, ``make coverage`` was started once on the shared
machine, on the build before the ring-weighted detector was merged: the
build of the top level took about 30 minutes at a load average of 22, los
and seven passed, and the target was stopped at the
capture run for lack of time. seq, modes and one then ran from the same
model through the rule of ``dv/tb/cover.mk``, and all five passed.

Regions not covered
~~~~~~~~~~~~~~~~~~~

Every point at zero is in ``build/coverage/uncovered.txt``. We looked up
each branch point below in the source. Where the table gives no design
reason, the point is reachable as far as we read, and these runs do not
reach it. None of them is left out of the figures.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Region
     - Reason
   * - ``ctrl/dh_ctrl.sv``: SNAPSHOT and CAPTURE_CTRL naming a channel that
       does not exist
     - a parameter value not built: every 3-bit channel number exists at
       ``NUM_CHANNELS`` = 8 (``test-tb-regmap-two`` reaches it at 2 in the
       simulator)
   * - ``ctrl/dh_seq.sv``: AGC to TRACK on frame lock
     - not reached yet: frame lock before the AGC step ends
   * - ``agc/dh_agc.sv``: the reacquire (gear rule 2), which now enters
       SETTLE with the hold flag (AGC note), and the update count at its
       limit
     - not reached yet: no coverage run takes a reacquire. The live
       setpoint writes of ``test-tb-agc-step-odd-2`` and ``-odd-4`` do, and
       they run outside CI.
   * - ``decim/dh_decim.sv``: the second operand pair at the last pair
       index outside phase 2
     - not reached yet, not analysed further
   * - ``deint/dh_deint.sv``: frame lock lost before the deinterleaver is
       primed
     - not reached yet
   * - ``derot/dh_derot.sv``: the offload count at its limit and the
       offload frequency limits
     - not reached yet
   * - ``interp/dh_ted.sv``: the loop step at its positive limit
     - not reached yet
   * - ``meas/dh_meas_mer.sv``: the accumulator at its limit
     - not reached yet: it needs a mean error energy above 2^20 per
       decision over a window, that is slicer inputs far outside the outer
       points for most of the window, and no run drives that
   * - ``mf/dh_mf.sv``: the slot cycle count held at its end
     - not reached yet
   * - ``pktbuf/dh_pktbuf.sv``: ``default`` of the fix state machine
     - unreachable by design: the four states fill the two-bit state
   * - 58 arms ending in a return (saturation clamps in agc, derot, eq,
       interp, meas and mf, and the order tables of ``dh_derot_pkg``)
     - not measured by Verilator, listed in ``uncovered.txt``

Netlist checks
--------------

The netlist of the whole block is checked in two ways, both outside CI
because each takes far longer than two minutes.

Equivalence. ``make equiv-synth`` proves the netlist of ``make synth``
(``build/syn/netlist.v``, ASAP7 slow-corner RVT cells, every register in its
own polarity) equal to the RTL, with the inner stages of that synthesis as
hints. ``make equiv-routed`` does the same for the routed netlist of ``make
pnr``, or for the one named by ``ROUTED_NETLIST``, with the taps, fillers and
decaps left out since they have no pins. ``make equiv`` runs both. The
macros are library cells on both sides, so they are compared at their
pins. Registers are matched freely, ``i_clk`` is the only clock, the
comparison starts after ``i_rst_n`` has been held low for two clocks, and
an x of the RTL must be matched whatever value it takes. Only a proof
passes, and an answer not found within ``EQUIV_BUDGET_S`` (3,000 s) fails.

Gate-level runs. ``make gate-sim`` runs ``test-tb-trace`` on the netlist of
the whole block, the routed one where ``ROUTED_NETLIST`` exists and the
synthesized one otherwise, in the simulator in four states from X, with no
random start. The cells come from the kit's RVT models with their specify
blocks off, and the macros from ``rtl/ram/models``. ``make gate-sim-one``
runs ``test-tb-one`` the same way, which carries 41 packets to the output
port. The file list ``dv/tb/tb_gate.f`` puts the stand-in ``dh_tb_gate`` in
place of ``dh_demod``, and it does the following:

- The netlist, its top renamed on a copy in ``build/gate``, drives every
  port of the testbench.
- The RTL runs beside it on the same inputs, also from X, and drives the
  stage probes, because the netlist keeps none of the token wires.
- On every falling clock edge from the first reset edge on, every output
  bit that the RTL holds known must equal the netlist's.
- From the first cycle after reset, ``o_s_tready``, ``o_m_tvalid``,
  ``o_pready``, ``o_pslverr`` and ``o_irq`` must be known in every cycle,
  and so must TDATA, TLAST, TDEST and TUSER while TVALID is high and
  PRDATA while PREADY is high.

The stage traces therefore check the RTL beside the netlist, and the
netlist is held to them only through its ports. In the trace run no
packet reaches the output (the frame sync sees no bytes), so the ports
that carry traffic there are TREADY, APB and the interrupt.

Results
~~~~~~~

The netlists of this build are those of ``make synth`` and of the ``make
pnr`` run that the README gives. Each proof holds for a start from reset,
with registers matched freely rather than one to one, and its glitch guard
on clocks and resets is a best-effort check only. The wall times are from a
machine that other runs loaded, so they are upper figures.

.. list-table::
   :header-rows: 1
   :widths: 20 18 44 18

   * - Target
     - Netlist
     - Result
     - Wall time
   * - ``equiv-synth``
     - synthesized
     - Equivalent after reset (exit 0), 29 macros compared at their pins
     - 1,650 s
   * - ``equiv-routed``
     - routed
     - Equivalent after reset (exit 0), 29 macros compared at their pins
     - 416 s
   * - ``gate-sim``
     - routed
     - Passed: 153,302 cycles, no port mismatch, every control output known
       from cycle 20
     - 212 s
   * - ``gate-sim-one``
     - routed
     - Passed: 1,160,546 cycles, 41 packets checked at the output port, one
       with TEI (the packet that the run plants with nine byte errors), no
       mismatch
     - 765 s

The gate-level runs were not made on the synthesized netlist of this build.

No run showed an x at a port that the RTL held known, so no register
without reset was found to feed control. To see that the checks can fail,
the driver of ``o_pready`` was cut in a copy of a routed netlist and the
trace run was started for 3,000 cycles by hand. The port comparison and the
check of known control outputs failed in every cycle they cover, and so did
the testbench's reset assertion.

The MER unit's guard assertion once indexed its counters with a channel tag
that no reset sets, so in a four-state run it failed until the first
decision. It is now qualified with a valid decision, and it runs beside the
netlist like every other assertion.

Runs on this build
------------------

The results sections above give this build wherever a row does not name
an earlier one. The runs made on this build are the closed-loop and
pull-in seeds, the lock-detector and mixed-order runs, the loss-of-signal
runs, the mode sweep, ``test-tb-seq-steps``, the AGC step runs on
seeds 1 to 4, ``test-tb-agc-step-odd`` and ``-double``, the closed-loop
SER runs, the drift runs, every echo run on seeds 1 to 8, the two-channel
level-step, setpoint, drift, burst and frame-lock-fall runs on the seeds
that their rows give, and ``test-tb-mode-load-long``. The listed failures
outside ``make test`` were checked with ``dv/scripts/run_tests.py``.

Every run of ``make test`` passed on this build's RTL, or failed in its
listed checks alone, and the release SER runs, the equivalence checks and
the gate-level runs on the routed netlist were made on it (the layout and
synthesis figures are in the layout note). This plan gives no figures of
this build for the stale-data, neighbour, edge SER, ratio-end and
mode-load runs, ``test-tb-mode-seven``, the slip, skip and time-limit
runs beyond their pass in ``make test``, and the other seeds of
``test-tb-agc-step-256-1``, ``-1p5``, ``-6``, ``-10`` and ``-15``.
