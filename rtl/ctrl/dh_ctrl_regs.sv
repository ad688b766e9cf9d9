// Channel start control and the per-channel settings of the register file.
module dh_ctrl_regs
  import dh_pkg::*;
  import dh_ctrl_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input reg_write_t i_write,

    // AUTOMATIC RESTART
    input logic           [NUM_CHANNELS-1:0] i_auto_restart,
    input restart_cause_e [NUM_CHANNELS-1:0] i_auto_cause,

    // CHANNEL CONTROL
    output logic     [NUM_CHANNELS-1:0] o_enable,
    output logic     [NUM_CHANNELS-1:0] o_restart,
    output mode_t    [NUM_CHANNELS-1:0] o_mode,
    output live_t    [NUM_CHANNELS-1:0] o_live,
    output loopctl_t [NUM_CHANNELS-1:0] o_loopctl,
    output logic     [NUM_CHANNELS-1:0] o_override,
    output tune_t    [NUM_CHANNELS-1:0] o_tune,

    // READBACK AND EVENTS
    output logic      [NUM_CHANNELS-1:0]                o_sw_enable,
    output mode_reg_t [NUM_CHANNELS-1:0]                o_mode_staged,
    output logic      [NUM_CHANNELS-1:0][  RATIO_W-1:0] o_ratio_staged,
    output mode_reg_t [NUM_CHANNELS-1:0]                o_mode_active,
    output logic      [NUM_CHANNELS-1:0][LOOPCTL_W-1:0] o_loopctl_word,
    output logic      [NUM_CHANNELS-1:0]                o_config_error,
    output logic      [NUM_CHANNELS-1:0]                o_auto_restart,
    output logic      [NUM_CHANNELS-1:0]                o_auto_los
);

  // Each stage owner sets the reset values of its own tuning fields.
  localparam tune_t TUNE_RESET = '{
      timing_acq: dh_interp_pkg::TIMING_GAIN_ACQ_RESET,
      timing_trk: dh_interp_pkg::TIMING_GAIN_TRK_RESET,
      carrier_acq: dh_derot_pkg::CARRIER_GAIN_ACQ_RESET,
      carrier_trk: dh_eq_pkg::CARRIER_GAIN_TRK_RESET,
      cma_step: dh_eq_pkg::CMA_STEP_RESET,
      lms_step: dh_eq_pkg::LMS_STEP_RESET,
      eq_enter: dh_eq_pkg::EQ_ENTER_RESET,
      eq_exit: dh_eq_pkg::EQ_EXIT_RESET,
      los_power: dh_agc_pkg::LOS_POWER_RESET,
      frame_timeout: dh_seq_pkg::FRAME_TIMEOUT_RESET,
      mer_log2: MER_WINDOW_RESET,
      phase_wide: dh_eq_pkg::PHASE_GAIN_WIDE_RESET,
      phase_narrow: dh_eq_pkg::PHASE_GAIN_NARROW_RESET,
      offload_shift: dh_eq_pkg::OFFLOAD_SHIFT_RESET,
      los_margin: dh_seq_pkg::LOS_MARGIN_RESET,
      timing_limit: dh_interp_pkg::TIMING_LIMIT_RESET
  };

  // REGISTERS
  logic      [NUM_CHANNELS-1:0]                enable_r;
  logic      [NUM_CHANNELS-1:0]                running_r;
  logic      [NUM_CHANNELS-1:0]                restart_r;
  mode_reg_t [NUM_CHANNELS-1:0]                mode_staged_r;
  logic      [NUM_CHANNELS-1:0][  RATIO_W-1:0] ratio_staged_r;
  mode_reg_t [NUM_CHANNELS-1:0]                mode_active_r;
  logic      [NUM_CHANNELS-1:0][  RATIO_W-1:0] ratio_active_r;
  logic      [NUM_CHANNELS-1:0][  CFREQ_W-1:0] carrier_freq_r;
  logic      [NUM_CHANNELS-1:0][         15:0] agc_setpoint_r;
  logic      [NUM_CHANNELS-1:0][          3:0] agc_shift_r;
  logic      [NUM_CHANNELS-1:0][          3:0] fsync_hits_r;
  logic      [NUM_CHANNELS-1:0][          3:0] fsync_misses_r;
  logic      [NUM_CHANNELS-1:0]                credit_enable_r;
  logic      [NUM_CHANNELS-1:0][LOOPCTL_W-1:0] loopctl_r;
  logic      [NUM_CHANNELS-1:0]                override_r;
  tune_t     [NUM_CHANNELS-1:0]                tune_r;

  // REGISTER WRITES
  logic      [        CH_W-1:0]                chan;
  logic      [NUM_CHANNELS-1:0]                write_chan;
  logic                                        ctrl_enable_new;
  logic                                        ctrl_restart;
  logic                                        ctrl_start;
  logic                                        mode_valid;
  logic      [NUM_CHANNELS-1:0]                config_error;
  logic      [NUM_CHANNELS-1:0]                sw_start;
  logic      [NUM_CHANNELS-1:0]                sw_stop;
  logic      [NUM_CHANNELS-1:0]                auto_take;
  logic      [NUM_CHANNELS-1:0]                auto_los;

  assign chan = i_write.chan[CH_W-1:0];
  assign ctrl_enable_new = i_write.strobe[0] ? i_write.data[0] : enable_r[chan];
  assign ctrl_restart = i_write.strobe[0] && i_write.data[1];
  assign ctrl_start = ctrl_enable_new && (!enable_r[chan] || ctrl_restart);
  assign mode_valid = (mode_staged_r[chan].order <= ORDER_MAX) &&
      (mode_staged_r[chan].decim <= DECIM_MAX) && (ratio_staged_r[chan] >= RATIO_MIN) &&
      (ratio_staged_r[chan] <= RATIO_MAX);

  // An automatic restart yields to a CTRL write that starts or stops the channel.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic ctrl_write;
      ctrl_write = i_write.valid && (chan == CH_W'(c)) && (i_write.sel == WR_CTRL);
      write_chan[c] = i_write.valid && (chan == CH_W'(c));
      sw_start[c] = ctrl_write && ctrl_start && mode_valid;
      sw_stop[c] = ctrl_write && (!ctrl_enable_new || (ctrl_start && !mode_valid));
      config_error[c] = ctrl_write && ctrl_start && !mode_valid;
      auto_take[c] = i_auto_restart[c] && running_r[c] && !sw_start[c] && !sw_stop[c];
      auto_los[c] = auto_take[c] && (i_auto_cause[c] == CAUSE_LOS);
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
      agc_shift_r     <= {NUM_CHANNELS{dh_agc_pkg::AGC_SHIFT_RESET}};
      fsync_hits_r    <= {NUM_CHANNELS{4'd3}};
      fsync_misses_r  <= {NUM_CHANNELS{4'd3}};
      credit_enable_r <= '0;
      loopctl_r       <= '0;
      override_r      <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        tune_r[c] <= TUNE_RESET;
      end
    end else begin
      restart_r <= sw_start | auto_take;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (write_chan[c]) begin
          unique case (i_write.sel)
            WR_CTRL: begin
              enable_r[c] <= ctrl_enable_new;
              if (!ctrl_enable_new) begin
                running_r[c] <= 1'b0;
              end else if (ctrl_start) begin
                running_r[c] <= mode_valid;
                if (mode_valid) begin
                  mode_active_r[c]  <= mode_staged_r[c];
                  ratio_active_r[c] <= ratio_staged_r[c];
                end
              end
            end
            WR_MODE: begin
              mode_staged_r[c] <= mode_fields(
                  11'(merge_lanes(mode_word(mode_staged_r[c]), i_write.data, i_write.strobe)));
            end
            WR_RATIO: begin
              ratio_staged_r[c] <=
                  RATIO_W'(merge_lanes(32'(ratio_staged_r[c]), i_write.data, i_write.strobe));
            end
            WR_CARRIER_FREQ: begin
              carrier_freq_r[c] <=
                  CFREQ_W'(merge_lanes(32'(carrier_freq_r[c]), i_write.data, i_write.strobe));
            end
            WR_AGC: begin
              if (i_write.strobe[0]) agc_setpoint_r[c][7:0] <= i_write.data[7:0];
              if (i_write.strobe[1]) agc_setpoint_r[c][15:8] <= i_write.data[15:8];
              if (i_write.strobe[2]) agc_shift_r[c] <= i_write.data[19:16];
            end
            WR_FSYNC: begin
              if (i_write.strobe[0]) begin
                fsync_hits_r[c]   <= i_write.data[3:0];
                fsync_misses_r[c] <= i_write.data[7:4];
              end
            end
            WR_CREDIT: begin
              if (i_write.strobe[0]) credit_enable_r[c] <= i_write.data[0];
            end
            WR_LOOPCTL: begin
              if (i_write.strobe[0]) begin
                loopctl_r[c]  <= i_write.data[LOOPCTL_W-1:0];
                override_r[c] <= i_write.data[LOOPCTL_OVERRIDE];
              end
            end
            WR_TIMING_GAIN_ACQ: begin
              tune_r[c].timing_acq <= gain_fields(
                  merge_lanes(gain_word(tune_r[c].timing_acq), i_write.data, i_write.strobe));
            end
            WR_TIMING_GAIN_TRK: begin
              tune_r[c].timing_trk <= gain_fields(
                  merge_lanes(gain_word(tune_r[c].timing_trk), i_write.data, i_write.strobe));
            end
            WR_CARRIER_GAIN_ACQ: begin
              tune_r[c].carrier_acq <= gain_fields(
                  merge_lanes(gain_word(tune_r[c].carrier_acq), i_write.data, i_write.strobe));
            end
            WR_CARRIER_GAIN_TRK: begin
              tune_r[c].carrier_trk <= gain_fields(
                  merge_lanes(gain_word(tune_r[c].carrier_trk), i_write.data, i_write.strobe));
            end
            WR_EQ_STEP: begin
              if (i_write.strobe[0]) tune_r[c].cma_step <= i_write.data[4:0];
              if (i_write.strobe[1]) tune_r[c].lms_step <= i_write.data[12:8];
            end
            WR_EQ_THRESH: begin
              {tune_r[c].eq_exit, tune_r[c].eq_enter} <= merge_lanes(
                  {tune_r[c].eq_exit, tune_r[c].eq_enter}, i_write.data, i_write.strobe);
            end
            WR_LOS_THRESH: begin
              {tune_r[c].frame_timeout, tune_r[c].los_power} <= merge_lanes(
                  {tune_r[c].frame_timeout, tune_r[c].los_power}, i_write.data, i_write.strobe);
            end
            WR_MER_WINDOW: begin
              if (i_write.strobe[0]) tune_r[c].mer_log2 <= i_write.data[MER_WINDOW_W-1:0];
            end
            WR_PHASE_GAIN_WIDE: begin
              tune_r[c].phase_wide <= gain_fields(
                  merge_lanes(gain_word(tune_r[c].phase_wide), i_write.data, i_write.strobe));
            end
            WR_PHASE_GAIN_NARROW: begin
              tune_r[c].phase_narrow <= gain_fields(
                  merge_lanes(gain_word(tune_r[c].phase_narrow), i_write.data, i_write.strobe));
            end
            WR_PHASE_OFFLOAD: begin
              if (i_write.strobe[0]) begin
                tune_r[c].offload_shift <= i_write.data[OFFLOAD_SHIFT_W-1:0];
              end
            end
            WR_LOS_MARGIN: begin
              tune_r[c].los_margin <=
                  16'(merge_lanes(32'(tune_r[c].los_margin), i_write.data, i_write.strobe));
            end
            WR_TIMING_LIMIT: begin
              if (i_write.strobe[0]) begin
                tune_r[c].timing_limit <= i_write.data[7:0];
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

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

  assign o_enable       = running_r;
  assign o_restart      = restart_r;
  assign o_override     = override_r;
  assign o_tune         = tune_r;
  assign o_sw_enable    = enable_r;
  assign o_mode_staged  = mode_staged_r;
  assign o_ratio_staged = ratio_staged_r;
  assign o_mode_active  = mode_active_r;
  assign o_loopctl_word = loopctl_r;
  assign o_config_error = config_error;
  assign o_auto_restart = auto_take;
  assign o_auto_los     = auto_los;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_restart_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_restart |-> (o_restart & ~o_enable) == '0);

  a_auto_restart_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (auto_take & sw_start) == '0);

  a_write_chan_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write.valid && i_write.sel >= WR_CTRL |-> 4'(i_write.chan) < 4'(NUM_CHANNELS));
`endif

endmodule
