// APB register file with channel start control, status, interrupt and counters.
module dh_ctrl
  import dh_pkg::*;
  import dh_ctrl_pkg::*;
  import dh_seq_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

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
    output logic        o_irq,

    // CHANNEL CONTROL
    output logic     [NUM_CHANNELS-1:0] o_enable,
    output logic     [NUM_CHANNELS-1:0] o_restart,
    output mode_t    [NUM_CHANNELS-1:0] o_mode,
    output live_t    [NUM_CHANNELS-1:0] o_live,
    output loopctl_t [NUM_CHANNELS-1:0] o_loopctl,
    output logic     [NUM_CHANNELS-1:0] o_override,
    output tune_t    [NUM_CHANNELS-1:0] o_tune,

    // TABLE PORTS
    output logic              o_map_req,
    output logic              o_map_we,
    output logic [CHAN_W+5:0] o_map_addr,
    output logic [       7:0] o_map_wdata,
    input  logic              i_map_ack,
    input  logic [       7:0] i_map_rdata,
    output logic              o_coef_req,
    output logic              o_coef_we,
    output logic [CHAN_W+4:0] o_coef_addr,
    output logic [      15:0] o_coef_wdata,
    input  logic              i_coef_ack,
    input  logic [      15:0] i_coef_rdata,

    // EVENTS
    input logic  [NUM_CHANNELS-1:0] i_frame_lock,
    input logic                     i_in_drop_valid,
    input chan_t                    i_in_drop_chan,
    input logic                     i_fifo_err_valid,
    input chan_t                    i_fifo_err_chan,
    input logic                     i_clamp_valid,
    input chan_t                    i_clamp_chan,
    input logic                     i_gain_valid,
    input chan_t                    i_gain_chan,
    input logic  [            15:0] i_gain,
    input logic                     i_rs_valid,
    input chan_t                    i_rs_chan,
    input logic                     i_rs_fail,
    input logic  [             3:0] i_rs_bytes,
    input logic  [             6:0] i_rs_bits,
    input logic                     i_ring_drop_valid,
    input chan_t                    i_ring_drop_chan,
    input logic                     i_sent_valid,
    input chan_t                    i_sent_chan,

    /* verilator lint_off UNUSEDSIGNAL */
    // SEQUENCER
    input lock_t          [NUM_CHANNELS-1:0]                  i_lock,
    input logic           [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] i_seq_state,
    input logic           [NUM_CHANNELS-1:0]                  i_auto_restart,
    input restart_cause_e [NUM_CHANNELS-1:0]                  i_auto_cause,

    // DEINTERLEAVER LOSSES
    input logic        i_lost_valid,
    input chan_t       i_lost_chan,
    input logic  [3:0] i_lost_count,

    // DECISIONS FOR MER AND CAPTURE
    input logic                      i_dec_valid,
    input dec_t                      i_dec,
    input epoch_t [NUM_CHANNELS-1:0] i_epoch
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [31:0] CONFIG_VALUE = {
    8'd0, 8'(FIFO_WATERMARK), 8'(FIFO_DEPTH), 4'd0, 4'(NUM_CHANNELS)
  };

  // REGISTERS
  logic      [NUM_CHANNELS-1:0]                              enable_r;
  logic      [NUM_CHANNELS-1:0]                              running_r;
  logic      [NUM_CHANNELS-1:0]                              restart_r;
  mode_reg_t [NUM_CHANNELS-1:0]                              mode_staged_r;
  logic      [NUM_CHANNELS-1:0][     RATIO_W-1:0]            ratio_staged_r;
  mode_reg_t [NUM_CHANNELS-1:0]                              mode_active_r;
  logic      [NUM_CHANNELS-1:0][     RATIO_W-1:0]            ratio_active_r;
  logic      [NUM_CHANNELS-1:0][     CFREQ_W-1:0]            carrier_freq_r;
  logic      [NUM_CHANNELS-1:0][            15:0]            agc_setpoint_r;
  logic      [NUM_CHANNELS-1:0][             3:0]            agc_shift_r;
  logic      [NUM_CHANNELS-1:0][             3:0]            fsync_hits_r;
  logic      [NUM_CHANNELS-1:0][             3:0]            fsync_misses_r;
  logic      [NUM_CHANNELS-1:0]                              credit_enable_r;
  logic      [NUM_CHANNELS-1:0][             5:0]            loopctl_r;
  logic      [NUM_CHANNELS-1:0][    STATUS_W-1:0]            status_r;
  logic      [NUM_CHANNELS-1:0][    STATUS_W-1:0]            irq_enable_r;
  logic      [NUM_CHANNELS-1:0]                              lock_r;
  logic      [NUM_CHANNELS-1:0]                              lock_prev_r;
  logic      [NUM_CHANNELS-1:0][            15:0]            agc_gain_r;
  logic                                                      irq_r;

  logic      [NUM_CHANNELS-1:0][NUM_COUNTERS-1:0][CNT_W-1:0] count_r;
  logic      [NUM_CHANNELS-1:0][NUM_COUNTERS-1:0][CNT_W-1:0] snap_r;

  // APB TRANSFER STATE
  access_e                                                   access_r;
  write_e                                                    write_sel_r;
  logic      [        CH_W-1:0]                              chan_r;
  logic      [            31:0]                              rdata_r;
  logic                                                      pready_r;
  logic                                                      req_r;
  logic                                                      table_we_r;
  logic      [             5:0]                              table_index_r;
  logic      [            15:0]                              table_wdata_r;

  logic                                                      setup;
  logic                                                      access_phase;
  logic                                                      done;
  logic                                                      write_done;

  assign setup        = i_psel && !i_penable;
  assign access_phase = i_psel && i_penable;
  assign done         = access_phase && pready_r;
  assign write_done   = done && i_pwrite && (access_r == ACC_REG);

  // ADDRESS DECODE
  logic    [      5:0] addr_block;
  logic    [OFS_W-1:0] addr_ofs;
  logic    [ CH_W-1:0] addr_chan;
  logic                addr_global;
  logic                addr_channel;
  logic                addr_capture;
  logic                table_write_ok;
  logic                snapshot_chan_bad;
  access_e             decode_access;
  write_e              decode_write;
  logic    [     31:0] decode_rdata;
  logic    [CNT_W-1:0] snap_read;
  logic    [OFS_W-1:0] counter_offset;
  logic    [      2:0] counter_index;
  logic    [      4:0] coef_index;

  assign addr_block = i_paddr[15:10];
  assign addr_ofs = {i_paddr[OFS_W-1:2], 2'b00};
  assign addr_chan = CH_W'(addr_block - CHAN_BLOCK_FIRST);
  assign addr_global = (addr_block == 6'd0);
  assign addr_channel = (addr_block >= CHAN_BLOCK_FIRST) &&
      ({1'b0, addr_block} < {1'b0, CHAN_BLOCK_FIRST} + 7'(NUM_CHANNELS));
  assign addr_capture = (i_paddr[15:14] == 2'b10);
  assign table_write_ok = !running_r[addr_chan] &&
      (i_pstrb[0] && (addr_ofs[9:8] == OFS_MAP_PAGE || i_pstrb[1]));
  assign snapshot_chan_bad = i_pstrb[0] && ({1'b0, i_pwdata[2:0]} >= 4'(NUM_CHANNELS));
  assign counter_offset = addr_ofs - OFS_CNT_FIRST;
  assign counter_index = counter_offset[4:2];
  assign coef_index = addr_ofs[6:2];

  always_comb begin
    snap_read = '0;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      if (counter_index == 3'(k)) snap_read = snap_r[addr_chan][k];
    end
  end

  always_comb begin
    decode_access = ACC_ERR;
    decode_write  = WR_NONE;
    decode_rdata  = '0;

    if (addr_global) begin
      decode_access = ACC_REG;
      unique case (addr_ofs)
        OFS_ID:                               decode_rdata = ID_VALUE;
        OFS_CONFIG:                           decode_rdata = CONFIG_VALUE;
        OFS_SNAPSHOT: begin
          decode_write = WR_SNAPSHOT;
          if (i_pwrite && snapshot_chan_bad) decode_access = ACC_ERR;
        end
        OFS_IRQ_SUMMARY: begin
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            decode_rdata[c] = |(status_r[c] & irq_enable_r[c]);
          end
        end
        OFS_CAPTURE_CTRL, OFS_CAPTURE_STATUS: decode_rdata = '0;
        default:                              decode_access = ACC_ERR;
      endcase
    end else if (addr_capture) begin
      decode_access = ACC_REG;
    end else if (addr_channel) begin
      decode_access = ACC_REG;
      if (addr_ofs[9:8] == OFS_MAP_PAGE) begin
        decode_access = (i_pwrite && !table_write_ok) ? ACC_ERR : ACC_MAP;
      end else if (addr_ofs[9:8] == OFS_SRRC_PAGE && addr_ofs[7] == 1'b0 &&
                   coef_index < 5'(SRRC_WORDS)) begin
        decode_access = (i_pwrite && !table_write_ok) ? ACC_ERR : ACC_COEF;
      end else if (addr_ofs >= OFS_LATER_FIRST && addr_ofs <= OFS_LATER_LAST) begin
        decode_rdata = '0;
      end else if (addr_ofs >= OFS_CNT_FIRST && counter_offset < OFS_W'(4 * NUM_COUNTERS)) begin
        decode_rdata = snap_read;
      end else begin
        unique case (addr_ofs)
          OFS_CTRL: begin
            decode_write = WR_CTRL;
            decode_rdata = {31'd0, enable_r[addr_chan]};
          end
          OFS_MODE: begin
            decode_write = WR_MODE;
            decode_rdata = mode_word(mode_staged_r[addr_chan]);
          end
          OFS_RATIO: begin
            decode_write = WR_RATIO;
            decode_rdata = 32'(ratio_staged_r[addr_chan]);
          end
          OFS_ACTIVE_MODE: begin
            decode_rdata = mode_word(mode_active_r[addr_chan]);
            decode_rdata[31] = running_r[addr_chan];
          end
          OFS_ACTIVE_RATIO: decode_rdata = 32'(ratio_active_r[addr_chan]);
          OFS_CARRIER_FREQ: begin
            decode_write = WR_CARRIER_FREQ;
            decode_rdata = 32'(carrier_freq_r[addr_chan]);
          end
          OFS_AGC: begin
            decode_write = WR_AGC;
            decode_rdata = {12'd0, agc_shift_r[addr_chan], agc_setpoint_r[addr_chan]};
          end
          OFS_FSYNC: begin
            decode_write = WR_FSYNC;
            decode_rdata = {24'd0, fsync_misses_r[addr_chan], fsync_hits_r[addr_chan]};
          end
          OFS_CREDIT: begin
            decode_write = WR_CREDIT;
            decode_rdata = {31'd0, credit_enable_r[addr_chan]};
          end
          OFS_LOOPCTL: begin
            decode_write = WR_LOOPCTL;
            decode_rdata = {26'd0, loopctl_r[addr_chan]};
          end
          OFS_STATUS: begin
            decode_write = WR_STATUS;
            decode_rdata = 32'(status_r[addr_chan]);
          end
          OFS_IRQ_ENABLE: begin
            decode_write = WR_IRQ_ENABLE;
            decode_rdata = 32'(irq_enable_r[addr_chan]);
          end
          OFS_LOCK: decode_rdata = 32'(lock_r[addr_chan]) << LOCK_FRAME;
          OFS_AGC_GAIN: decode_rdata = {16'd0, agc_gain_r[addr_chan]};
          OFS_MER: decode_rdata = '0;
          default: decode_access = ACC_ERR;
        endcase
      end
    end
  end

  // APB HANDSHAKE
  logic table_ack;
  logic [15:0] table_rdata;

  assign table_ack   = (access_r == ACC_MAP) ? i_map_ack : i_coef_ack;
  assign table_rdata = (access_r == ACC_MAP) ? 16'(i_map_rdata[MAP_BITS-1:0]) : i_coef_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_r      <= ACC_REG;
      write_sel_r   <= WR_NONE;
      chan_r        <= '0;
      rdata_r       <= '0;
      pready_r      <= 1'b0;
      req_r         <= 1'b0;
      table_we_r    <= 1'b0;
      table_index_r <= '0;
      table_wdata_r <= '0;
    end else begin
      if (setup && !req_r) begin
        access_r      <= decode_access;
        write_sel_r   <= decode_write;
        chan_r        <= addr_chan;
        rdata_r       <= decode_rdata;
        pready_r      <= (decode_access == ACC_REG) || (decode_access == ACC_ERR);
        req_r         <= (decode_access == ACC_MAP) || (decode_access == ACC_COEF);
        table_we_r    <= i_pwrite;
        table_index_r <= addr_ofs[7:2];
        table_wdata_r <= i_pwdata[15:0];
      end else if (done) begin
        pready_r <= 1'b0;
      end

      if (req_r && table_ack) begin
        req_r    <= 1'b0;
        pready_r <= 1'b1;
        if (!table_we_r) begin
          rdata_r <= 32'(table_rdata);
        end
      end
    end
  end

  assign o_pready = pready_r && i_rst_n;
  assign o_pslverr = o_pready && (access_r == ACC_ERR);
  assign o_prdata = rdata_r;

  assign o_map_req = req_r && (access_r == ACC_MAP);
  assign o_map_we = table_we_r;
  assign o_map_addr = {CHAN_W'(chan_r), table_index_r};
  assign o_map_wdata = {2'b00, table_wdata_r[MAP_BITS-1:0]};

  assign o_coef_req = req_r && (access_r == ACC_COEF);
  assign o_coef_we = table_we_r;
  assign o_coef_addr = {CHAN_W'(chan_r), table_index_r[4:0]};
  assign o_coef_wdata = table_wdata_r;

  // REGISTER WRITES
  logic [31:0] write_mask;
  logic [NUM_CHANNELS-1:0] write_chan;
  logic ctrl_enable_new;
  logic ctrl_restart;
  logic ctrl_start;
  logic mode_valid;
  logic [NUM_CHANNELS-1:0] config_error;

  assign write_mask = lane_mask(i_pstrb);
  assign ctrl_enable_new = i_pstrb[0] ? i_pwdata[0] : enable_r[chan_r];
  assign ctrl_restart = i_pstrb[0] && i_pwdata[1];
  assign ctrl_start = ctrl_enable_new && (!enable_r[chan_r] || ctrl_restart);
  assign mode_valid = (mode_staged_r[chan_r].order <= ORDER_MAX) &&
      (mode_staged_r[chan_r].decim <= DECIM_MAX) && (ratio_staged_r[chan_r] >= RATIO_MIN) &&
      (ratio_staged_r[chan_r] <= RATIO_MAX);

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      write_chan[c]   = write_done && (chan_r == CH_W'(c));
      config_error[c] = write_chan[c] && (write_sel_r == WR_CTRL) && ctrl_start && !mode_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r        <= '0;
      running_r       <= '0;
      restart_r       <= '0;
      mode_staged_r   <= '0;
      ratio_staged_r  <= '0;
      mode_active_r   <= '0;
      ratio_active_r  <= '0;
      carrier_freq_r  <= '0;
      agc_setpoint_r  <= '0;
      agc_shift_r     <= '0;
      fsync_hits_r    <= {NUM_CHANNELS{4'd3}};
      fsync_misses_r  <= {NUM_CHANNELS{4'd3}};
      credit_enable_r <= '0;
      loopctl_r       <= '0;
      irq_enable_r    <= '0;
    end else begin
      restart_r <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (write_chan[c]) begin
          unique case (write_sel_r)
            WR_CTRL: begin
              enable_r[c] <= ctrl_enable_new;
              if (!ctrl_enable_new) begin
                running_r[c] <= 1'b0;
              end else if (ctrl_start) begin
                running_r[c] <= mode_valid;
                restart_r[c] <= mode_valid;
                if (mode_valid) begin
                  mode_active_r[c]  <= mode_staged_r[c];
                  ratio_active_r[c] <= ratio_staged_r[c];
                end
              end
            end
            WR_MODE: begin
              mode_staged_r[c] <=
                  mode_fields(11'(merge_lanes(mode_word(mode_staged_r[c]), i_pwdata, i_pstrb)));
            end
            WR_RATIO: begin
              ratio_staged_r[c] <= RATIO_W'(merge_lanes(32'(ratio_staged_r[c]), i_pwdata, i_pstrb));
            end
            WR_CARRIER_FREQ: begin
              carrier_freq_r[c] <= CFREQ_W'(merge_lanes(32'(carrier_freq_r[c]), i_pwdata, i_pstrb));
            end
            WR_AGC: begin
              if (i_pstrb[0]) agc_setpoint_r[c][7:0] <= i_pwdata[7:0];
              if (i_pstrb[1]) agc_setpoint_r[c][15:8] <= i_pwdata[15:8];
              if (i_pstrb[2]) agc_shift_r[c] <= i_pwdata[19:16];
            end
            WR_FSYNC: begin
              if (i_pstrb[0]) begin
                fsync_hits_r[c]   <= i_pwdata[3:0];
                fsync_misses_r[c] <= i_pwdata[7:4];
              end
            end
            WR_CREDIT: begin
              if (i_pstrb[0]) credit_enable_r[c] <= i_pwdata[0];
            end
            WR_LOOPCTL: begin
              if (i_pstrb[0]) loopctl_r[c] <= i_pwdata[5:0];
            end
            WR_IRQ_ENABLE: begin
              if (i_pstrb[0]) irq_enable_r[c] <= i_pwdata[STATUS_W-1:0];
            end
            default: ;
          endcase
        end
      end
    end
  end

  // EVENT INPUT STAGE
  logic  [NUM_COUNTERS-1:0]                event_valid_r;
  chan_t [NUM_COUNTERS-1:0]                event_chan_r;
  logic  [NUM_COUNTERS-1:0][CNT_INC_W-1:0] event_inc_r;
  logic                                    clamp_valid_r;
  logic  [        CH_W-1:0]                clamp_chan_r;
  logic                                    gain_valid_r;
  logic  [        CH_W-1:0]                gain_chan_r;
  logic  [            15:0]                gain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= '0;
      clamp_valid_r <= 1'b0;
      gain_valid_r  <= 1'b0;
    end else begin
      event_valid_r[CNT_IN_DROPS]    <= i_in_drop_valid;
      event_valid_r[CNT_FIFO_ERRORS] <= i_fifo_err_valid;
      event_valid_r[CNT_PKTS_SENT]   <= i_sent_valid;
      event_valid_r[CNT_CORR_BYTES]  <= i_rs_valid && !i_rs_fail;
      event_valid_r[CNT_CORR_BITS]   <= i_rs_valid && !i_rs_fail;
      event_valid_r[CNT_UNCORR_PKTS] <= i_rs_valid && i_rs_fail;
      event_valid_r[CNT_RING_DROPS]  <= i_ring_drop_valid;
      clamp_valid_r                  <= i_clamp_valid;
      gain_valid_r                   <= i_gain_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    event_chan_r[CNT_IN_DROPS]    <= i_in_drop_chan;
    event_chan_r[CNT_FIFO_ERRORS] <= i_fifo_err_chan;
    event_chan_r[CNT_PKTS_SENT]   <= i_sent_chan;
    event_chan_r[CNT_CORR_BYTES]  <= i_rs_chan;
    event_chan_r[CNT_CORR_BITS]   <= i_rs_chan;
    event_chan_r[CNT_UNCORR_PKTS] <= i_rs_chan;
    event_chan_r[CNT_RING_DROPS]  <= i_ring_drop_chan;
    event_inc_r[CNT_IN_DROPS]     <= CNT_INC_W'(1);
    event_inc_r[CNT_FIFO_ERRORS]  <= CNT_INC_W'(1);
    event_inc_r[CNT_PKTS_SENT]    <= CNT_INC_W'(1);
    event_inc_r[CNT_CORR_BYTES]   <= CNT_INC_W'(i_rs_bytes);
    event_inc_r[CNT_CORR_BITS]    <= i_rs_bits;
    event_inc_r[CNT_UNCORR_PKTS]  <= CNT_INC_W'(1);
    event_inc_r[CNT_RING_DROPS]   <= CNT_INC_W'(1);
    clamp_chan_r                  <= i_clamp_chan[CH_W-1:0];
    gain_chan_r                   <= i_gain_chan[CH_W-1:0];
    gain_r                        <= i_gain;
  end

  // COUNTERS
  // One saturating adder per counter kind, shared by the channels, since each
  // event source names one channel per cycle.
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] count_sum;
  logic snapshot_fire;
  logic snapshot_clear;
  logic [CH_W-1:0] snapshot_chan;

  assign snapshot_fire  = write_done && (write_sel_r == WR_SNAPSHOT) && i_pstrb[0];
  assign snapshot_clear = i_pstrb[1] && i_pwdata[8];
  assign snapshot_chan  = CH_W'(i_pwdata[2:0]);

  always_comb begin
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      logic [CNT_W:0] sum;
      sum = {1'b0, count_r[event_chan_r[k][CH_W-1:0]][k]} + (CNT_W + 1)'(event_inc_r[k]);
      count_sum[k] = sum[CNT_W] ? '1 : sum[CNT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      snap_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          logic hit;
          hit = event_valid_r[k] && (event_chan_r[k][CH_W-1:0] == CH_W'(c));
          if (snapshot_fire && snapshot_clear && snapshot_chan == CH_W'(c)) begin
            count_r[c][k] <= hit ? CNT_W'(event_inc_r[k]) : '0;
          end else if (hit) begin
            count_r[c][k] <= count_sum[k];
          end
          if (snapshot_fire && snapshot_chan == CH_W'(c)) begin
            snap_r[c][k] <= count_r[c][k];
          end
        end
      end
    end
  end

  // STATUS AND INTERRUPT
  logic [NUM_CHANNELS-1:0][STATUS_W-1:0] status_set;
  logic [NUM_CHANNELS-1:0][STATUS_W-1:0] status_clear;
  logic [NUM_CHANNELS-1:0]               irq_pending;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      status_set[c] = '0;
      status_set[c][ST_IN_DROP] = event_valid_r[CNT_IN_DROPS] &&
          (event_chan_r[CNT_IN_DROPS][CH_W-1:0] == CH_W'(c));
      status_set[c][ST_FIFO_ERR] = event_valid_r[CNT_FIFO_ERRORS] &&
          (event_chan_r[CNT_FIFO_ERRORS][CH_W-1:0] == CH_W'(c));
      status_set[c][ST_NCO_CLAMP] = clamp_valid_r && (clamp_chan_r == CH_W'(c));
      status_set[c][ST_CONFIG_ERR] = config_error[c];
      status_set[c][ST_RING_DROP] = event_valid_r[CNT_RING_DROPS] &&
          (event_chan_r[CNT_RING_DROPS][CH_W-1:0] == CH_W'(c));
      status_set[c][ST_RS_FAIL] = event_valid_r[CNT_UNCORR_PKTS] &&
          (event_chan_r[CNT_UNCORR_PKTS][CH_W-1:0] == CH_W'(c));
      status_set[c][ST_FRAME_LOCK_FALL] = lock_prev_r[c] && !lock_r[c];
      status_set[c][ST_TS_LOCK_FALL] = 1'b0;

      status_clear[c] = (write_chan[c] && write_sel_r == WR_STATUS) ?
          (i_pwdata[STATUS_W-1:0] & write_mask[STATUS_W-1:0]) : '0;
      irq_pending[c] = |(status_r[c] & irq_enable_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r    <= '0;
      lock_r      <= '0;
      lock_prev_r <= '0;
      agc_gain_r  <= '0;
      irq_r       <= 1'b0;
    end else begin
      lock_r      <= i_frame_lock;
      lock_prev_r <= lock_r;
      irq_r       <= |irq_pending;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        status_r[c] <= (status_r[c] & ~status_clear[c]) | status_set[c];
        if (gain_valid_r && gain_chan_r == CH_W'(c)) begin
          agc_gain_r[c] <= gain_r;
        end
      end
    end
  end

  assign o_irq = irq_r;

  // CHANNEL OUTPUTS
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      o_mode[c].order = qam_e'(mode_active_r[c].order);
      o_mode[c].decim = decim_e'(mode_active_r[c].decim);
      o_mode[c].ratio = ratio_active_r[c];
      o_mode[c].rolloff_loaded = mode_active_r[c].rolloff_loaded;
      o_mode[c].invert = mode_active_r[c].invert;
      o_mode[c].dfe = mode_active_r[c].dfe;

      o_live[c].agc_setpoint = agc_setpoint_r[c];
      o_live[c].agc_shift = agc_shift_r[c];
      o_live[c].carrier_freq = carrier_freq_r[c];
      o_live[c].fsync_hits = fsync_hits_r[c];
      o_live[c].fsync_misses = fsync_misses_r[c];
      o_live[c].credit_enable = credit_enable_r[c];

      o_loopctl[c].timing_enable = loopctl_r[c][0];
      o_loopctl[c].timing_track = loopctl_r[c][1];
      o_loopctl[c].carrier_enable = loopctl_r[c][2];
      o_loopctl[c].carrier_track = loopctl_r[c][3];
      o_loopctl[c].eq_mode = (loopctl_r[c][5:4] == 2'd3) ? EQ_HOLD : eq_mode_e'(loopctl_r[c][5:4]);
    end
  end

  assign o_enable  = running_r;
  assign o_restart = restart_r;

  // ASSERTIONS
  // PPROT, the byte offset and the spare map bits carry no meaning here.
  logic unused_inputs;
  assign unused_inputs = ^{i_pprot, i_paddr[1:0], i_map_rdata[7:MAP_BITS], write_mask[31:STATUS_W]};

`ifndef SYNTHESIS
  a_penable_with_psel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup && i_rst_n |=> access_phase);

  a_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access_phase && !o_pready && i_rst_n |=> access_phase && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_error_with_ready :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready);

  a_ready_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> access_phase);

  a_map_ack_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_ack |-> o_map_req);

  a_coef_ack_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_coef_ack |-> o_coef_req);

  a_map_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_map_req && !i_map_ack |=> o_map_req && $stable(
      o_map_addr
  ) && $stable(
      o_map_we
  ) && $stable(
      o_map_wdata
  ));

  a_coef_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_coef_req && !i_coef_ack |=> o_coef_req && $stable(
      o_coef_addr
  ) && $stable(
      o_coef_we
  ) && $stable(
      o_coef_wdata
  ));

  a_table_write_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_map_req || o_coef_req) && table_we_r |-> !running_r[chan_r]);

  a_restart_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_restart |-> (o_restart & ~o_enable) == '0);

  a_event_chan_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_in_drop_valid -> 4'(i_in_drop_chan) < 4'(NUM_CHANNELS)) &&
      (i_fifo_err_valid -> 4'(i_fifo_err_chan) < 4'(NUM_CHANNELS)) &&
      (i_clamp_valid -> 4'(i_clamp_chan) < 4'(NUM_CHANNELS)) &&
      (i_gain_valid -> 4'(i_gain_chan) < 4'(NUM_CHANNELS)) &&
      (i_rs_valid -> 4'(i_rs_chan) < 4'(NUM_CHANNELS)) &&
      (i_ring_drop_valid -> 4'(i_ring_drop_chan) < 4'(NUM_CHANNELS)) &&
      (i_sent_valid -> 4'(i_sent_chan) < 4'(NUM_CHANNELS)));
`endif

  // TUNING STAND-IN
  // Reset values until the tuning registers are built.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      o_override[c]           = 1'b1;
      o_tune[c].timing_acq    = dh_interp_pkg::TIMING_GAIN_ACQ_RESET;
      o_tune[c].timing_trk    = dh_interp_pkg::TIMING_GAIN_TRK_RESET;
      o_tune[c].carrier_acq   = dh_derot_pkg::CARRIER_GAIN_ACQ_RESET;
      o_tune[c].carrier_trk   = dh_derot_pkg::CARRIER_GAIN_TRK_RESET;
      o_tune[c].cma_step      = dh_eq_pkg::CMA_STEP_RESET;
      o_tune[c].lms_step      = dh_eq_pkg::LMS_STEP_RESET;
      o_tune[c].eq_enter      = dh_eq_pkg::EQ_ENTER_RESET;
      o_tune[c].eq_exit       = dh_eq_pkg::EQ_EXIT_RESET;
      o_tune[c].los_power     = dh_agc_pkg::LOS_POWER_RESET;
      o_tune[c].frame_timeout = FRAME_TIMEOUT_RESET;
      o_tune[c].mer_log2      = 5'd16;
    end
  end

endmodule
