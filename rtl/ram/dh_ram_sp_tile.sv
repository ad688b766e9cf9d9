// One single-port macro, selected by name.
module dh_ram_sp_tile #(
    parameter string MACRO = "fakeram7_256x32",
    parameter int    MW = 32,
    parameter int    MAW = 8
) (
    input  logic           i_clk,
    input  logic           i_ce,
    input  logic           i_we,
    input  logic [MAW-1:0] i_addr,
    input  logic [ MW-1:0] i_wdata,
    output logic [ MW-1:0] o_rdata
);

  if (MACRO == "fakeram7_128x64") begin : g_m
    fakeram7_128x64 u_mem (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == "fakeram7_2048x39") begin : g_m
    fakeram7_2048x39 u_mem (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == "fakeram7_256x256") begin : g_m
    fakeram7_256x256 u_mem (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == "fakeram7_256x32") begin : g_m
    fakeram7_256x32 u_mem (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == "fakeram7_64x256") begin : g_m
    fakeram7_64x256 u_mem (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == "fakeram_256x128") begin : g_m
    fakeram_256x128 u_mem (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == "fakeram_256x64") begin : g_m
    fakeram_256x64 u_mem (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == "fakeram_512x8") begin : g_m
    fakeram_512x8 u_mem (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else begin : g_unknown
    $error("dh_ram_sp_tile: no single-port macro %s", MACRO);
  end

endmodule
