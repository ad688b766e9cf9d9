// APB transfers that a block reset cuts off, against the register map's reset rules.
module tb_ctrl_apb;
  import dh_pkg::*;
  import dh_ctrl_pkg::*;

  parameter int NUM_CHANNELS = 8;
  localparam int MAP_ACK_DELAY = 2;  // cycles from request to acknowledge
  localparam int COEF_ACK_DELAY = 12;
  localparam int HOLD_LIMIT = 64;  // cycles the requester waits before giving up

  // Addresses from the register map
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_UNUSED = 16'h0040;
  localparam logic [15:0] ADDR_AGC = 16'h1018;  // channel 0
  localparam logic [15:0] ADDR_MAP = 16'h4004;  // channel 0, entry 1
  localparam logic [15:0] ADDR_SRRC = 16'h1200;  // channel 0, word 0
  localparam logic [15:0] ADDR_CAPTURE = 16'h8000;
  localparam logic [31:0] ID = 32'h4448_0001;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic psel, penable, pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [31:0] prdata;
  logic pready, pslverr, irq;

  logic map_req, map_we, map_ack;
  map_addr_t map_addr;
  logic [7:0] map_wdata, map_rdata;
  logic coef_req, coef_we, coef_ack;
  logic [CHAN_W+4:0] coef_addr;
  logic [15:0] coef_wdata, coef_rdata;

  logic [NUM_CHANNELS-1:0] enable, restart, override;
  mode_t [NUM_CHANNELS-1:0] mode;
  live_t [NUM_CHANNELS-1:0] live;
  loopctl_t [NUM_CHANNELS-1:0] loopctl;
  tune_t [NUM_CHANNELS-1:0] tune;

  dh_ctrl #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .i_pprot          (3'd0),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_irq            (irq),
      .o_enable         (enable),
      .o_restart        (restart),
      .o_mode           (mode),
      .o_live           (live),
      .o_loopctl        (loopctl),
      .o_override       (override),
      .o_tune           (tune),
      .o_map_req        (map_req),
      .o_map_we         (map_we),
      .o_map_addr       (map_addr),
      .o_map_wdata      (map_wdata),
      .i_map_ack        (map_ack),
      .i_map_rdata      (map_rdata),
      .o_coef_req       (coef_req),
      .o_coef_we        (coef_we),
      .o_coef_addr      (coef_addr),
      .o_coef_wdata     (coef_wdata),
      .i_coef_ack       (coef_ack),
      .i_coef_rdata     (coef_rdata),
      .i_frame_lock     ('0),
      .i_in_drop_valid  (1'b0),
      .i_in_drop_chan   ('0),
      .i_fifo_err_valid (1'b0),
      .i_fifo_err_chan  ('0),
      .i_clamp_valid    (1'b0),
      .i_clamp_chan     ('0),
      .i_reload_valid   (1'b0),
      .i_reload_chan    ('0),
      .i_gain_valid     (1'b0),
      .i_gain_chan      ('0),
      .i_gain           ('0),
      .i_rs_valid       (1'b0),
      .i_rs_chan        ('0),
      .i_rs_fail        (1'b0),
      .i_rs_bytes       ('0),
      .i_rs_bits        ('0),
      .i_ring_drop_valid(1'b0),
      .i_ring_drop_chan ('0),
      .i_sent_valid     (1'b0),
      .i_sent_chan      ('0),
      .i_lock           ('0),
      .i_seq_state      ('0),
      .i_auto_restart   ('0),
      .i_auto_cause     ('0),
      .i_los_wait       ('0),
      .i_lost_valid     (1'b0),
      .i_lost_chan      ('0),
      .i_lost_count     ('0),
      .i_dec_valid      (1'b0),
      .i_dec            ('0),
      .i_epoch          ('0),
      .i_loopctl        ('0)
  );

  // TABLE OWNERS
  // Each acknowledges a held request a fixed time after it rises, and shares the reset.
  int map_wait;
  int coef_wait;
  int map_requests = 0;
  int coef_requests = 0;

  assign map_ack = map_req && (map_wait == MAP_ACK_DELAY);
  assign coef_ack = coef_req && (coef_wait == COEF_ACK_DELAY);
  assign map_rdata = 8'h5A;
  assign coef_rdata = 16'h1234;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_wait  <= 0;
      coef_wait <= 0;
    end else begin
      map_wait  <= (map_req && !map_ack) ? map_wait + 1 : 0;
      coef_wait <= (coef_req && !coef_ack) ? coef_wait + 1 : 0;
    end
  end

  always @(posedge clk) begin
    if (map_req && map_wait == 0) map_requests <= map_requests + 1;
    if (coef_req && coef_wait == 0) coef_requests <= coef_requests + 1;
  end

  // REQUESTER
  // Inputs change at the falling edge, and outputs are read just after it.
  int errors = 0;
  int cases = 0;

  task automatic drive(input logic sel, input logic enable_phase, input logic reset_n);
    @(negedge clk);
    psel = sel;
    penable = enable_phase;
    rst_n = reset_n;
    #1;
  endtask

  task automatic idle(input int cycles);
    for (int i = 0; i < cycles; i++) drive(1'b0, 1'b0, 1'b1);
  endtask

  task automatic setup(input logic write, input logic [15:0] addr, input logic [31:0] data,
                       input logic reset_n);
    @(negedge clk);
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = 4'hF;
    psel = 1'b1;
    penable = 1'b0;
    rst_n = reset_n;
    #1;
  endtask

  // A normal transfer: returns the read data, checks the error flag
  task automatic transfer(input logic write, input logic [15:0] addr, input logic [31:0] data,
                          input logic expect_error, output logic [31:0] rdata);
    int waited;
    setup(write, addr, data, 1'b1);
    waited = 0;
    drive(1'b1, 1'b1, 1'b1);
    while (!pready && waited < HOLD_LIMIT) begin
      drive(1'b1, 1'b1, 1'b1);
      waited++;
    end
    if (!pready) begin
      $error("transfer at 0x%04h: no PREADY in %0d cycles", addr, HOLD_LIMIT);
      errors++;
    end else if (pslverr != expect_error) begin
      $error("transfer at 0x%04h: PSLVERR %b, expected %b", addr, pslverr, expect_error);
      errors++;
    end
    rdata = prdata;
    drive(1'b0, 1'b0, 1'b1);
  endtask

  // A transfer cut by a reset. The setup phase is cycle 0 and i_rst_n is low in
  // cycles reset_at to reset_at + reset_length - 1. The requester holds the access
  // phase from cycle 1 until PREADY.
  task automatic cut(input string name, input logic write, input logic [15:0] addr,
                     input int reset_at, input int reset_length);
    int   high_cycles;
    int   cycle;
    logic answered;
    cases++;
    setup(write, addr, 32'h0000_1234, reset_at > 0);
    cycle = 1;
    high_cycles = 0;
    answered = 1'b0;
    while (!answered && cycle < reset_at + reset_length + HOLD_LIMIT) begin
      logic reset_n;
      reset_n = !(cycle >= reset_at && cycle < reset_at + reset_length);
      drive(1'b1, 1'b1, reset_n);
      if (cycle >= reset_at + reset_length) high_cycles++;
      if (!reset_n && (pready || pslverr)) begin
        $error("%s: PREADY %b PSLVERR %b in reset", name, pready, pslverr);
        errors++;
      end
      if (reset_n && cycle < reset_at && pready) begin
        $error("%s: completed at cycle %0d, before the reset", name, cycle);
        errors++;
        answered = 1'b1;
      end else if (pready) begin
        answered = 1'b1;
        if (high_cycles != 2 || !pslverr || prdata != '0) begin
          $error("%s: PREADY in cycle %0d after reset, PSLVERR %b, PRDATA 0x%08h", name,
                 high_cycles, pslverr, prdata);
          errors++;
        end
      end
      cycle++;
    end
    if (!answered) begin
      $error("%s: no PREADY", name);
      errors++;
    end
    drive(1'b0, 1'b0, 1'b1);
  endtask

  initial begin
    logic [31:0] rdata;
    int requests;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    repeat (4) drive(1'b0, 1'b0, 1'b0);
    idle(2);

    // Normal transfers
    transfer(1'b0, ADDR_ID, '0, 1'b0, rdata);
    if (rdata != ID) begin
      $error("ID read 0x%08h", rdata);
      errors++;
    end
    transfer(1'b0, ADDR_MAP, '0, 1'b0, rdata);
    transfer(1'b0, ADDR_SRRC, '0, 1'b0, rdata);

    // Every kind of access, reset in the first access cycle for one to three cycles
    for (int length = 1; length <= 3; length++) begin
      cut($sformatf("ID read, reset %0d", length), 1'b0, ADDR_ID, 1, length);
      cut($sformatf("AGC write, reset %0d", length), 1'b1, ADDR_AGC, 1, length);
      cut($sformatf("refused read, reset %0d", length), 1'b0, ADDR_UNUSED, 1, length);
      cut($sformatf("map read, reset %0d", length), 1'b0, ADDR_MAP, 1, length);
      cut($sformatf("SRRC read, reset %0d", length), 1'b0, ADDR_SRRC, 1, length);
      cut($sformatf("capture read, reset %0d", length), 1'b0, ADDR_CAPTURE, 1, length);
      cut($sformatf("SRRC read after a wait state, reset %0d", length), 1'b0, ADDR_SRRC, 2, length);
      cut($sformatf("map write in its wait, reset %0d", length), 1'b1, ADDR_MAP, 2, length);
      cut($sformatf("setup in reset, reset %0d", length), 1'b0, ADDR_ID, 0, length + 1);
      idle(1);
    end

    // No side effect: a cut write leaves AGC at its reset value, raises no table request
    requests = map_requests + coef_requests;
    cut("AGC write, no effect", 1'b1, ADDR_AGC, 1, 1);
    cut("SRRC write in reset", 1'b1, ADDR_SRRC, 0, 2);
    if (map_requests + coef_requests != requests) begin
      $error("a refused access raised a table request");
      errors++;
    end
    transfer(1'b0, ADDR_AGC, '0, 1'b0, rdata);
    if (rdata[15:0] != '0) begin
      $error("AGC setpoint 0x%04h after a refused write", rdata[15:0]);
      errors++;
    end

    // A setup phase in the cycle that i_rst_n rises is served normally
    drive(1'b0, 1'b0, 1'b0);
    transfer(1'b0, ADDR_ID, '0, 1'b0, rdata);
    if (rdata != ID) begin
      $error("ID read in the first cycle after reset 0x%08h", rdata);
      errors++;
    end
    drive(1'b0, 1'b0, 1'b0);
    transfer(1'b0, ADDR_SRRC, '0, 1'b0, rdata);
    if (rdata != 32'h0000_1234) begin
      $error("SRRC read in the first cycle after reset 0x%08h", rdata);
      errors++;
    end

    idle(4);
    $display("APB reset cases at %0d channels: %0d, errors %0d", NUM_CHANNELS, cases, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
