// Random stimulus for the context store properties in simulation.
module dh_ctx_sim;
  import dh_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int CTX_W = 5;
  localparam int CYCLES = 20_000;
  localparam int RESET_AT = 9_000;

  logic clk;
  logic rst_n;
  logic go;
  logic [NUM_CHANNELS-1:0] restart;
  logic work_we;
  logic [CTX_W-1:0] work_d;
  logic retired_we;
  logic [CTX_W-1:0] retired_d;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STORES UNDER TEST
  // Drain windows of 4 cycles, none, and the largest that the budget allows
  dh_ctx_harness #(
      .DRAIN_CYCLES(4)
  ) u_drain (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_go        (go),
      .i_restart   (restart),
      .i_work_we   (work_we),
      .i_work_d    (work_d),
      .i_retired_we(retired_we),
      .i_retired_d (retired_d)
  );

  dh_ctx_harness #(
      .DRAIN_CYCLES(0)
  ) u_no_drain (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_go        (go),
      .i_restart   (restart),
      .i_work_we   (work_we),
      .i_work_d    (work_d),
      .i_retired_we(retired_we),
      .i_retired_d (retired_d)
  );

  dh_ctx_harness #(
      .DRAIN_CYCLES(41)
  ) u_tight (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_go        (go),
      .i_restart   (restart),
      .i_work_we   (work_we),
      .i_work_d    (work_d),
      .i_retired_we(retired_we),
      .i_retired_d (retired_d)
  );

  // STIMULUS
  // Restarts are rare so that most slots carry a context through write-back.
  always_ff @(posedge clk) begin
    go <= ($urandom_range(7) == 0);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      restart[c] <= ($urandom_range(299) == 0);
    end
    work_we <= ($urandom_range(3) == 0);
    work_d <= CTX_W'($urandom);
    retired_we <= ($urandom_range(1) == 0);
    retired_d <= CTX_W'($urandom);
  end

  int swaps;

  always_ff @(posedge clk) begin
    if (rst_n && u_drain.swap) swaps <= swaps + 1;
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (RESET_AT) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES - RESET_AT) @(posedge clk);
    if (swaps < (CYCLES / SLOT_CYCLES) - 10) $error("dh_ctx_sim: only %0d swaps", swaps);
    $display("dh_ctx_sim PASSED: %0d cycles, %0d swaps", CYCLES, swaps);
    $finish;
  end

endmodule
