// Every read of a stage's working or retired set serves a beat of the set's own channel, and every write comes with such a read.
module dh_ctx_read_props
  import dh_pkg::*;
#(
    parameter int READS = 1,
    parameter int HISTORY = 16,
    parameter logic [8*READS-1:0] DELAYS = '0  // byte r: cycles from the beat's token to read r
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_tok_valid,
    input chan_t             i_tok_chan,
    input logic  [READS-1:0] i_work_read,     // read r takes the working set now
    input logic  [READS-1:0] i_retired_read,  // read r takes the retired set now
    input logic              i_work_we,
    input logic              i_retired_we,
    input chan_t             i_work_chan,
    input chan_t             i_retired_chan,
    input logic              i_retired_open
);

  // TOKENS OF THE LAST CYCLES
  // Entry k is the token k cycles back, entry 0 the one at the input now.
  logic  [HISTORY-1:0] valid_r;
  chan_t [HISTORY-1:0] chan_r;
  logic  [HISTORY-1:0] valid;
  chan_t [HISTORY-1:0] chan;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      chan_r  <= '0;
    end else begin
      valid_r <= valid;
      chan_r  <= chan;
    end
  end

  always_comb begin
    valid = {valid_r[HISTORY-2:0], i_tok_valid};
    chan  = {chan_r[HISTORY-2:0], i_tok_chan};
  end

  // PROPERTIES OF ONE EXPRESSION
  // A stage writes a set back in the cycle in which it reads the fields it
  // changes, so each write must meet a read of the same set.
  a_work_write_read :
  assert property (@(posedge i_clk) !(i_rst_n && i_work_we) || (|i_work_read));

  a_retired_write_read :
  assert property (@(posedge i_clk) !(i_rst_n && i_retired_we) || (|i_retired_read));

  for (genvar r = 0; r < READS; r++) begin : g_read
    localparam int DELAY = int'(DELAYS[8*r+:8]);

    a_work_read_own :
    assert property (@(posedge i_clk)
      !(i_rst_n && i_work_read[r]) || (valid[DELAY] && (i_work_chan == chan[DELAY])));

    a_retired_read_own :
    assert property (@(posedge i_clk)
      !(i_rst_n && i_retired_read[r]) || (valid[DELAY] && i_retired_open && (i_retired_chan == chan[DELAY])));

    // CONCURRENT FORM
`ifndef FORMAL
    sa_work_read_own :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_work_read[r] |-> valid[DELAY] && (i_work_chan == chan[DELAY]))
    else $error("dh_ctx_read_props: read %0d of the working set outside its beat's channel", r);

    sa_retired_read_own :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retired_read[r] |-> valid[DELAY] && i_retired_open && (i_retired_chan == chan[DELAY]))
    else
      $error(
          "dh_ctx_read_props: read %0d of the retired set outside its beat's channel or window", r
      );
`endif
  end

endmodule
