// One register-file macro with a write mask, selected by name.
module dh_ram_1r1w_tile #(
    parameter string MACRO = "fakeregfile_128x64",
    parameter int    MW = 64,
    parameter int    MAW = 7
) (
    input  logic           i_clk,
    input  logic           i_we,
    input  logic [MAW-1:0] i_waddr,
    input  logic [ MW-1:0] i_wdata,
    input  logic [ MW-1:0] i_wmask,
    input  logic           i_re,
    input  logic [MAW-1:0] i_raddr,
    output logic [ MW-1:0] o_rdata
);

  if (MACRO == "fakeregfile_128x64") begin : g_m
    fakeregfile_128x64 u_mem (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (i_wmask)
    );
  end else if (MACRO == "fakeregfile_64x64") begin : g_m
    fakeregfile_64x64 u_mem (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (i_wmask)
    );
  end else begin : g_unknown
    $error("dh_ram_1r1w_tile: no register-file macro %s", MACRO);
  end

endmodule
