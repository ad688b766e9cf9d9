// Gate-level stand-in for dh_demod: the netlist drives the ports and the RTL runs beside it.
module dh_tb_gate
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // SAMPLE INPUT
    input  logic            i_s_tvalid,
    output logic            o_s_tready,
    input  logic [    31:0] i_s_tdata,
    input  logic [CH_W-1:0] i_s_tdest,

    // TRANSPORT STREAM OUTPUT
    output logic            o_m_tvalid,
    input  logic            i_m_tready,
    output logic [     7:0] o_m_tdata,
    output logic            o_m_tlast,
    output logic [CH_W-1:0] o_m_tdest,
    output logic            o_m_tuser,

    // CREDIT RETURN
    input logic            i_credit_valid,
    input logic [CH_W-1:0] i_credit_chan,

    // APB
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [15:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,

    output logic o_irq
);

  localparam int OUT_W = 1 + 1 + 8 + 1 + CH_W + 1 + 32 + 1 + 1 + 1;
  localparam int REPORT_LIMIT = 20;

  // NETLIST
  dh_demod_netlist u_netlist (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_s_tvalid    (i_s_tvalid),
      .o_s_tready    (o_s_tready),
      .i_s_tdata     (i_s_tdata),
      .i_s_tdest     (i_s_tdest),
      .o_m_tvalid    (o_m_tvalid),
      .i_m_tready    (i_m_tready),
      .o_m_tdata     (o_m_tdata),
      .o_m_tlast     (o_m_tlast),
      .o_m_tdest     (o_m_tdest),
      .o_m_tuser     (o_m_tuser),
      .i_credit_valid(i_credit_valid),
      .i_credit_chan (i_credit_chan),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .o_irq         (o_irq)
  );

  // RTL ON THE SAME INPUTS
  logic            rtl_s_tready;
  logic            rtl_m_tvalid;
  logic [     7:0] rtl_m_tdata;
  logic            rtl_m_tlast;
  logic [CH_W-1:0] rtl_m_tdest;
  logic            rtl_m_tuser;
  logic [    31:0] rtl_prdata;
  logic            rtl_pready;
  logic            rtl_pslverr;
  logic            rtl_irq;

  dh_demod #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rtl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_s_tvalid    (i_s_tvalid),
      .o_s_tready    (rtl_s_tready),
      .i_s_tdata     (i_s_tdata),
      .i_s_tdest     (i_s_tdest),
      .o_m_tvalid    (rtl_m_tvalid),
      .i_m_tready    (i_m_tready),
      .o_m_tdata     (rtl_m_tdata),
      .o_m_tlast     (rtl_m_tlast),
      .o_m_tdest     (rtl_m_tdest),
      .o_m_tuser     (rtl_m_tuser),
      .i_credit_valid(i_credit_valid),
      .i_credit_chan (i_credit_chan),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_prdata      (rtl_prdata),
      .o_pready      (rtl_pready),
      .o_pslverr     (rtl_pslverr),
      .o_irq         (rtl_irq)
  );

  // STAGE PROBES
  // The testbench probes these wires of dh_demod by name. The netlist keeps
  // none of them, so they come from the RTL, which the port comparison below
  // holds to the netlist cycle by cycle.
  mode_t [NUM_CHANNELS-1:0] chan_mode;
  logic  [NUM_CHANNELS-1:0] chan_restart;
  logic                     sched_tok_valid;
  tok_t                     sched_tok;
  logic                     decim_tok_valid;
  tok_t                     decim_tok;
  logic                     agc_tok_valid;
  tok_t                     agc_tok;
  logic                     interp_tok_valid;
  tok_t                     interp_tok;
  logic                     derot_tok_valid;
  tok_t                     derot_tok;
  logic                     mf_tok_valid;
  tok_t                     mf_tok;
  logic                     dec_valid;
  dec_t                     dec;
  logic                     sym_valid;
  sym_t                     sym;
  logic                     fsync_byte_valid;
  byte_t                    fsync_byte;
  logic                     deint_byte_valid;
  byte_t                    deint_byte;

  assign chan_mode        = u_rtl.chan_mode;
  assign chan_restart     = u_rtl.chan_restart;
  assign sched_tok_valid  = u_rtl.sched_tok_valid;
  assign sched_tok        = u_rtl.sched_tok;
  assign decim_tok_valid  = u_rtl.decim_tok_valid;
  assign decim_tok        = u_rtl.decim_tok;
  assign agc_tok_valid    = u_rtl.agc_tok_valid;
  assign agc_tok          = u_rtl.agc_tok;
  assign interp_tok_valid = u_rtl.interp_tok_valid;
  assign interp_tok       = u_rtl.interp_tok;
  assign derot_tok_valid  = u_rtl.derot_tok_valid;
  assign derot_tok        = u_rtl.derot_tok;
  assign mf_tok_valid     = u_rtl.mf_tok_valid;
  assign mf_tok           = u_rtl.mf_tok;
  assign dec_valid        = u_rtl.dec_valid;
  assign dec              = u_rtl.dec;
  assign sym_valid        = u_rtl.sym_valid;
  assign sym              = u_rtl.sym;
  assign fsync_byte_valid = u_rtl.fsync_byte_valid;
  assign fsync_byte       = u_rtl.fsync_byte;
  assign deint_byte_valid = u_rtl.deint_byte_valid;
  assign deint_byte       = u_rtl.deint_byte;

  // PORT COMPARISON
  // Outputs are sampled on the falling edge, half a cycle after the inputs
  // change. A bit that the RTL holds unknown is not compared.
  logic [OUT_W-1:0] net_out;
  logic [OUT_W-1:0] rtl_out;
  logic [OUT_W-1:0] differ;

  assign net_out = {
    o_s_tready,
    o_m_tvalid,
    o_m_tdata,
    o_m_tlast,
    o_m_tdest,
    o_m_tuser,
    o_prdata,
    o_pready,
    o_pslverr,
    o_irq
  };
  assign rtl_out = {
    rtl_s_tready,
    rtl_m_tvalid,
    rtl_m_tdata,
    rtl_m_tlast,
    rtl_m_tdest,
    rtl_m_tuser,
    rtl_prdata,
    rtl_pready,
    rtl_pslverr,
    rtl_irq
  };

  always_comb begin
    for (int b = 0; b < OUT_W; b++) begin
      differ[b] = !$isunknown(rtl_out[b]) && net_out[b] !== rtl_out[b];
    end
  end

  longint cycle = 0;
  longint compared = 0;
  longint mismatches = 0;
  longint unknown_controls = 0;
  longint first_known = -1;  // first cycle after reset with every control output known
  bit reset_seen = 0;
  bit out_of_reset = 0;
  bit controls_known;

  // Control outputs, and the fields that a valid or ready qualifies
  always_comb begin
    controls_known = !$isunknown({o_s_tready, o_m_tvalid, o_pready, o_pslverr, o_irq});
    if (o_m_tvalid === 1'b1)
      controls_known &= !$isunknown({o_m_tdata, o_m_tlast, o_m_tdest, o_m_tuser});
    if (o_pready === 1'b1) controls_known &= !$isunknown(o_prdata);
  end

  always @(negedge i_clk) begin
    cycle <= cycle + 1;
    if (reset_seen) begin
      compared <= compared + 1;
      if (differ != '0) begin
        mismatches <= mismatches + 1;
        if (mismatches < REPORT_LIMIT)
          $error(
              "netlist output differs from the RTL at cycle %0d: netlist %b, RTL %b",
              cycle,
              net_out,
              rtl_out
          );
      end
    end
    if (out_of_reset) begin
      if (!controls_known) begin
        unknown_controls <= unknown_controls + 1;
        if (unknown_controls < REPORT_LIMIT)
          $error("netlist control output unknown after reset at cycle %0d: %b", cycle, net_out);
      end else if (first_known < 0) begin
        first_known <= cycle;
      end
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen <= 1'b1;
    if (reset_seen && i_rst_n) out_of_reset <= 1'b1;
  end

  final begin
    $display(
        "netlist: %0d cycles compared at the ports, %0d mismatches, %0d with a control unknown after reset, all known from cycle %0d",
        compared, mismatches, unknown_controls, first_known);
  end

endmodule
