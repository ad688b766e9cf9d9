// One timing detector at two channels with tokens in slot order and free content, settings, restarts and derotator samples.
module dh_ted_read_harness
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_CHANNELS-1:0] i_restart,
    input loopctl_t [NUM_CHANNELS-1:0] i_loopctl,
    input tune_t [NUM_CHANNELS-1:0] i_tune,
    input mode_t [NUM_CHANNELS-1:0] i_mode,
    input logic i_data_valid,  // content of the token of this cycle, if any
    input logic i_strobe,
    input logic i_hold,
    input epoch_t i_epoch,
    input cplx_t i_data,
    input logic i_acq_valid,
    input tok_t i_acq_tok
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
  logic tim_valid;
  chan_t tim_chan;
  epoch_t tim_epoch;
  logic signed [dh_interp_pkg::TIM_W-1:0] tim_prop;
  logic signed [dh_interp_pkg::TIM_W-1:0] tim_integ;
  logic tim_reload;
  logic lock_valid;
  lock_post_t lock;
  /* verilator lint_on UNUSEDSIGNAL */

  dh_ted #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (i_restart),
      .i_loopctl   (i_loopctl),
      .i_tok_valid (tok_valid),
      .i_tok       (tok),
      .i_acq_valid (i_acq_valid),
      .i_acq_tok   (i_acq_tok),
      .o_tim_valid (tim_valid),
      .o_tim_chan  (tim_chan),
      .o_tim_epoch (tim_epoch),
      .o_tim_prop  (tim_prop),
      .o_tim_integ (tim_integ),
      .o_tim_reload(tim_reload),
      .i_tune      (i_tune),
      .i_mode      (i_mode),
      .o_lock_valid(lock_valid),
      .o_lock      (lock)
  );

  // READS
  // The front and the power sum read the working set. The late sample, the
  // integrator read and its write-back take the working or, after a swap,
  // the retired set. The verdict clears the rest count in the working set.
  // as the stage derives them
  localparam int LATE = dh_interp_pkg::PRE_LATENCY;
  localparam int BACK_STAGE = 7 + LATE;
  localparam int JUDGE_CYCLES = 8;

  logic verdict;

  assign verdict = u_dut.judge_at[JUDGE_CYCLES-1];

  dh_ctx_read_props #(
      .READS (6),
      .DELAYS({8'(JUDGE_CYCLES), 8'(BACK_STAGE), 8'(BACK_STAGE - 2), 8'(LATE + 1), 8'd2, 8'd1})
  ) u_read_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tok_valid(tok_valid),
      .i_tok_chan(tok.hdr.chan),
      .i_work_read({
        verdict,
        u_dut.back && !u_dut.back_retired,
        u_dut.read && !u_dut.read_retired,
        u_dut.late && !u_dut.late_retired,
        u_dut.power_r,
        u_dut.front
      }),
      .i_retired_read({1'b0, u_dut.back_retired, u_dut.read_retired, u_dut.late_retired, 2'b00}),
      .i_work_we(u_dut.u_ctx.i_work_we),
      .i_retired_we(u_dut.u_ctx.i_retired_we),
      .i_work_chan(u_dut.u_ctx.o_work_chan),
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
  end
`endif

endmodule
