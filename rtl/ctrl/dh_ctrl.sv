// APB register file with channel start control, settings and measurements.
module dh_ctrl
  import dh_pkg::*;
  import dh_ctrl_pkg::*;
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
    output logic                   o_map_req,
    output logic                   o_map_we,
    output map_addr_t              o_map_addr,
    output logic      [       7:0] o_map_wdata,
    input  logic                   i_map_ack,
    input  logic      [       7:0] i_map_rdata,
    output logic                   o_coef_req,
    output logic                   o_coef_we,
    output logic      [CHAN_W+4:0] o_coef_addr,
    output logic      [      15:0] o_coef_wdata,
    input  logic                   i_coef_ack,
    input  logic      [      15:0] i_coef_rdata,

    // EVENTS
    // Frame lock reaches the registers through the sequencer's lock state
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [NUM_CHANNELS-1:0] i_frame_lock,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     i_in_drop_valid,
    input chan_t                    i_in_drop_chan,
    input logic                     i_fifo_err_valid,
    input chan_t                    i_fifo_err_chan,
    input logic                     i_clamp_valid,
    input chan_t                    i_clamp_chan,
    input logic                     i_reload_valid,     // timing integrator reloaded at its limit
    input chan_t                    i_reload_chan,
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

    // SEQUENCER
    input lock_t          [NUM_CHANNELS-1:0]                  i_lock,
    input logic           [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] i_seq_state,
    input logic           [NUM_CHANNELS-1:0]                  i_auto_restart,
    input restart_cause_e [NUM_CHANNELS-1:0]                  i_auto_cause,
    input logic           [NUM_CHANNELS-1:0]                  i_los_wait,

    // DEINTERLEAVER LOSSES
    input logic        i_lost_valid,
    input chan_t       i_lost_chan,
    input logic  [3:0] i_lost_count,

    // DECISIONS FOR MER AND CAPTURE
    input logic                        i_dec_valid,
    input dec_t                        i_dec,
    input epoch_t   [NUM_CHANNELS-1:0] i_epoch,
    input loopctl_t [NUM_CHANNELS-1:0] i_loopctl     // as the stages run it
);

  localparam logic [31:0] CONFIG_VALUE = {
    8'd0, 8'(FIFO_WATERMARK), 8'(FIFO_DEPTH), 4'd0, 4'(NUM_CHANNELS)
  };
  localparam int ACCESS_WAIT_MAX = SRRC_WORDS + 2;  // a coefficient access, the longest

  // REGISTERS
  logic      [           CH_W-1:0]                   capture_chan_r;
  logic                                              capture_wait_lock_r;
  logic      [   NUM_CHANNELS-1:0]                   sw_enable;
  mode_reg_t [   NUM_CHANNELS-1:0]                   mode_staged;
  logic      [   NUM_CHANNELS-1:0][     RATIO_W-1:0] ratio_staged;
  mode_reg_t [   NUM_CHANNELS-1:0]                   mode_active;
  logic      [   NUM_CHANNELS-1:0][   LOOPCTL_W-1:0] loopctl_word;
  logic      [   NUM_CHANNELS-1:0]                   config_error;
  logic      [   NUM_CHANNELS-1:0]                   auto_take;
  logic      [   NUM_CHANNELS-1:0]                   auto_los;

  // SUBMODULE RESULTS
  logic      [   NUM_CHANNELS-1:0][    STATUS_W-1:0] status;
  logic      [   NUM_CHANNELS-1:0][    STATUS_W-1:0] irq_enable;
  lock_t     [   NUM_CHANNELS-1:0]                   lock;
  logic      [   NUM_CHANNELS-1:0]                   los_wait;
  logic      [   NUM_CHANNELS-1:0][ SEQ_STATE_W-1:0] seq_state;
  logic      [   NUM_CHANNELS-1:0][            15:0] agc_gain;
  logic      [   NUM_CHANNELS-1:0][            15:0] timing_reloads;
  logic      [   NUM_CHANNELS-1:0]                   irq_pending;
  logic      [   NUM_COUNTERS-1:0][       CNT_W-1:0] read_snap;
  logic                                              snap_read_r;
  logic      [                2:0]                   snap_index_r;
  logic      [   NUM_CHANNELS-1:0][            31:0] mer;
  logic      [   NUM_CHANNELS-1:0][             7:0] mer_posts;
  logic      [   NUM_CHANNELS-1:0]                   mer_lms;
  logic      [   NUM_CHANNELS-1:0][MER_WINDOW_W-1:0] mer_log2;
  logic      [   NUM_CHANNELS-1:0][MER_WINDOW_W-1:0] mer_window;
  logic                                              capture_busy;
  logic                                              capture_done;
  logic                                              capture_cut;
  logic      [CAPTURE_COUNT_W-1:0]                   capture_entries;
  logic                                              capture_ack;
  logic      [               31:0]                   capture_rdata;

  // APB TRANSFER STATE
  access_e                                           access_r;
  write_e                                            write_sel_r;
  logic      [           CH_W-1:0]                   chan_r;
  logic      [               31:0]                   rdata_r;
  logic                                              pready_r;
  logic                                              req_r;
  logic                                              table_we_r;
  logic      [    MAP_INDEX_W-1:0]                   table_index_r;
  logic      [               15:0]                   table_wdata_r;
  logic      [CAPTURE_INDEX_W-1:0]                   capture_index_r;

  logic                                              setup;
  logic                                              access_phase;
  logic                                              stray_access;
  logic                                              done;
  logic                                              write_done;

  // An access phase whose setup met a block reset has no transfer behind it.
  // It is refused in the next cycle so that the requester is never left waiting.
  assign setup        = i_psel && !i_penable;
  assign access_phase = i_psel && i_penable;
  assign stray_access = access_phase && !pready_r && !req_r;
  assign done         = access_phase && pready_r;
  assign write_done   = done && i_pwrite && (access_r == ACC_REG);

  // ADDRESS DECODE
  logic    [            5:0] addr_block;
  logic    [      OFS_W-1:0] addr_ofs;
  logic    [       CH_W-1:0] addr_chan;
  logic                      addr_map_window;
  logic    [       CH_W-1:0] window_chan;
  logic                      window_chan_ok;
  logic    [       CH_W-1:0] table_chan;
  logic    [MAP_INDEX_W-1:0] table_index;
  logic                      addr_global;
  logic                      addr_channel;
  logic                      addr_capture;
  logic                      table_write_ok;
  logic                      write_chan_bad;
  access_e                   decode_access;
  write_e                    decode_write;
  logic    [           31:0] decode_rdata;
  logic                      addr_counter;
  logic                      snap_read;
  logic    [      OFS_W-1:0] counter_offset;
  logic    [            2:0] counter_index;
  logic    [            4:0] coef_index;

  assign addr_block = i_paddr[15:10];
  assign addr_ofs = {i_paddr[OFS_W-1:2], 2'b00};
  assign addr_chan = CH_W'(addr_block - CHAN_BLOCK_FIRST);
  assign addr_global = (addr_block == 6'd0);
  assign addr_channel = (addr_block >= CHAN_BLOCK_FIRST) &&
      ({1'b0, addr_block} < {1'b0, CHAN_BLOCK_FIRST} + 7'(NUM_CHANNELS));
  assign addr_capture = (i_paddr[15:14] == 2'b10);

  // The map window reaches all 256 entries of a channel's map, the channel
  // block only the first 64
  assign addr_map_window = (i_paddr[15:13] == MAP_WINDOW);
  assign window_chan = CH_W'(i_paddr[12:10]);
  assign window_chan_ok = ({1'b0, i_paddr[12:10]} < 4'(NUM_CHANNELS));
  assign table_chan = addr_map_window ? window_chan : addr_chan;
  assign table_index = addr_map_window ? i_paddr[MAP_INDEX_W+1:2] : MAP_INDEX_W'(addr_ofs[7:2]);
  assign table_write_ok = !o_enable[table_chan] &&
      (i_pstrb[0] && (addr_map_window || addr_ofs[9:8] == OFS_MAP_PAGE || i_pstrb[1]));
  assign write_chan_bad = i_pstrb[0] && ({1'b0, i_pwdata[2:0]} >= 4'(NUM_CHANNELS));
  assign counter_offset = addr_ofs - OFS_CNT_FIRST;
  assign counter_index = counter_offset[4:2];
  assign coef_index = addr_ofs[6:2];

  // A counter read starts its snapshot RAM read in the setup cycle
  assign addr_counter = addr_channel && (addr_ofs >= OFS_CNT_FIRST) &&
      (counter_offset < OFS_W'(4 * NUM_COUNTERS));
  assign snap_read = setup && !req_r && !i_pwrite && addr_counter;

  always_comb begin
    decode_access = ACC_ERR;
    decode_write  = WR_NONE;
    decode_rdata  = '0;

    if (addr_global) begin
      decode_access = ACC_REG;
      unique case (addr_ofs)
        OFS_ID:          decode_rdata = ID_VALUE;
        OFS_CONFIG:      decode_rdata = CONFIG_VALUE;
        OFS_SNAPSHOT: begin
          decode_write = WR_SNAPSHOT;
          if (i_pwrite && write_chan_bad) decode_access = ACC_ERR;
        end
        OFS_IRQ_SUMMARY: decode_rdata = 32'(irq_pending);
        OFS_CAPTURE_CTRL: begin
          decode_write = WR_CAPTURE_CTRL;
          decode_rdata = 32'(capture_chan_r);
          decode_rdata[CAPTURE_WAIT_LOCK] = capture_wait_lock_r;
          if (i_pwrite && write_chan_bad) decode_access = ACC_ERR;
        end
        OFS_CAPTURE_STATUS: begin
          decode_rdata = {3'd0, capture_entries, 13'd0, capture_cut, capture_done, capture_busy};
        end
        default:         decode_access = ACC_ERR;
      endcase
    end else if (addr_map_window) begin
      if (!window_chan_ok || (i_pwrite && !table_write_ok)) begin
        decode_access = ACC_ERR;
      end else begin
        decode_access = ACC_MAP;
      end
    end else if (addr_capture) begin
      if (!i_pwrite) begin
        decode_access = capture_busy ? ACC_ERR : ACC_CAPTURE;
      end else begin
        decode_access = ACC_REG;
      end
    end else if (addr_channel) begin
      decode_access = ACC_REG;
      if (addr_ofs[9:8] == OFS_MAP_PAGE) begin
        decode_access = (i_pwrite && !table_write_ok) ? ACC_ERR : ACC_MAP;
      end else if (addr_ofs[9:8] == OFS_SRRC_PAGE && addr_ofs[7] == 1'b0 &&
                   coef_index < 5'(SRRC_WORDS)) begin
        decode_access = (i_pwrite && !table_write_ok) ? ACC_ERR : ACC_COEF;
      end else if (addr_counter) begin
        decode_rdata = '0;  // from the snapshot RAM in the access cycle
      end else begin
        unique case (addr_ofs)
          OFS_CTRL: begin
            decode_write = WR_CTRL;
            decode_rdata = {31'd0, sw_enable[addr_chan]};
          end
          OFS_MODE: begin
            decode_write = WR_MODE;
            decode_rdata = mode_word(mode_staged[addr_chan]);
          end
          OFS_RATIO: begin
            decode_write = WR_RATIO;
            decode_rdata = 32'(ratio_staged[addr_chan]);
          end
          OFS_ACTIVE_MODE: begin
            decode_rdata = mode_word(mode_active[addr_chan]);
            decode_rdata[31] = o_enable[addr_chan];
          end
          OFS_ACTIVE_RATIO: decode_rdata = 32'(o_mode[addr_chan].ratio);
          OFS_CARRIER_FREQ: begin
            decode_write = WR_CARRIER_FREQ;
            decode_rdata = 32'($unsigned(o_live[addr_chan].carrier_freq));
          end
          OFS_AGC: begin
            decode_write = WR_AGC;
            decode_rdata = {12'd0, o_live[addr_chan].agc_shift, o_live[addr_chan].agc_setpoint};
          end
          OFS_FSYNC: begin
            decode_write = WR_FSYNC;
            decode_rdata = {24'd0, o_live[addr_chan].fsync_misses, o_live[addr_chan].fsync_hits};
          end
          OFS_CREDIT: begin
            decode_write = WR_CREDIT;
            decode_rdata = {31'd0, o_live[addr_chan].credit_enable};
          end
          OFS_LOOPCTL: begin
            decode_write = WR_LOOPCTL;
            decode_rdata = {24'd0, o_override[addr_chan], 1'b0, loopctl_word[addr_chan]};
          end
          OFS_TIMING_GAIN_ACQ: begin
            decode_write = WR_TIMING_GAIN_ACQ;
            decode_rdata = gain_word(o_tune[addr_chan].timing_acq);
          end
          OFS_TIMING_GAIN_TRK: begin
            decode_write = WR_TIMING_GAIN_TRK;
            decode_rdata = gain_word(o_tune[addr_chan].timing_trk);
          end
          OFS_CARRIER_GAIN_ACQ: begin
            decode_write = WR_CARRIER_GAIN_ACQ;
            decode_rdata = gain_word(o_tune[addr_chan].carrier_acq);
          end
          OFS_CARRIER_GAIN_TRK: begin
            decode_write = WR_CARRIER_GAIN_TRK;
            decode_rdata = gain_word(o_tune[addr_chan].carrier_trk);
          end
          OFS_EQ_STEP: begin
            decode_write = WR_EQ_STEP;
            decode_rdata = eq_step_word(o_tune[addr_chan].cma_step, o_tune[addr_chan].lms_step);
          end
          OFS_EQ_THRESH: begin
            decode_write = WR_EQ_THRESH;
            decode_rdata = {o_tune[addr_chan].eq_exit, o_tune[addr_chan].eq_enter};
          end
          OFS_LOS_THRESH: begin
            decode_write = WR_LOS_THRESH;
            decode_rdata = {o_tune[addr_chan].frame_timeout, o_tune[addr_chan].los_power};
          end
          OFS_MER_WINDOW: begin
            decode_write = WR_MER_WINDOW;
            decode_rdata = 32'(o_tune[addr_chan].mer_log2);
          end
          OFS_PHASE_GAIN_WIDE: begin
            decode_write = WR_PHASE_GAIN_WIDE;
            decode_rdata = gain_word(o_tune[addr_chan].phase_wide);
          end
          OFS_PHASE_GAIN_NARROW: begin
            decode_write = WR_PHASE_GAIN_NARROW;
            decode_rdata = gain_word(o_tune[addr_chan].phase_narrow);
          end
          OFS_PHASE_OFFLOAD: begin
            decode_write = WR_PHASE_OFFLOAD;
            decode_rdata = 32'(o_tune[addr_chan].offload_shift);
          end
          OFS_LOS_MARGIN: begin
            decode_write = WR_LOS_MARGIN;
            decode_rdata = 32'(o_tune[addr_chan].los_margin);
          end
          OFS_TIMING_LIMIT: begin
            decode_write = WR_TIMING_LIMIT;
            decode_rdata = 32'(o_tune[addr_chan].timing_limit);
          end
          OFS_STATUS: begin
            decode_write = WR_STATUS;
            decode_rdata = status[addr_chan];
          end
          OFS_IRQ_ENABLE: begin
            decode_write = WR_IRQ_ENABLE;
            decode_rdata = irq_enable[addr_chan];
          end
          OFS_LOCK: begin
            decode_rdata = {
              21'd0, seq_state[addr_chan], 1'b0, los_wait[addr_chan], lock[addr_chan]
            };
          end
          OFS_AGC_GAIN: decode_rdata = {16'd0, agc_gain[addr_chan]};
          OFS_TIMING_RELOADS: decode_rdata = {16'd0, timing_reloads[addr_chan]};
          OFS_MER: decode_rdata = mer[addr_chan];
          OFS_MER_INFO: begin
            decode_rdata = {
              11'd0, mer_log2[addr_chan], 7'd0, mer_lms[addr_chan], mer_posts[addr_chan]
            };
          end
          default: decode_access = ACC_ERR;
        endcase
      end
    end
  end

  // APB HANDSHAKE
  logic        slow_ack;
  logic [31:0] slow_rdata;

  always_comb begin
    unique case (access_r)
      ACC_MAP: begin
        slow_ack   = i_map_ack;
        slow_rdata = 32'(i_map_rdata[MAP_BITS-1:0]);
      end
      ACC_COEF: begin
        slow_ack   = i_coef_ack;
        slow_rdata = 32'(i_coef_rdata);
      end
      default: begin
        slow_ack   = capture_ack;
        slow_rdata = capture_rdata;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_r        <= ACC_REG;
      write_sel_r     <= WR_NONE;
      chan_r          <= '0;
      rdata_r         <= '0;
      pready_r        <= 1'b0;
      req_r           <= 1'b0;
      table_we_r      <= 1'b0;
      table_index_r   <= '0;
      table_wdata_r   <= '0;
      capture_index_r <= '0;
    end else begin
      if (setup && !req_r) begin
        access_r <= decode_access;
        write_sel_r <= decode_write;
        chan_r <= table_chan;
        rdata_r <= decode_rdata;
        pready_r <= (decode_access == ACC_REG) || (decode_access == ACC_ERR);
        req_r           <= (decode_access == ACC_MAP) || (decode_access == ACC_COEF) ||
            (decode_access == ACC_CAPTURE);
        table_we_r <= i_pwrite;
        table_index_r <= table_index;
        table_wdata_r <= i_pwdata[15:0];
        capture_index_r <= i_paddr[CAPTURE_INDEX_W+1:2];
      end else if (stray_access) begin
        access_r <= ACC_ERR;
        rdata_r  <= '0;
        pready_r <= 1'b1;
      end else if (done) begin
        pready_r <= 1'b0;
      end

      if (req_r && slow_ack) begin
        req_r    <= 1'b0;
        pready_r <= 1'b1;
        if (!table_we_r) begin
          rdata_r <= slow_rdata;
        end
      end
    end
  end

  assign o_pready  = pready_r && i_rst_n;
  assign o_pslverr = o_pready && (access_r == ACC_ERR);
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_read_r  <= 1'b0;
      snap_index_r <= '0;
    end else if (setup && !req_r) begin
      snap_read_r  <= snap_read;
      snap_index_r <= counter_index;
    end else if (stray_access) begin
      snap_read_r <= 1'b0;
    end
  end

  assign o_prdata = snap_read_r ? read_snap[snap_index_r] : rdata_r;

  assign o_map_req = req_r && (access_r == ACC_MAP);
  assign o_map_we = table_we_r;
  assign o_map_addr = {CHAN_W'(chan_r), table_index_r};
  assign o_map_wdata = table_wdata_r[MAP_BITS-1:0];

  assign o_coef_req = req_r && (access_r == ACC_COEF);
  assign o_coef_we = table_we_r;
  assign o_coef_addr = {CHAN_W'(chan_r), table_index_r[4:0]};
  assign o_coef_wdata = table_wdata_r;

  // REGISTER WRITES
  reg_write_t write;

  assign write = '{
          valid: write_done,
          sel: write_sel_r,
          chan: CHAN_W'(chan_r),
          data: i_pwdata,
          strobe: i_pstrb
      };

  dh_ctrl_regs #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (write),
      .i_auto_restart(i_auto_restart),
      .i_auto_cause  (i_auto_cause),
      .o_enable      (o_enable),
      .o_restart     (o_restart),
      .o_mode        (o_mode),
      .o_live        (o_live),
      .o_loopctl     (o_loopctl),
      .o_override    (o_override),
      .o_tune        (o_tune),
      .o_sw_enable   (sw_enable),
      .o_mode_staged (mode_staged),
      .o_ratio_staged(ratio_staged),
      .o_mode_active (mode_active),
      .o_loopctl_word(loopctl_word),
      .o_config_error(config_error),
      .o_auto_restart(auto_take),
      .o_auto_los    (auto_los)
  );

  // CAPTURE CONTROL
  logic capture_write;
  logic capture_start;
  logic [CH_W-1:0] capture_chan_new;
  logic capture_wait_lock_new;

  assign capture_write = write_done && (write_sel_r == WR_CAPTURE_CTRL);
  assign capture_start = capture_write && i_pstrb[1] && i_pwdata[CAPTURE_START];
  assign capture_chan_new = i_pstrb[0] ? i_pwdata[CH_W-1:0] : capture_chan_r;
  assign capture_wait_lock_new = i_pstrb[0] ? i_pwdata[CAPTURE_WAIT_LOCK] : capture_wait_lock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_chan_r      <= '0;
      capture_wait_lock_r <= 1'b0;
    end else if (capture_write) begin
      capture_chan_r      <= capture_chan_new;
      capture_wait_lock_r <= capture_wait_lock_new;
    end
  end

  // STATUS, INTERRUPT AND LOCK STATE
  logic [NUM_COUNTERS-1:0] event_valid;
  chan_t [NUM_COUNTERS-1:0] event_chan;
  logic [NUM_CHANNELS-1:0] saturated;
  logic capture_end;
  logic [CH_W-1:0] capture_end_chan;
  logic [NUM_CHANNELS-1:0] eq_dd;
  eq_mode_e [NUM_CHANNELS-1:0] eq_mode;

  dh_ctrl_status #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_status (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (write),
      .i_event_valid (event_valid),
      .i_event_chan  (event_chan),
      .i_saturated   (saturated),
      .i_config_error(config_error),
      .i_auto_restart(auto_take),
      .i_auto_los    (auto_los),
      .i_capture_end (capture_end),
      .i_capture_chan(capture_end_chan),
      .i_clamp_valid (i_clamp_valid),
      .i_clamp_chan  (i_clamp_chan),
      .i_reload_valid(i_reload_valid),
      .i_reload_chan (i_reload_chan),
      .i_gain_valid  (i_gain_valid),
      .i_gain_chan   (i_gain_chan),
      .i_gain        (i_gain),
      .i_lock        (i_lock),
      .i_seq_state   (i_seq_state),
      .i_los_wait    (i_los_wait),
      .o_status      (status),
      .o_irq_enable  (irq_enable),
      .o_lock        (lock),
      .o_seq_state   (seq_state),
      .o_los_wait    (los_wait),
      .o_agc_gain    (agc_gain),
      .o_reloads     (timing_reloads),
      .o_pending     (irq_pending),
      .o_irq         (o_irq)
  );

  // COUNTERS
  logic snapshot_fire;

  assign snapshot_fire = write_done && (write_sel_r == WR_SNAPSHOT) && i_pstrb[0];

  dh_ctrl_count #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_count (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_in_drop_valid  (i_in_drop_valid),
      .i_in_drop_chan   (i_in_drop_chan),
      .i_fifo_err_valid (i_fifo_err_valid),
      .i_fifo_err_chan  (i_fifo_err_chan),
      .i_rs_valid       (i_rs_valid),
      .i_rs_chan        (i_rs_chan),
      .i_rs_fail        (i_rs_fail),
      .i_rs_bytes       (i_rs_bytes),
      .i_rs_bits        (i_rs_bits),
      .i_ring_drop_valid(i_ring_drop_valid),
      .i_ring_drop_chan (i_ring_drop_chan),
      .i_sent_valid     (i_sent_valid),
      .i_sent_chan      (i_sent_chan),
      .i_lost_valid     (i_lost_valid),
      .i_lost_chan      (i_lost_chan),
      .i_lost_count     (i_lost_count),
      .i_snapshot       (snapshot_fire),
      .i_snapshot_clear (i_pstrb[1] && i_pwdata[8]),
      .i_snapshot_chan  (CH_W'(i_pwdata[2:0])),
      .o_event_valid    (event_valid),
      .o_event_chan     (event_chan),
      .i_read           (snap_read),
      .i_read_chan      (addr_chan),
      .o_read_snap      (read_snap),
      .o_saturated      (saturated)
  );

  // MEASUREMENTS
  // The MER window follows the mode that the equalizer runs, which under
  // OVERRIDE is LOOPCTL.EQ_MODE whatever the lock bit shows.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      eq_dd[c]   = lock[c].eq_dd;
      eq_mode[c] = i_loopctl[c].eq_mode;
    end
  end

  dh_meas_mer #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_mer (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_dec_valid(i_dec_valid),
      .i_dec      (i_dec),
      .i_epoch    (i_epoch),
      .i_log2     (mer_window),
      .i_eq_mode  (eq_mode),
      .o_mer      (mer),
      .o_posts    (mer_posts),
      .o_lms      (mer_lms),
      .o_log2     (mer_log2)
  );

  dh_meas_capture #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_capture (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (capture_start),
      .i_start_chan     (capture_chan_new),
      .i_start_wait_lock(capture_wait_lock_new),
      .i_dec_valid      (i_dec_valid),
      .i_dec            (i_dec),
      .i_epoch          (i_epoch),
      .i_eq_dd          (eq_dd),
      .i_read_req       (req_r && (access_r == ACC_CAPTURE)),
      .i_read_index     (capture_index_r),
      .o_read_ack       (capture_ack),
      .o_read_data      (capture_rdata),
      .o_busy           (capture_busy),
      .o_done           (capture_done),
      .o_cut            (capture_cut),
      .o_entries        (capture_entries),
      .o_end            (capture_end),
      .o_end_chan       (capture_end_chan)
  );

  // MER WINDOW
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      mer_window[c] = o_tune[c].mer_log2;
    end
  end

  // ASSERTIONS
  // PPROT and the byte offset carry no meaning here.
  logic unused_inputs;
  assign unused_inputs = ^{i_pprot, i_paddr[1:0]};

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

  // Every access phase out of reset ends within the longest table wait
  a_access_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access_phase && i_rst_n |-> ##[0:ACCESS_WAIT_MAX] o_pready);

  a_stray_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stray_access && i_rst_n |=> o_pready && o_pslverr && o_prdata == '0);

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
      i_rst_n && o_map_req && !i_map_ack |=> o_map_req && $stable(
      o_map_addr
  ) && $stable(
      o_map_we
  ) && $stable(
      o_map_wdata
  ));

  a_coef_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_coef_req && !i_coef_ack |=> o_coef_req && $stable(
      o_coef_addr
  ) && $stable(
      o_coef_we
  ) && $stable(
      o_coef_wdata
  ));

  a_table_write_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_map_req || o_coef_req) && table_we_r |-> !o_enable[chan_r]);

  a_capture_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r && (access_r == ACC_CAPTURE) |-> !capture_busy);

`endif

endmodule
