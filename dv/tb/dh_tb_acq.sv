// Acquisition probe: decisions, symbols, restarts and interpolator skips per channel, handed to software.
module dh_tb_acq
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_interp_in_valid,
    input tok_t                    i_interp_in,
    input logic                    i_interp_out_valid,
    input tok_t                    i_interp_out,
    input logic                    i_dec_valid,
    input dec_t                    i_dec,
    input logic                    i_sym_valid,
    input sym_t                    i_sym,
    input logic [NUM_CHANNELS-1:0] i_restart,
    input int                      i_sink_count,
    input int                      i_sink_chan
);

  import "DPI-C" function void dh_acq_decision(
    input int chan,
    input int epoch,
    input int slicer_re,
    input int slicer_im,
    input int re,
    input int im,
    input int hold,
    input int skips,
    input int inputs,
    input int cycle
  );
  import "DPI-C" function void dh_acq_symbol(
    input int chan,
    input int epoch,
    input int bits,
    input int nbits
  );
  import "DPI-C" function void dh_acq_restart(
    input int chan,
    input int cycle
  );
  import "DPI-C" function void dh_acq_restart_settled(input int chan);

  localparam int SETTLE_CYCLES = 4096;  // old-epoch bytes still in flight after a restart

  longint cycle = 0;

  // SKIPS
  // An interpolator input sample ends at most one output interval, so the
  // inputs without an interpolant are the inputs minus the outputs.
  int skips[NUM_CHANNELS];
  int inputs[NUM_CHANNELS];
  initial foreach (skips[c]) skips[c] = 0;
  initial foreach (inputs[c]) inputs[c] = 0;
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (i_interp_in_valid && i_interp_in.data_valid) begin
        skips[int'(i_interp_in.hdr.chan)]++;
        inputs[int'(i_interp_in.hdr.chan)]++;
      end
      if (i_interp_out_valid && i_interp_out.data_valid) skips[int'(i_interp_out.hdr.chan)]--;
    end
  end

  // DECISIONS AND SYMBOLS
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (i_rst_n && i_dec_valid)
      dh_acq_decision(int'(i_dec.chan), int'(i_dec.epoch), int'(i_dec.slicer_in.re),
                      int'(i_dec.slicer_in.im), int'(i_dec.re), int'(i_dec.im), int'(i_dec.hold),
                      skips[int'(i_dec.chan)], inputs[int'(i_dec.chan)], int'(cycle));
    if (i_rst_n && i_sym_valid)
      dh_acq_symbol(int'(i_sym.chan), int'(i_sym.epoch), int'(i_sym.bits), int'(i_sym.nbits));
  end

  // RESTARTS
  // The model's back end is flushed once the channel's old bytes have drained
  // and no packet of it is open at the sink, because only a packet already
  // started on the output survives a restart.
  longint settle_at[NUM_CHANNELS];
  initial foreach (settle_at[c]) settle_at[c] = -1;
  always @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (i_rst_n && i_restart[c]) begin
        dh_acq_restart(c, int'(cycle));
        settle_at[c] = cycle + SETTLE_CYCLES;
      end else if (settle_at[c] >= 0 && cycle >= settle_at[c] &&
                   !(i_sink_count > 0 && i_sink_chan == c)) begin
        dh_acq_restart_settled(c);
        settle_at[c] = -1;
      end
    end
  end

endmodule
