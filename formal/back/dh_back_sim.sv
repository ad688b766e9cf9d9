// Random stimulus for the packet store and output properties in simulation.
module dh_back_sim;
  import dh_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int CYCLES = 200_000;

  logic clk;
  logic rst_n;
  logic byte_req;
  logic [CH_W-1:0] byte_chan;
  logic [7:0] byte_data;
  logic rs_ready;
  logic fix_req;
  logic [7:0] fix_pos;
  logic [7:0] fix_mask;
  logic done_req;
  logic done_fail;
  logic [NUM_CHANNELS-1:0] credit_enable;
  logic credit_valid;
  logic [CH_W-1:0] credit_chan;
  logic m_tready;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  dh_back_harness u_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_byte_req     (byte_req),
      .i_byte_chan    (byte_chan),
      .i_byte_data    (byte_data),
      .i_rs_ready     (rs_ready),
      .i_fix_req      (fix_req),
      .i_fix_pos      (fix_pos),
      .i_fix_mask     (fix_mask),
      .i_done_req     (done_req),
      .i_done_fail    (done_fail),
      .i_credit_enable(credit_enable),
      .i_credit_valid (credit_valid),
      .i_credit_chan  (credit_chan),
      .i_m_tready     (m_tready)
  );

  // STIMULUS
  // Credit is returned slowly on channel 1 so that its ring fills and drops,
  // while channel 0 runs without credit for stretches.
  always_ff @(posedge clk) begin
    byte_req  <= ($urandom_range(3) != 0);
    byte_chan <= CH_W'($urandom_range(NUM_CHANNELS - 1));
    byte_data <= 8'($urandom);
    rs_ready  <= ($urandom_range(7) != 0);
    fix_req   <= ($urandom_range(15) == 0);
    fix_pos   <= ($urandom_range(3) == 0) ? 8'd1 : 8'($urandom_range(PKT_BYTES - 1));
    fix_mask  <= 8'($urandom);
    done_req  <= ($urandom_range(31) == 0);
    done_fail <= ($urandom_range(3) == 0);
    if (!rst_n) credit_enable[0] <= 1'b1;
    else if ($urandom_range(4999) == 0) credit_enable[0] <= !credit_enable[0];
    credit_enable[1] <= 1'b1;
    credit_valid <= ($urandom_range(999) == 0);
    credit_chan <= ($urandom_range(4) == 0) ? CH_W'(1) : CH_W'(0);
    m_tready <= ($urandom_range(3) != 0);
  end

  int packets[NUM_CHANNELS];
  int drops  [NUM_CHANNELS];

  always_ff @(posedge clk) begin
    if (rst_n && u_harness.m_tvalid && m_tready && u_harness.m_tlast) begin
      packets[u_harness.m_tdest] <= packets[u_harness.m_tdest] + 1;
    end
    if (rst_n && u_harness.drop_valid) begin
      drops[u_harness.drop_chan[CH_W-1:0]] <= drops[u_harness.drop_chan[CH_W-1:0]] + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    if ((packets[0] < 10) || (packets[1] < 10) || (drops[1] == 0)) begin
      $error("dh_back_sim: too little traffic, packets %0d and %0d, drops %0d and %0d", packets[0],
             packets[1], drops[0], drops[1]);
    end else begin
      $display("dh_back_sim PASSED: packets %0d and %0d, drops %0d and %0d", packets[0],
               packets[1], drops[0], drops[1]);
    end
    $finish;
  end

endmodule
