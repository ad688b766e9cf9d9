// Cycle log of port events and decisions for the register and measurement runs.
module dh_tb_regs
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    parameter int CH_W = 3
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_s_tvalid,
    input logic                    i_s_tready,
    input logic [        CH_W-1:0] i_s_tdest,
    input logic                    i_m_tvalid,
    input logic                    i_m_tready,
    input logic                    i_m_tlast,
    input logic [        CH_W-1:0] i_m_tdest,
    input logic                    i_psel,
    input logic                    i_penable,
    input logic                    i_pwrite,
    input logic [            15:0] i_paddr,
    input logic                    i_pready,
    input logic                    i_pslverr,
    input logic                    i_irq,
    input logic                    i_dec_valid,
    input dec_t                    i_dec,
    input logic [NUM_CHANNELS-1:0] i_restart
);

  // Edge k is the k-th rising clock edge. A process woken by an edge reads
  // edges as the count before it, because edges moves by a nonblocking
  // assignment. The logs sample at the falling edge, so they never race the
  // software, and file what they see against the next rising edge, at which
  // a transfer completes. The APB requester changes its ports at the falling
  // edge too, so the bus is read once it signals that they are set.
  longint edges = 0;
  always @(posedge i_clk) edges <= edges + 1;

  // EVENT LOGS
  bit log_on = 0;
  longint beat_edge[NUM_CHANNELS][$];  // input beats taken, by channel
  longint packet_edge[NUM_CHANNELS][$];  // last beats of output packets
  longint restart_edge[NUM_CHANNELS][$];
  longint irq_edge[$];  // edges at which o_irq changed
  bit irq_level[$];
  longint setup_edge = 0;  // last APB setup phase
  longint access_edge = 0;  // last APB access phase
  bit access_write = 0;
  bit access_err = 0;
  int access_addr = 0;

  // DECISION LOG
  // Decisions of the channels in dec_mask, each with its edge and epoch.
  bit [NUM_CHANNELS-1:0] dec_mask = '0;
  longint dec_edge[NUM_CHANNELS][$];
  int dec_epoch[NUM_CHANNELS][$];
  int dec_slicer_re[NUM_CHANNELS][$];
  int dec_slicer_im[NUM_CHANNELS][$];
  int dec_re[NUM_CHANNELS][$];
  int dec_im[NUM_CHANNELS][$];
  bit dec_hold[NUM_CHANNELS][$];

  // DECISION DIGEST
  // A running hash of every decision of each channel since the last reset,
  // kept at every DIGEST_STEP-th decision, so that two runs can be compared
  // decision for decision on the channels they share.
  localparam int DIGEST_STEP = 8192;
  localparam int DIGEST_KEEP = 64;
  longint unsigned digest[NUM_CHANNELS];
  longint digest_count[NUM_CHANNELS];
  longint unsigned digest_at[NUM_CHANNELS][DIGEST_KEEP];

  function automatic longint unsigned digest_step(longint unsigned hash, int value);
    for (int k = 0; k < 4; k++) hash = (hash ^ 64'(value[8*k+:8])) * 64'h0000_0100_0000_01B3;
    return hash;
  endfunction

  bit irq_seen = 0;

  always @(dh_tb.u_apb.driven) begin
    longint now;
    now = edges + 1;
    if (i_psel && !i_penable) setup_edge = now;
    if (i_psel && i_penable && i_pready) begin
      access_edge  = now;
      access_write = i_pwrite;
      access_err   = i_pslverr;
      access_addr  = int'(i_paddr);
    end
  end

  always @(negedge i_clk) begin
    longint now;
    now = edges + 1;
    if (log_on && i_rst_n) begin
      if (i_s_tvalid && i_s_tready) beat_edge[int'(i_s_tdest)].push_back(now);
      if (i_m_tvalid && i_m_tready && i_m_tlast) packet_edge[int'(i_m_tdest)].push_back(now);
      for (int c = 0; c < NUM_CHANNELS; c++) if (i_restart[c]) restart_edge[c].push_back(now);
    end

    // o_irq changed at the last rising edge
    if (log_on && i_irq !== irq_seen) begin
      irq_edge.push_back(edges);
      irq_level.push_back(i_irq);
    end
    irq_seen = i_irq;

    if (!i_rst_n) begin
      foreach (digest[c]) begin
        digest[c] = 64'hCBF2_9CE4_8422_2325;
        digest_count[c] = 0;
      end
    end else if (i_dec_valid) begin
      int chan;
      chan = int'(i_dec.chan);
      digest[chan] = digest_step(digest[chan], int'(i_dec.epoch));
      digest[chan] = digest_step(digest[chan], {16'(i_dec.slicer_in.re), 16'(i_dec.slicer_in.im)});
      digest[chan] = digest_step(digest[chan], {16'(i_dec.re), 16'(i_dec.im)});
      digest_count[chan]++;
      if (digest_count[chan] % DIGEST_STEP == 0 && digest_count[chan] / DIGEST_STEP <= DIGEST_KEEP)
        digest_at[chan][digest_count[chan]/DIGEST_STEP-1] = digest[chan];
    end

    if (i_rst_n && i_dec_valid && dec_mask[int'(i_dec.chan)]) begin
      int chan;
      chan = int'(i_dec.chan);
      dec_edge[chan].push_back(now);
      dec_epoch[chan].push_back(int'(i_dec.epoch));
      dec_slicer_re[chan].push_back(int'(i_dec.slicer_in.re));
      dec_slicer_im[chan].push_back(int'(i_dec.slicer_in.im));
      dec_re[chan].push_back(int'(i_dec.re));
      dec_im[chan].push_back(int'(i_dec.im));
      dec_hold[chan].push_back(i_dec.hold);
    end
  end

  // SOFTWARE ACCESS
  // The software calls from the testbench's scope, so this instance hands
  // its own scope to the C side, which switches to it for every call below.
  import "DPI-C" context function void dh_tb_regs_scope();
  initial dh_tb_regs_scope();

  export "DPI-C" function tb_regs_log;
  export "DPI-C" function tb_regs_edge;
  export "DPI-C" function tb_regs_access;
  export "DPI-C" function tb_regs_beats;
  export "DPI-C" function tb_regs_beat_edge;
  export "DPI-C" function tb_regs_packets;
  export "DPI-C" function tb_regs_packet_edge;
  export "DPI-C" function tb_regs_restarts;
  export "DPI-C" function tb_regs_restart_edge;
  export "DPI-C" function tb_regs_irq_changes;
  export "DPI-C" function tb_regs_irq_change;
  export "DPI-C" function tb_regs_decisions;
  export "DPI-C" function tb_regs_decision;
  export "DPI-C" function tb_regs_log_decisions;
  export "DPI-C" function tb_regs_digest;
  export "DPI-C" function tb_regs_decision_held;

  // Clears every event log and starts or stops logging.
  function automatic void tb_regs_log(input int on);
    log_on = on != 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      beat_edge[c].delete();
      packet_edge[c].delete();
      restart_edge[c].delete();
    end
    irq_edge.delete();
    irq_level.delete();
  endfunction

  function automatic longint tb_regs_edge();
    return edges;
  endfunction

  // Edge of the last access phase, with its wait states
  function automatic longint tb_regs_access(output int write, output int addr, output int err,
                                            output int waits);
    waits = int'(access_edge - setup_edge) - 1;
    write = int'(access_write);
    addr  = access_addr;
    err   = int'(access_err);
    return access_edge;
  endfunction

  function automatic int tb_regs_beats(input int chan);
    return beat_edge[chan].size();
  endfunction

  function automatic longint tb_regs_beat_edge(input int chan, input int index);
    return beat_edge[chan][index];
  endfunction

  function automatic int tb_regs_packets(input int chan);
    return packet_edge[chan].size();
  endfunction

  function automatic longint tb_regs_packet_edge(input int chan, input int index);
    return packet_edge[chan][index];
  endfunction

  function automatic int tb_regs_restarts(input int chan);
    return restart_edge[chan].size();
  endfunction

  function automatic longint tb_regs_restart_edge(input int chan, input int index);
    return restart_edge[chan][index];
  endfunction

  function automatic int tb_regs_irq_changes();
    return irq_edge.size();
  endfunction

  function automatic longint tb_regs_irq_change(input int index, output int level);
    level = int'(irq_level[index]);
    return irq_edge[index];
  endfunction

  // Clears the decision log and selects the channels to log.
  function automatic void tb_regs_log_decisions(input int mask);
    dec_mask = NUM_CHANNELS'(mask);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      dec_edge[c].delete();
      dec_epoch[c].delete();
      dec_slicer_re[c].delete();
      dec_slicer_im[c].delete();
      dec_re[c].delete();
      dec_im[c].delete();
      dec_hold[c].delete();
    end
  endfunction

  // Decisions of the channel since the last reset, and the digest after the
  // given multiple of DIGEST_STEP of them (0 when it was not reached).
  function automatic longint tb_regs_digest(input int chan, input int step,
                                            output longint unsigned hash);
    hash = step >= 1 && step <= DIGEST_KEEP && 64'(step) * DIGEST_STEP <= digest_count[chan] ?
        digest_at[chan][step-1] : 0;
    return digest_count[chan];
  endfunction

  // The hold flag of a logged decision
  function automatic int tb_regs_decision_held(input int chan, input int index);
    return int'(dec_hold[chan][index]);
  endfunction

  function automatic int tb_regs_decisions(input int chan);
    return dec_edge[chan].size();
  endfunction

  function automatic longint tb_regs_decision(input int chan, input int index, output int epoch,
                                              output int slicer_re, output int slicer_im,
                                              output int re, output int im);
    epoch = dec_epoch[chan][index];
    slicer_re = dec_slicer_re[chan][index];
    slicer_im = dec_slicer_im[chan][index];
    re = dec_re[chan][index];
    im = dec_im[chan][index];
    return dec_edge[chan][index];
  endfunction

  // TIMED ACCESSES
  // The software calls these over DPI. A time-consuming exported task does
  // not build in Verilator, so there the testbench's request loop calls them.
`ifndef VERILATOR
  export "DPI-C" task tb_regs_access_at;
  export "DPI-C" task tb_regs_reset_access;
  export "DPI-C" task tb_regs_access_after;
`endif

  // An APB access whose access phase ends at edge target, so a register
  // takes a write at that edge. Returns at once with err = -1 if the edge is
  // too close to start a setup phase.
  task automatic tb_regs_access_at(input longint target, input int write, input int addr,
                                   input int data, input int strobe, output int rdata,
                                   output int err);
    logic [3:0] saved;
    if (target < edges + 3) begin
      err = -1;
      return;
    end
    while (edges + 1 < target - 2) @(posedge i_clk);
    saved = dh_tb.u_apb.write_strobe;
    dh_tb.u_apb.write_strobe = 4'(strobe);
    dh_tb.u_apb.transfer_now(write != 0, addr, data, rdata, err);
    dh_tb.u_apb.write_strobe = saved;
  endtask

  // Events of the current cycle, kept in variables for the timed tasks
  logic [NUM_CHANNELS-1:0] beat_now, tlast_now, restart_now, decision_now;
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      beat_now[c] = i_rst_n && i_s_tvalid && i_s_tready && int'(i_s_tdest) == c;
      tlast_now[c] = i_rst_n && i_m_tvalid && i_m_tready && i_m_tlast && int'(i_m_tdest) == c;
      restart_now[c] = i_rst_n && i_restart[c];
      decision_now[c] = i_rst_n && i_dec_valid && int'(i_dec.chan) == c;
    end
  end

  function automatic bit event_seen(int kind, int chan);
    if (kind == 0) return beat_now[chan];
    if (kind == 1) return tlast_now[chan];
    if (kind == 2) return restart_now[chan];
    return decision_now[chan];
  endfunction

  // Matching events that the next timed access lets pass first
  int event_skip = 0;
  export "DPI-C" function tb_regs_skip;
  function automatic void tb_regs_skip(input int count);
    event_skip = count;
  endfunction

  // An access whose access phase ends offset edges (2 or more) after the
  // next event of the kind on the channel: 0 an input beat taken, 1 an
  // output transfer with TLAST, 2 a restart pulse, 3 a decision. The event's edge is
  // returned in event_edge.
  task automatic tb_regs_access_after(input int kind, input int chan, input int offset,
                                      input int write, input int addr, input int data,
                                      input int strobe, output longint event_edge, output int rdata,
                                      output int err);
    logic [3:0] saved;
    @(posedge i_clk);
    forever begin
      if (event_seen(kind, chan)) begin
        if (event_skip == 0) break;
        event_skip--;
      end
      @(posedge i_clk);
    end
    event_edge = edges + 1;
    repeat (offset - 2) @(posedge i_clk);
    saved = dh_tb.u_apb.write_strobe;
    dh_tb.u_apb.write_strobe = 4'(strobe);
    dh_tb.u_apb.transfer_now(write != 0, addr, data, rdata, err);
    dh_tb.u_apb.write_strobe = saved;
  endtask

  // Block reset for the given cycles, then one access whose setup phase is
  // the first cycle with the reset high.
  task automatic tb_regs_reset_access(input int cycles, input int write, input int addr,
                                      input int data, output int rdata, output int err);
    @(posedge i_clk);
    dh_tb.rst_n <= 1'b0;
    repeat (cycles) @(posedge i_clk);
    dh_tb.rst_n <= 1'b1;
    dh_tb.u_apb.transfer_now(write != 0, addr, data, rdata, err);
  endtask

endmodule
