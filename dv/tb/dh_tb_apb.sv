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

  int accesses = 0;
  logic [3:0] write_strobe = 4'hF;  // PSTRB of the writes that follow

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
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
    o_psel <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite <= write;
    o_paddr <= addr[15:0];
    o_pwdata <= write ? wdata : $urandom;
    o_pstrb <= write ? write_strobe : 4'h0;
    o_pprot <= 3'($urandom);

    // access phase
    @(posedge i_clk);
    o_penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge i_clk);
      waits++;
      if (waits > MAX_WAIT) $fatal(1, "apb: no PREADY after %0d cycles at 0x%04x", MAX_WAIT, addr);
    end while (!i_pready);
    rdata = i_prdata;
    err   = i_pslverr;
    o_psel <= 1'b0;
    o_penable <= 1'b0;
    accesses++;
  endtask

endmodule
