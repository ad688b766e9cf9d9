// Stage traces between the datapath units, checked against the reference model.
module dh_tb_trace
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_mf_valid,
    input tok_t                     i_mf,
    input logic                     i_dec_valid,
    input dec_t                     i_dec,
    input logic                     i_sym_valid,
    input sym_t                     i_sym,
    input logic                     i_fsync_valid,
    input byte_t                    i_fsync,
    input logic                     i_deint_valid,
    input byte_t                    i_deint,
    input mode_t                    i_mode       [NUM_CHANNELS],
    input logic  [NUM_CHANNELS-1:0] i_restart
);

  import "DPI-C" function int dh_dpi_demap(
    input int chan,
    input int epoch,
    input int re,
    input int im
  );

  import "DPI-C" function void dh_dpi_demap_restart(input int chan);

  import "DPI-C" function void dh_dpi_trace_symbol(
    input int chan,
    input int epoch,
    input int bits,
    input int nbits
  );
  import "DPI-C" function int dh_dpi_trace_fsync(
    input int chan,
    input int epoch,
    input int data,
    input int sop,
    input int group
  );
  import "DPI-C" function int dh_dpi_trace_deint(
    input int chan,
    input int epoch,
    input int data,
    input int sop,
    input int group
  );
  import "DPI-C" function int dh_dpi_trace_back_report();

  // Decision-directed MER per channel, from the slicer input and its decision
  real mer_signal                                             [NUM_CHANNELS];
  real mer_error                                              [NUM_CHANNELS];
  int  decisions                                              [NUM_CHANNELS];
  int  mer_skip = 3000;  // decisions left out after the start

  // Symbol errors against the transmitter. With fresh equalizer taps decision
  // d of a channel carries transmitted symbol d - SER_OFFSET: the first
  // on-time interpolant is k = -4, the matched filter is centred 20 T/2
  // samples back and the centre tap 16 more.
  import "DPI-C" function int dh_dpi_tx_symbol(
    input  int chan,
    input  int k,
    output int re,
    output int im
  );
  localparam int SER_OFFSET = 20;
  bit     check_ser = 0;
  longint ser_symbols    [NUM_CHANNELS];
  longint ser_errors     [NUM_CHANNELS];

  // Equalizer with fresh taps held: the slicer input of a symbol is the
  // on-time filter output eight symbols earlier, and the decision follows
  // the slicer rule of the order.
  bit     check_eq = 0;
  int     eq_checked = 0;
  int     eq_errors = 0;
  cplx_t  ontime         [NUM_CHANNELS]                                                  [$];
  int     ontime_epoch   [NUM_CHANNELS];
  int     stale_epoch    [NUM_CHANNELS];  // decisions of this epoch left after a restart

  function automatic int slice(int s, int order);
    int level, limit;
    limit = order == 0 ? 3 : order == 1 ? 5 : order == 2 ? 7 : order == 3 ? 11 : 15;
    level = 2 * (s >>> 10) + 1;
    return level > limit ? limit : level < -limit ? -limit : level;
  endfunction

  bit     check_back = 0;
  int     back_errors = 0;
  bit     check_demap = 0;
  int     demap_checked = 0;
  int     demap_errors = 0;
  int     expected_bits     [NUM_CHANNELS][$];
  int     expected_nbits    [NUM_CHANNELS][$];
  longint expected_from     [NUM_CHANNELS][$];  // decision cycle, epoch and levels, for the log
  longint cycle = 0;

  function automatic int report_back();
    return check_back ? dh_dpi_trace_back_report() : 0;
  endfunction

  initial
    foreach (decisions[c]) begin
      decisions[c]  = 0;
      mer_signal[c] = 0.0;
      mer_error[c]  = 0.0;
    end

  always @(posedge i_clk) begin
    if (i_rst_n && i_dec_valid) begin
      int chan;
      real dr, di, er, ei;
      chan = int'(i_dec.chan);
      decisions[chan]++;
      if (check_ser && decisions[chan] > mer_skip) begin
        int tr, ti;
        if (dh_dpi_tx_symbol(chan, decisions[chan] - 1 - SER_OFFSET, tr, ti) != 0) begin
          ser_symbols[chan]++;
          ser_errors[chan] += longint'(tr != int'(i_dec.re) || ti != int'(i_dec.im));
        end
      end
      if (decisions[chan] > mer_skip) begin
        dr = 512.0 * real'(i_dec.re);
        di = 512.0 * real'(i_dec.im);
        er = real'(i_dec.slicer_in.re) - dr;
        ei = real'(i_dec.slicer_in.im) - di;
        mer_signal[chan] += dr * dr + di * di;
        mer_error[chan] += er * er + ei * ei;
      end
    end
  end

  // Returns the channels below mer_min (dB); a channel without enough
  // decisions to measure counts as below.
  function automatic int report_mer(real mer_min, bit check);
    int below = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      real mer;
      if (decisions[c] <= mer_skip || mer_error[c] == 0.0) begin
        if (check) begin
          below++;
          $display("channel %0d: %0d decisions, too few to measure MER", c, decisions[c]);
        end
        continue;
      end
      mer = 10.0 * $log10(mer_signal[c] / mer_error[c]);
      $display("channel %0d: %0d decisions, MER %0.1f dB over those after the first %0d", c,
               decisions[c], mer, mer_skip);
      if (check && mer < mer_min) begin
        below++;
        $error("channel %0d: MER %0.1f dB below the target of %0.1f dB", c, mer, mer_min);
      end
    end
    return below;
  endfunction

  // Symbol error rate per channel against ser_max; a channel without
  // measured symbols counts as failing.
  function automatic int report_ser(real ser_max);
    int failing = 0;
    if (!check_ser) return 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      real rate;
      if (ser_symbols[c] == 0) continue;
      rate = real'(ser_errors[c]) / real'(ser_symbols[c]);
      $display("channel %0d: %0d symbol errors in %0d symbols, SER %0.2e", c, ser_errors[c],
               ser_symbols[c], rate);
      if (ser_max >= 0.0 && rate > ser_max) begin
        failing++;
        $error("channel %0d: SER %0.2e above %0.2e", c, rate, ser_max);
      end
    end
    return failing;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (ontime[c]) begin
        ontime[c].delete();
        ontime_epoch[c] = -1;
        stale_epoch[c]  = -1;
      end
    end else if (check_eq) begin
      // Decisions of the old epoch that leave after a restart are stale and
      // their values are free, because their symbols may meet the fresh context.
      for (int c = 0; c < NUM_CHANNELS; c++) if (i_restart[c]) stale_epoch[c] = ontime_epoch[c];
      if (i_mf_valid && i_mf.data_valid && i_mf.strobe) begin
        int chan;
        chan = int'(i_mf.hdr.chan);
        if (int'(i_mf.hdr.epoch) != ontime_epoch[chan]) begin
          ontime[chan].delete();
          ontime_epoch[chan] = int'(i_mf.hdr.epoch);
          repeat (8) ontime[chan].push_back('0);
        end
        ontime[chan].push_back(i_mf.data);
      end
      if (i_dec_valid && int'(i_dec.epoch) == ontime_epoch[int'(i_dec.chan)] &&
          int'(i_dec.epoch) != stale_epoch[int'(i_dec.chan)]) begin
        int chan, order, er, ei, sr, si, limit;
        cplx_t expected;
        chan  = int'(i_dec.chan);
        order = int'(i_mode[chan].order);
        if (ontime[chan].size() == 0) begin
          eq_errors++;
          $error("trace eq: decision on channel %0d without an on-time sample", chan);
        end else begin
          expected = ontime[chan].pop_front();
          sr = int'(expected.re);
          si = int'(expected.im);
          er = slice(sr, order);
          ei = slice(si, order);
          // cross orders: the larger axis keeps its level, the other moves to the corner limit
          limit = order == 1 ? 3 : 7;
          if ((order == 1 || order == 3) && (er > limit || er < -limit) && (ei > limit || ei < -limit)) begin
            if ((sr ^ (sr >>> 31)) >= (si ^ (si >>> 31))) ei = ei > 0 ? limit : -limit;
            else er = er > 0 ? limit : -limit;
          end
          eq_checked++;
          if (i_dec.slicer_in != expected || int'(i_dec.re) != er || int'(i_dec.im) != ei) begin
            eq_errors++;
            if (eq_errors < 10)
              $error(
                  "trace eq: channel %0d slicer input (%0d, %0d) decision (%0d, %0d), expected (%0d, %0d) (%0d, %0d)",
                  chan,
                  i_dec.slicer_in.re,
                  i_dec.slicer_in.im,
                  i_dec.re,
                  i_dec.im,
                  sr,
                  si,
                  er,
                  ei
              );
          end
        end
      end
    end
  end

  // FRAME SYNC AND DEINTERLEAVER
  // The design's symbols drive the model's frame sync, and the design's
  // frame-sync bytes drive the model's deinterleaver, so each unit is
  // compared on its own inputs.
  always @(posedge i_clk) begin
    if (i_rst_n && check_back) begin
      if (i_sym_valid)
        dh_dpi_trace_symbol(int'(i_sym.chan), int'(i_sym.epoch), int'(i_sym.bits),
                            int'(i_sym.nbits));
      if (i_fsync_valid)
        back_errors += 1 - dh_dpi_trace_fsync(
            int'(i_fsync.chan),
            int'(i_fsync.epoch),
            int'(i_fsync.data),
            int'(i_fsync.sop),
            int'(i_fsync.group)
        );
      if (i_deint_valid)
        back_errors += 1 - dh_dpi_trace_deint(
            int'(i_deint.chan),
            int'(i_deint.epoch),
            int'(i_deint.data),
            int'(i_deint.sop),
            int'(i_deint.group)
        );
    end
  end

  // DEMAPPER
  // Every decision goes through the model's demapper; the outputs of a
  // channel must follow in order with the same bits.
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      foreach (expected_bits[c]) begin
        expected_bits[c].delete();
        expected_nbits[c].delete();
        expected_from[c].delete();
      end
    end else if (check_demap) begin
      // A restart in the cycle of a decision resets the previous quadrant
      // before that decision is decoded, whatever the epoch of the decisions
      // still in flight.
      for (int c = 0; c < NUM_CHANNELS; c++) if (i_restart[c]) dh_dpi_demap_restart(c);
      if (i_dec_valid) begin
        int chan;
        chan = int'(i_dec.chan);
        expected_bits[chan].push_back(dh_dpi_demap(
                                      chan, int'(i_dec.epoch), int'(i_dec.re), int'(i_dec.im)));
        expected_nbits[chan].push_back(int'(qam_bits(i_mode[chan].order)));
        expected_from[chan].push_back({cycle[39:0], 8'(i_dec.epoch), 8'(i_dec.re), 8'(i_dec.im)});
      end

      if (i_sym_valid) begin
        int chan;
        chan = int'(i_sym.chan);
        if (expected_bits[chan].size() == 0) begin
          demap_errors++;
          $error("trace demap: symbol on channel %0d without a decision", chan);
        end else begin
          int bits, nbits;
          longint from;
          bits  = expected_bits[chan].pop_front();
          nbits = expected_nbits[chan].pop_front();
          from  = expected_from[chan].pop_front();
          demap_checked++;
          if (int'(i_sym.bits) != bits || int'(i_sym.nbits) != nbits) begin
            demap_errors++;
            if (demap_errors < 20)
              $error(
                  "trace demap: channel %0d bits %0h/%0d, model %0h/%0d, decision (%0d, %0d) epoch %0d at cycle %0d, symbol epoch %0d",
                  chan,
                  i_sym.bits,
                  i_sym.nbits,
                  bits,
                  nbits,
                  $signed(
                      from[15:8]
                  ),
                  $signed(
                      from[7:0]
                  ),
                  from[23:16],
                  from[63:24],
                  i_sym.epoch
              );
          end
        end
      end
    end
  end

endmodule
