// One matched filter at two channels with tokens in slot order and free content, settings, restarts and table accesses.
module dh_mf_read_harness
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_CHANNELS-1:0] i_restart,
    input logic [NUM_CHANNELS-1:0] i_enable,
    input mode_t [NUM_CHANNELS-1:0] i_mode,
    input logic i_data_valid,  // content of the token of this cycle, if any
    input logic i_strobe,
    input logic i_hold,
    input epoch_t i_epoch,
    input cplx_t i_data,
    input logic i_coef_req,
    input logic i_coef_we,
    input logic [CHAN_W+4:0] i_coef_addr,
    input logic [15:0] i_coef_wdata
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
  logic out_valid;
  tok_t out;
  logic coef_ack;
  logic [15:0] coef_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  dh_mf #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (i_restart),
      .i_enable    (i_enable),
      .i_mode      (i_mode),
      .i_tok_valid (tok_valid),
      .i_tok       (tok),
      .o_tok_valid (out_valid),
      .o_tok       (out),
      .i_coef_req  (i_coef_req),
      .i_coef_we   (i_coef_we),
      .i_coef_addr (i_coef_addr),
      .i_coef_wdata(i_coef_wdata),
      .o_coef_ack  (coef_ack),
      .o_coef_rdata(coef_rdata)
  );

  // READS
  // The three phases of a beat read the delay line in the working set. The
  // retired set is never read.
  dh_ctx_read_props #(
      .READS (3),
      .DELAYS({8'd3, 8'd2, 8'd1})
  ) u_read_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tok_valid   (tok_valid),
      .i_tok_chan    (tok.hdr.chan),
      .i_work_read   ({u_dut.phase2_r, u_dut.phase1_r, u_dut.in_valid_r}),
      .i_retired_read(3'b000),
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
  end
`endif

endmodule
