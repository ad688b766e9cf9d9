// Register file with one read and one write port and a bit write mask.
module dh_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter string MACRO = "auto",  // macro tile; "auto" keeps stores of up to 4,096 bits in flip-flops
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_we,
    input  logic [   AW-1:0] i_waddr,
    input  logic [WIDTH-1:0] i_wdata,
    input  logic [WIDTH-1:0] i_wmask,  // 1: write the bit
    input  logic             i_re,
    input  logic [   AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata   // one cycle after i_re
);

  localparam bit USE_FLOPS = (MACRO == "auto");

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

    if (DEPTH * WIDTH > 4096) begin : g_size_check
      $error("dh_ram_1r1w: %0d x %0d bits needs a macro", DEPTH, WIDTH);
    end
  end else begin : g_macros
    localparam int MW = dh_ram_macro_pkg::macro_width(MACRO);
    localparam int MD = dh_ram_macro_pkg::macro_depth(MACRO);
    localparam int MAW = $clog2(MD);
    localparam int COLS = (WIDTH + MW - 1) / MW;
    localparam int ROWS = (DEPTH + MD - 1) / MD;
    localparam int RW = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*MW-1:0] wdata_wide;
    logic [COLS*MW-1:0] wmask_wide;
    logic [COLS*MW-1:0] rdata_wide [2**RW];  // rows past ROWS read as zero
    logic [     RW-1:0] wrow;
    logic [     RW-1:0] rrow;
    logic [     RW-1:0] rrow_r;

    assign wdata_wide = {{(COLS * MW - WIDTH) {1'b0}}, i_wdata};
    assign wmask_wide = {{(COLS * MW - WIDTH) {1'b0}}, i_wmask};

    if (ROWS > 1) begin : g_rows
      assign wrow = RW'(i_waddr >> MAW);
      assign rrow = RW'(i_raddr >> MAW);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rrow_r <= rrow;
      end
    end

    for (genvar r = ROWS; r < 2 ** RW; r++) begin : g_pad_row
      assign rdata_wide[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        dh_ram_1r1w_tile #(
            .MACRO(MACRO),
            .MW   (MW),
            .MAW  (MAW)
        ) u_tile (
            .i_clk  (i_clk),
            .i_we   (i_we && (wrow == RW'(r))),
            .i_waddr(MAW'(i_waddr)),
            .i_wdata(wdata_wide[c*MW+:MW]),
            .i_wmask(wmask_wide[c*MW+:MW]),
            .i_re   (i_re && (rrow == RW'(r))),
            .i_raddr(MAW'(i_raddr)),
            .o_rdata(rdata_wide[r][c*MW+:MW])
        );
      end
    end

    assign o_rdata = rdata_wide[rrow_r][WIDTH-1:0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Each check starts one edge late, because the users' control state is not
  // yet reset at the first edge after a random start.
  a_write_range :
  assert property (@(posedge i_clk) 1'b1 |=> (i_we |-> (int'(i_waddr) < DEPTH)))
  else $error("dh_ram_1r1w: write address %0d past the depth %0d", i_waddr, DEPTH);

  a_read_range :
  assert property (@(posedge i_clk) 1'b1 |=> (i_re |-> (int'(i_raddr) < DEPTH)))
  else $error("dh_ram_1r1w: read address %0d past the depth %0d", i_raddr, DEPTH);

  // The macro leaves the read data undefined here, so no user may rely on the flop version's old data
  a_read_during_write :
  assert property (@(posedge i_clk) 1'b1 |=> ((i_we && i_re) |-> (i_waddr != i_raddr)))
  else $error("dh_ram_1r1w: read and write of address %0d in one cycle", i_raddr);
`endif

endmodule
