// One interpolator at two channels with tokens in slot order and free content, settings, restarts and timing posts.
module dh_interp_read_harness
  import dh_pkg::*;
  import dh_interp_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_CHANNELS-1:0] i_restart,
    input mode_t [NUM_CHANNELS-1:0] i_mode,
    input loopctl_t [NUM_CHANNELS-1:0] i_loopctl,
    input logic i_data_valid,  // content of the token of this cycle, if any
    input logic i_strobe,
    input logic i_hold,
    input epoch_t i_epoch,
    input cplx_t i_data,
    input logic i_tim_valid,
    input chan_t i_tim_chan,
    input logic signed [TIM_W-1:0] i_tim_prop,
    input logic signed [TIM_W-1:0] i_tim_integ
);

  // TOKENS
  logic tok_valid;
  tok_t tok;

  dh_free_tokens #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_tokens (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_data_valid(i_data_valid),
      .i_strobe    (i_strobe),
      .i_hold      (i_hold),
      .i_epoch     (i_epoch),
      .i_data      (i_data),
      .o_tok_valid (tok_valid),
      .o_tok       (tok)
  );

  // STAGE
  /* verilator lint_off UNUSEDSIGNAL */
  logic  out_valid;
  tok_t  out;
  logic  clamp_valid;
  chan_t clamp_chan;
  /* verilator lint_on UNUSEDSIGNAL */

  dh_interp #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_restart    (i_restart),
      .i_mode       (i_mode),
      .i_loopctl    (i_loopctl),
      .i_tok_valid  (tok_valid),
      .i_tok        (tok),
      .o_tok_valid  (out_valid),
      .o_tok        (out),
      .i_tim_valid  (i_tim_valid),
      .i_tim_chan   (i_tim_chan),
      .i_tim_prop   (i_tim_prop),
      .i_tim_integ  (i_tim_integ),
      .o_clamp_valid(clamp_valid),
      .o_clamp_chan (clamp_chan)
  );

  // READS
  // The NCO reads the working set in cycles 1 and 3, the accumulators in the
  // beat's last stage read the working or, after a swap, the retired set.
  localparam int BACK_STAGE = 4 + WEIGHTS_DEPTH + 3;  // as the stage derives it

  dh_ctx_read_props #(
      .READS (3),
      .DELAYS({8'(BACK_STAGE), 8'd3, 8'd1})
  ) u_read_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tok_valid   (tok_valid),
      .i_tok_chan    (tok.hdr.chan),
      .i_work_read   ({u_dut.back && !u_dut.back_retired, u_dut.front3, u_dut.front1}),
      .i_retired_read({u_dut.back_retired, 2'b00}),
      .i_work_we     (u_dut.u_ctx.i_work_we),
      .i_retired_we  (u_dut.u_ctx.i_retired_we),
      .i_work_chan   (u_dut.u_ctx.o_work_chan),
      .i_retired_chan(u_dut.u_ctx.o_retired_chan),
      .i_retired_open(u_dut.u_ctx.o_retired_open)
  );

  // INPUT RULES
`ifdef FORMAL
  logic past_valid_r = 1'b0;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
  end

  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
    assume (i_tim_chan < NUM_CHANNELS);
  end
`endif

endmodule
