// Deinterleaver fed bytes at least three cycles apart, with its outputs read only where valid.
module dh_deint_spaced
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CHANNELS-1:0] i_restart,
    input logic [NUM_CHANNELS-1:0] i_lock,

    input logic  i_byte_valid,
    input byte_t i_byte,

    output logic  o_byte_valid,
    output byte_t o_byte,

    output logic        o_lost_valid,
    output chan_t       o_lost_chan,
    output logic  [3:0] o_lost_count
);

  // INPUT SPACING
  // The unit's input rule (a_byte_spacing): a byte is taken only two idle
  // cycles after the last one.
  logic [1:0] gap_r;
  logic byte_valid;

  assign byte_valid = i_byte_valid && (gap_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
    end else begin
      gap_r <= byte_valid ? 2'd2 : ((gap_r == '0) ? '0 : gap_r - 2'd1);
    end
  end

  // UNIT
  byte_t       byte_out;
  chan_t       lost_chan;
  logic  [3:0] lost_count;

  dh_deint #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_deint (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (i_restart),
      .i_lock      (i_lock),
      .i_byte_valid(byte_valid),
      .i_byte      (i_byte),
      .o_byte_valid(o_byte_valid),
      .o_byte      (byte_out),
      .o_lost_valid(o_lost_valid),
      .o_lost_chan (lost_chan),
      .o_lost_count(lost_count)
  );

  assign o_byte       = o_byte_valid ? byte_out : '0;
  assign o_lost_chan  = o_lost_valid ? lost_chan : '0;
  assign o_lost_count = o_lost_valid ? lost_count : '0;

endmodule
