// APB4 requester used by the software over DPI.
module dh_tb_apb (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [15:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  localparam int MAX_WAIT = 64;  // wait states before the testbench gives up

  int          accesses = 0;
  int          last_waits = 0;  // wait states of the last transfer
  logic [ 3:0] write_strobe = 4'hF;  // PSTRB of the writes that follow

  // Bus state for the next cycle. The tasks set it just after a rising edge
  // and the ports take it at the falling edge, so the design never samples a
  // port in the timestep that it changes, and two transfers back to back
  // leave a single write per port and cycle. Monitors of the bus wait for
  // driven, which follows the port update.
  logic        bus_psel = 1'b0;
  logic        bus_penable = 1'b0;
  logic        bus_pwrite = 1'b0;
  logic [15:0] bus_paddr = '0;
  logic [31:0] bus_pwdata = '0;
  logic [ 3:0] bus_pstrb = '0;
  logic [ 2:0] bus_pprot = '0;
  event        driven;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  always @(negedge i_clk) begin
    o_psel = bus_psel;
    o_penable = bus_penable;
    o_pwrite = bus_pwrite;
    o_paddr = bus_paddr;
    o_pwdata = bus_pwdata;
    o_pstrb = bus_pstrb;
    o_pprot = bus_pprot;
    ->driven;
  end

  task automatic transfer(input bit write, input int addr, input int wdata, output int rdata,
                          output int err);
    @(posedge i_clk);
    transfer_now(write, addr, wdata, rdata, err);
  endtask

  // Drives the setup phase in the current cycle; call right after a clock edge.
  task automatic transfer_now(input bit write, input int addr, input int wdata, output int rdata,
                              output int err);
    int waits;

    // setup phase
    bus_psel = 1'b1;
    bus_penable = 1'b0;
    bus_pwrite = write;
    bus_paddr = addr[15:0];
    bus_pwdata = write ? wdata : $urandom;
    bus_pstrb = write ? write_strobe : 4'h0;
    bus_pprot = 3'($urandom);

    // access phase
    @(posedge i_clk);
    bus_penable = 1'b1;
    waits = 0;
    do begin
      @(posedge i_clk);
      waits++;
      if (waits > MAX_WAIT) $fatal(1, "apb: no PREADY after %0d cycles at 0x%04x", MAX_WAIT, addr);
    end while (!i_pready);
    rdata = i_prdata;
    err = i_pslverr;
    last_waits = waits - 1;
    bus_psel = 1'b0;
    bus_penable = 1'b0;
    accesses++;
  endtask

endmodule
