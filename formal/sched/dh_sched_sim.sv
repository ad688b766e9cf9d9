// Random stimulus for the scheduler properties in simulation.
module dh_sched_sim;
  import dh_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int PACK_W = 2 * IN_W;
  localparam int CYCLES = 40_000;
  localparam int MARK_AT = 2_000;  // well after the tracked channel starts popping

  logic clk;
  logic rst_n;
  logic [CH_W-1:0] chan;
  logic [PACK_W-1:0] mark_a;
  logic [PACK_W-1:0] mark_b;
  int now;
  int mark_a_at;
  bit offered_a;
  bit offered_b;

  logic a_valid;
  logic [31:0] a_data;
  logic [CH_W-1:0] a_dest;
  logic [NUM_CHANNELS-1:0] a_enable;
  logic [NUM_CHANNELS-1:0] a_restart;
  logic b_valid;
  logic [31:0] b_data;
  logic [CH_W-1:0] b_dest;
  logic [NUM_CHANNELS-1:0] b_enable;
  logic [NUM_CHANNELS-1:0] b_restart;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  dh_sched_harness u_harness (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_chan    (chan),
      .i_mark_a  (mark_a),
      .i_mark_b  (mark_b),
      .a_s_tvalid(a_valid),
      .a_s_tdata (a_data),
      .a_s_tdest (a_dest),
      .a_enable  (a_enable),
      .a_restart (a_restart),
      .b_s_tvalid(b_valid),
      .b_s_tdata (b_data),
      .b_s_tdest (b_dest),
      .b_enable  (b_enable),
      .b_restart (b_restart)
  );

  // A random sample that is never one of the two marks
  function automatic logic [31:0] plain_sample();
    logic [PACK_W-1:0] sample;
    sample = PACK_W'($urandom);
    while ((sample == mark_a) || (sample == mark_b)) sample = PACK_W'($urandom);
    return {4'd0, sample[PACK_W-1:IN_W], 4'd0, sample[IN_W-1:0]};
  endfunction

  function automatic logic [31:0] mark_word(logic [PACK_W-1:0] mark);
    return {4'd0, mark[PACK_W-1:IN_W], 4'd0, mark[IN_W-1:0]};
  endfunction

  // STIMULUS
  // The tracked channel offers about one sample in six cycles, near its
  // popping rate, so that the run sees starts, underflows and overflows. Each
  // copy fills the other cycles with beats of its own for the other channel.
  always_ff @(posedge clk) begin
    logic own;
    now <= rst_n ? now + 1 : 0;
    own = ($urandom_range(5) == 0);
    a_valid <= own;
    b_valid <= own;
    a_dest  <= chan;
    b_dest  <= chan;
    a_data  <= plain_sample();
    b_data  <= a_data;
    if (own) begin
      logic [31:0] sample;
      sample = plain_sample();
      if (!rst_n) begin
        offered_a <= 1'b0;
        offered_b <= 1'b0;
      end else if ((now >= MARK_AT) && !offered_a) begin
        sample = mark_word(mark_a);
        offered_a <= 1'b1;
        mark_a_at <= now;
      end else if (offered_a && !offered_b && (now >= mark_a_at + 7)) begin
        sample = mark_word(mark_b);
        offered_b <= 1'b1;
      end
      a_data <= sample;
      b_data <= sample;
    end else begin
      a_valid <= ($urandom_range(4) == 0);
      a_dest  <= ~chan;
      a_data  <= plain_sample();
      b_valid <= ($urandom_range(2) == 0);
      b_dest  <= ~chan;
      b_data  <= plain_sample();
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      a_restart[c] <= ($urandom_range(4999) == 0);
      b_restart[c] <= ($urandom_range(2999) == 0);
      a_enable[c]  <= ($urandom_range(9999) != 0);
      b_enable[c]  <= ($urandom_range(999) != 0);
    end
    a_restart[chan] <= 1'b0;
    b_restart[chan] <= 1'b0;
    a_enable[chan]  <= 1'b1;
    b_enable[chan]  <= 1'b1;
  end

  initial begin
    chan   = CH_W'($urandom_range(NUM_CHANNELS - 1));
    mark_a = PACK_W'($urandom);
    mark_b = mark_a ^ PACK_W'(1 + $urandom_range(1000));
    rst_n  = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    if (!(u_harness.u_props.a_out_r && u_harness.u_props.b_out_r)) begin
      $error("dh_sched_sim: the marked samples did not both leave");
    end else begin
      $display("dh_sched_sim PASSED: channel %0d, marks %06h and %06h", chan, mark_a, mark_b);
    end
    $finish;
  end

endmodule
