// Single-port RAM with one-cycle read latency, mapped onto PDK macros above 4,096 bits.
module dh_ram_sp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter string MACRO = "auto",  // macro tile; "auto" keeps stores of up to 4,096 bits in flip-flops
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_ce,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  localparam bit USE_FLOPS = (MACRO == "auto");

  if (USE_FLOPS) begin : g_flops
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

    // Stores above 4,096 bits must name a macro
    if (DEPTH * WIDTH > 4096) begin : g_size_check
      $error("dh_ram_sp: %0d x %0d bits needs a macro", DEPTH, WIDTH);
    end
  end else begin : g_macros
    localparam int MW = dh_ram_macro_pkg::macro_width(MACRO);
    localparam int MD = dh_ram_macro_pkg::macro_depth(MACRO);
    localparam int MAW = $clog2(MD);
    localparam int COLS = (WIDTH + MW - 1) / MW;
    localparam int ROWS = (DEPTH + MD - 1) / MD;
    localparam int RW = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*MW-1:0] wdata_wide;
    logic [COLS*MW-1:0] rdata_wide [2**RW];  // rows past ROWS read as zero
    logic [     RW-1:0] row;
    logic [     RW-1:0] row_r;
    logic [    MAW-1:0] tile_addr;

    assign wdata_wide = {{(COLS * MW - WIDTH) {1'b0}}, i_wdata};

    if (ROWS > 1) begin : g_rows
      assign row = RW'(i_addr >> MAW);
    end else begin : g_one_row
      assign row = '0;
    end
    assign tile_addr = MAW'(i_addr);

    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) begin
        row_r <= row;
      end
    end

    for (genvar r = ROWS; r < 2 ** RW; r++) begin : g_pad_row
      assign rdata_wide[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        dh_ram_sp_tile #(
            .MACRO(MACRO),
            .MW   (MW),
            .MAW  (MAW)
        ) u_tile (
            .i_clk  (i_clk),
            .i_ce   (i_ce && (row == RW'(r))),
            .i_we   (i_we),
            .i_addr (tile_addr),
            .i_wdata(wdata_wide[c*MW+:MW]),
            .o_rdata(rdata_wide[r][c*MW+:MW])
        );
      end
    end

    assign o_rdata = rdata_wide[row_r][WIDTH-1:0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Each check starts one edge late, because the users' control state is not
  // yet reset at the first edge after a random start.
  a_addr_range :
  assert property (@(posedge i_clk) 1'b1 |=> (i_ce |-> (int'(i_addr) < DEPTH)))
  else $error("dh_ram_sp: address %0d past the depth %0d", i_addr, DEPTH);
`endif

endmodule
