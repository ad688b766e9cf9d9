// One decimator at two channels with tokens in slot order and free content, settings and restarts.
module dh_decim_read_harness
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_CHANNELS-1:0] i_restart,
    input mode_t [NUM_CHANNELS-1:0] i_mode,
    input logic i_data_valid,  // content of the token of this cycle, if any
    input logic i_strobe,
    input logic i_hold,
    input epoch_t i_epoch,
    input cplx_t i_data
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
  /* verilator lint_on UNUSEDSIGNAL */

  dh_decim #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_restart  (i_restart),
      .i_mode     (i_mode),
      .i_tok_valid(tok_valid),
      .i_tok      (tok),
      .o_tok_valid(out_valid),
      .o_tok      (out)
  );

  // READS
  // Cycles 1 to 3 read the working set, cycle 4 (second-stage push) and
  // cycle 5 (partial sums) the working or, after a swap, the retired set.
  logic late;
  logic sums5;

  assign late  = u_dut.upd_late;
  assign sums5 = u_dut.part1_5 || u_dut.part2_5;

  dh_ctx_read_props #(
      .READS (5),
      .DELAYS({8'd5, 8'd4, 8'd3, 8'd2, 8'd1})
  ) u_read_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tok_valid(tok_valid),
      .i_tok_chan(tok.hdr.chan),
      .i_work_read({
        sums5 && !late, u_dut.push2_4 && !late, u_dut.sample3, u_dut.sample2, u_dut.stage_valid_r[1]
      }),
      .i_retired_read({sums5 && late, u_dut.push2_4 && late, 3'b000}),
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
