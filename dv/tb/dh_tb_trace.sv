// Stage traces between the datapath units, checked against the reference model.
module dh_tb_trace
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_dec_valid,
    input dec_t  i_dec,
    input logic  i_sym_valid,
    input sym_t  i_sym,
    input mode_t i_mode     [NUM_CHANNELS]
);

  import "DPI-C" function int dh_dpi_demap(
    input int chan,
    input int epoch,
    input int re,
    input int im
  );

  bit     check_demap = 0;
  int     demap_checked = 0;
  int     demap_errors = 0;
  int     expected_bits     [NUM_CHANNELS][$];
  int     expected_nbits    [NUM_CHANNELS][$];
  longint cycle = 0;

  // DEMAPPER
  // Every decision goes through the model's demapper; the outputs of a
  // channel must follow in order with the same bits.
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      foreach (expected_bits[c]) begin
        expected_bits[c].delete();
        expected_nbits[c].delete();
      end
    end else if (check_demap) begin
      if (i_dec_valid) begin
        int chan;
        chan = int'(i_dec.chan);
        expected_bits[chan].push_back(dh_dpi_demap(
                                      chan, int'(i_dec.epoch), int'(i_dec.re), int'(i_dec.im)));
        expected_nbits[chan].push_back(int'(qam_bits(i_mode[chan].order)));
      end
      if (i_sym_valid) begin
        int chan;
        chan = int'(i_sym.chan);
        if (expected_bits[chan].size() == 0) begin
          demap_errors++;
          $error("trace demap: symbol on channel %0d without a decision", chan);
        end else begin
          int bits, nbits;
          bits  = expected_bits[chan].pop_front();
          nbits = expected_nbits[chan].pop_front();
          demap_checked++;
          if (int'(i_sym.bits) != bits || int'(i_sym.nbits) != nbits) begin
            demap_errors++;
            if (demap_errors < 20)
              $error(
                  "trace demap: channel %0d bits %0h/%0d, model %0h/%0d",
                  chan,
                  i_sym.bits,
                  i_sym.nbits,
                  bits,
                  nbits
              );
          end
        end
      end
    end
  end

endmodule
