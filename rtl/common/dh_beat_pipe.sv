// Beat tokens delayed through a stage, one register per cycle.
module dh_beat_pipe
  import dh_pkg::*;
#(
    parameter int STAGES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_valid,
    input tok_t i_tok,

    // Stage k holds the token in its k-th cycle after arrival
    output logic [STAGES:1] o_valid,
    output tok_t [STAGES:1] o_tok
);

  logic [STAGES:1] valid_r;
  tok_t [STAGES:1] tok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r[1] <= i_valid;
      for (int stage = 2; stage <= STAGES; stage++) begin
        valid_r[stage] <= valid_r[stage-1];
      end
    end
  end

  // Token fields carry no control state, so they are not reset.
  always_ff @(posedge i_clk) begin
    tok_r[1] <= i_tok;
    for (int stage = 2; stage <= STAGES; stage++) begin
      tok_r[stage] <= tok_r[stage-1];
    end
  end

  assign o_valid = valid_r;
  assign o_tok   = tok_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (STAGES < 1) begin : g_stages_check
    $error("dh_beat_pipe: STAGES must be at least 1");
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid |-> ##STAGES o_valid[STAGES])
  else $error("dh_beat_pipe: token lost in the pipeline");
`endif

endmodule
