// Beat headers of the scheduler's fixed slot order, for harnesses of the stages behind it.
module dh_slot_tokens
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    output logic                 o_tok_valid,
    output beat_hdr_t            o_hdr,        // epoch left at zero
    output logic      [CH_W-1:0] o_slot_chan
);

  // One token every BEAT_CYCLES cycles from reset, SLOT_BEATS to a slot, the
  // slots in channel order
  logic [1:0] phase_r;
  logic [BEAT_W-1:0] beat_r;
  logic [CH_W-1:0] slot_chan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      beat_r <= '0;
      slot_chan_r <= '0;
    end else begin
      phase_r <= (phase_r == 2'(BEAT_CYCLES - 1)) ? '0 : phase_r + 1'b1;
      if (o_tok_valid) begin
        beat_r <= beat_r + 1'b1;
        if (beat_r == BEAT_W'(SLOT_BEATS - 1)) slot_chan_r <= slot_chan_r + 1'b1;
      end
    end
  end

  assign o_tok_valid = i_rst_n && (phase_r == '0);
  assign o_slot_chan = slot_chan_r;

  always_comb begin
    o_hdr = '0;
    o_hdr.chan = chan_t'(slot_chan_r);
    o_hdr.beat = beat_r;
    o_hdr.first = (beat_r == '0);
    o_hdr.last = (beat_r == BEAT_W'(SLOT_BEATS - 1));
  end

endmodule
