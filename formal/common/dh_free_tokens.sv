// Tokens in the scheduler's slot order whose epoch and content are free inputs.
module dh_free_tokens
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_data_valid,  // content of the token of this cycle, if any
    input  logic   i_strobe,
    input  logic   i_hold,
    input  epoch_t i_epoch,
    input  cplx_t  i_data,
    output logic   o_tok_valid,
    output tok_t   o_tok
);

  beat_hdr_t hdr;

  dh_slot_tokens #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_slots (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_tok_valid(o_tok_valid),
      .o_hdr      (hdr),
      .o_slot_chan()
  );

  always_comb begin
    o_tok = '0;
    o_tok.hdr = hdr;
    o_tok.hdr.epoch = i_epoch;
    o_tok.data_valid = i_data_valid;
    o_tok.strobe = i_data_valid && i_strobe;
    o_tok.hold = i_hold;
    o_tok.data = i_data_valid ? i_data : '0;
  end

endmodule
