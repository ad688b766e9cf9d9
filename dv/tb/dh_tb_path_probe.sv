// Decisions, stage outputs and restart pulses handed to the signal-path checks.
module dh_tb_path_probe
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_sched_valid,
    input tok_t                    i_sched,
    input logic                    i_decim_valid,
    input tok_t                    i_decim,
    input logic                    i_agc_valid,
    input tok_t                    i_agc,
    input logic                    i_interp_valid,
    input tok_t                    i_interp,
    input logic                    i_derot_valid,
    input tok_t                    i_derot,
    input logic                    i_mf_valid,
    input tok_t                    i_mf,
    input logic                    i_dec_valid,
    input dec_t                    i_dec,
    input logic [NUM_CHANNELS-1:0] i_restart
);

  import "DPI-C" function void dh_path_token(
    input int stage,
    input int chan,
    input int epoch,
    input int data_valid,
    input int strobe,
    input int re,
    input int im,
    input int cycle
  );
  import "DPI-C" function void dh_path_decision(
    input int chan,
    input int epoch,
    input int in_re,
    input int in_im,
    input int re,
    input int im,
    input int hold,
    input int cycle
  );
  import "DPI-C" function void dh_path_restart(
    input int chan,
    input int cycle
  );

  bit enable = 0;  // decisions and restart pulses
  bit tokens = 0;  // sample tokens as well
  int cycle = 0;

  initial begin
    enable = $test$plusargs("path_probe");
    tokens = $test$plusargs("path_tokens");
  end

  // Stage numbers follow the token order: scheduler 0 to matched filter 5.
  function automatic void token(int stage, tok_t tok);
    dh_path_token(stage, int'(tok.hdr.chan), int'(tok.hdr.epoch), int'(tok.data_valid),
                  int'(tok.strobe), int'(tok.data.re), int'(tok.data.im), cycle);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
    if (i_rst_n && enable) begin
      for (int c = 0; c < NUM_CHANNELS; c++) if (i_restart[c]) dh_path_restart(c, cycle);
      if (tokens) begin
        if (i_sched_valid && i_sched.data_valid) token(0, i_sched);
        if (i_decim_valid && i_decim.data_valid) token(1, i_decim);
        if (i_agc_valid && i_agc.data_valid) token(2, i_agc);
        if (i_interp_valid && i_interp.data_valid) token(3, i_interp);
        if (i_derot_valid && i_derot.data_valid) token(4, i_derot);
        if (i_mf_valid && i_mf.data_valid) token(5, i_mf);
      end
      if (i_dec_valid)
        dh_path_decision(int'(i_dec.chan), int'(i_dec.epoch), int'(i_dec.slicer_in.re),
                         int'(i_dec.slicer_in.im), int'(i_dec.re), int'(i_dec.im), int'(i_dec.hold),
                         cycle);
    end
  end

endmodule
