// A stage's use of its context store: each swap follows the slot's first token, and each write lands in the set of the channel that made it.
module dh_ctx_use_props
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    parameter int SWAP_DELAY = 0,  // cycles from the slot's first token at the stage input to the swap
    parameter logic [15:0] WORK_WRITE_DELAYS = 16'h0008  // bit k: a token k cycles back may write the working set
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_tok_valid,
    input tok_t  i_tok,
    input logic  i_swap,
    input chan_t i_swap_chan,
    input chan_t i_work_chan,
    input logic  i_work_we,
    input logic  i_retired_open,
    input logic  i_retired_we
);

  localparam int HISTORY = 16;

  // TOKENS OF THE LAST CYCLES
  // Entry k is the token k cycles back, entry 0 the one at the input now.
  logic  [HISTORY-1:0] valid_r;
  logic  [HISTORY-1:0] first_r;
  chan_t [HISTORY-1:0] chan_r;
  logic  [HISTORY-1:0] valid;
  logic  [HISTORY-1:0] first;
  chan_t [HISTORY-1:0] chan;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      first_r <= '0;
      chan_r  <= '0;
    end else begin
      valid_r <= valid;
      first_r <= first;
      chan_r  <= chan;
    end
  end

  always_comb begin
    valid = {valid_r[HISTORY-2:0], i_tok_valid};
    first = {first_r[HISTORY-2:0], i_tok_valid && i_tok.hdr.first};
    chan  = {chan_r[HISTORY-2:0], i_tok.hdr.chan};
  end

  logic write_owned;

  always_comb begin
    write_owned = 1'b0;
    for (int k = 0; k < HISTORY; k++) begin
      if (WORK_WRITE_DELAYS[k] && valid[k] && (chan[k] == i_work_chan)) write_owned = 1'b1;
    end
  end

  // PROPERTIES OF ONE EXPRESSION
  a_swap_at_first_token :
  assert property (@(posedge i_clk)
    !i_rst_n || ((i_swap == first[SWAP_DELAY]) && (!i_swap || (i_swap_chan == chan[SWAP_DELAY]))));

  a_working_write_owned :
  assert property (@(posedge i_clk) !(i_rst_n && i_work_we) || write_owned);

  a_retired_write_open :
  assert property (@(posedge i_clk) !(i_rst_n && i_retired_we) || i_retired_open);

  // CONCURRENT FORM
`ifndef FORMAL
  sa_swap_at_first_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_swap |-> first[SWAP_DELAY] && (i_swap_chan == chan[SWAP_DELAY]))
  else $error("dh_ctx_use_props: swap without the slot's first token");

  sa_working_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_work_we |-> write_owned)
  else $error("dh_ctx_use_props: working-set write of channel %0d by no token of it", i_work_chan);

  sa_retired_write_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retired_we |-> i_retired_open)
  else $error("dh_ctx_use_props: retired-set write outside the drain window");
`endif

endmodule
