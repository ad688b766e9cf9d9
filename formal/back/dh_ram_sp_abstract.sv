// Single-port RAM of the proofs, with the wrapper's ports and timing and no macro tiles.
module dh_ram_sp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    /* verilator lint_off UNUSEDPARAM */
    parameter string MACRO = "auto",  // accepted for the wrapper's instances, no tiles here
    /* verilator lint_on UNUSEDPARAM */
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_ce,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
    if (i_ce && !i_we) begin
      rdata_r <= mem_r[i_addr];
    end
  end

  assign o_rdata = rdata_r;

endmodule
