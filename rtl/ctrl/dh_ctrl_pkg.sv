// Register offsets, fields and limits of the APB register file.
package dh_ctrl_pkg;

  localparam logic [31:0] ID_VALUE = 32'h4448_0001;

  // ADDRESS MAP
  localparam int OFS_W = 10;  // byte offset within a block
  localparam logic [5:0] CHAN_BLOCK_FIRST = 6'd4;  // channel 0 at 0x1000

  localparam logic [OFS_W-1:0] OFS_ID = 10'h000;
  localparam logic [OFS_W-1:0] OFS_CONFIG = 10'h004;
  localparam logic [OFS_W-1:0] OFS_SNAPSHOT = 10'h008;
  localparam logic [OFS_W-1:0] OFS_IRQ_SUMMARY = 10'h00C;
  localparam logic [OFS_W-1:0] OFS_CAPTURE_CTRL = 10'h010;
  localparam logic [OFS_W-1:0] OFS_CAPTURE_STATUS = 10'h014;

  localparam logic [OFS_W-1:0] OFS_CTRL = 10'h000;
  localparam logic [OFS_W-1:0] OFS_MODE = 10'h004;
  localparam logic [OFS_W-1:0] OFS_RATIO = 10'h008;
  localparam logic [OFS_W-1:0] OFS_ACTIVE_MODE = 10'h00C;
  localparam logic [OFS_W-1:0] OFS_ACTIVE_RATIO = 10'h010;
  localparam logic [OFS_W-1:0] OFS_CARRIER_FREQ = 10'h014;
  localparam logic [OFS_W-1:0] OFS_AGC = 10'h018;
  localparam logic [OFS_W-1:0] OFS_FSYNC = 10'h01C;
  localparam logic [OFS_W-1:0] OFS_CREDIT = 10'h020;
  localparam logic [OFS_W-1:0] OFS_LOOPCTL = 10'h024;
  localparam logic [OFS_W-1:0] OFS_TIMING_GAIN_ACQ = 10'h028;
  localparam logic [OFS_W-1:0] OFS_TIMING_GAIN_TRK = 10'h02C;
  localparam logic [OFS_W-1:0] OFS_CARRIER_GAIN_ACQ = 10'h030;
  localparam logic [OFS_W-1:0] OFS_CARRIER_GAIN_TRK = 10'h034;
  localparam logic [OFS_W-1:0] OFS_EQ_STEP = 10'h038;
  localparam logic [OFS_W-1:0] OFS_EQ_THRESH = 10'h03C;
  localparam logic [OFS_W-1:0] OFS_LOS_THRESH = 10'h040;
  localparam logic [OFS_W-1:0] OFS_MER_WINDOW = 10'h044;
  localparam logic [OFS_W-1:0] OFS_PHASE_GAIN_WIDE = 10'h048;
  localparam logic [OFS_W-1:0] OFS_PHASE_GAIN_NARROW = 10'h04C;
  localparam logic [OFS_W-1:0] OFS_PHASE_OFFLOAD = 10'h050;
  localparam logic [OFS_W-1:0] OFS_LOS_MARGIN = 10'h054;
  localparam logic [OFS_W-1:0] OFS_TIMING_LIMIT = 10'h058;
  localparam logic [OFS_W-1:0] OFS_STATUS = 10'h080;
  localparam logic [OFS_W-1:0] OFS_IRQ_ENABLE = 10'h084;
  localparam logic [OFS_W-1:0] OFS_LOCK = 10'h088;
  localparam logic [OFS_W-1:0] OFS_AGC_GAIN = 10'h08C;
  localparam logic [OFS_W-1:0] OFS_MER = 10'h090;
  localparam logic [OFS_W-1:0] OFS_MER_INFO = 10'h094;
  localparam logic [OFS_W-1:0] OFS_TIMING_RELOADS = 10'h098;
  localparam logic [OFS_W-1:0] OFS_CNT_FIRST = 10'h0A0;
  localparam logic [1:0] OFS_MAP_PAGE = 2'b01;  // 0x100 .. 0x1FC
  localparam logic [1:0] OFS_SRRC_PAGE = 2'b10;  // 0x200 .. 0x250
  localparam logic [2:0] MAP_WINDOW = 3'b010;  // 0x4000 + 0x400 * c, 256 entries per channel

  localparam int MAP_BITS = 8;
  localparam int SRRC_WORDS = 21;

  localparam int LOOPCTL_W = 6;  // fields below OVERRIDE
  localparam int LOOPCTL_OVERRIDE = 7;
  localparam int MER_WINDOW_W = 5;
  localparam int OFFLOAD_SHIFT_W = 5;
  localparam logic [MER_WINDOW_W-1:0] MER_WINDOW_RESET = 5'd10;

  // CAPTURE
  localparam int CAPTURE_ENTRIES = 4096;
  localparam int CAPTURE_INDEX_W = $clog2(CAPTURE_ENTRIES);
  localparam int CAPTURE_COUNT_W = CAPTURE_INDEX_W + 1;
  localparam int CAPTURE_WAIT_LOCK = 5;
  localparam int CAPTURE_START = 8;

  // STATUS BITS
  localparam int STATUS_W = 32;
  localparam int ST_IN_DROP = 0;
  localparam int ST_FIFO_ERR = 1;
  localparam int ST_NCO_CLAMP = 2;
  localparam int ST_CONFIG_ERR = 3;
  localparam int ST_RING_DROP = 4;
  localparam int ST_RS_FAIL = 5;
  localparam int ST_FRAME_LOCK_FALL = 6;
  localparam int ST_TS_LOCK_FALL = 7;
  localparam int ST_LOCK_RISE = 8;  // LOCK bit k rises: status bit 8 + k
  localparam int ST_LOCK_FALL = 16;  // LOCK bit k falls, k < 4: status bit 16 + k
  localparam int ST_AUTO_RESTART = 20;
  localparam int ST_LOS = 21;
  localparam int ST_TIMING_RELOAD = 22;
  localparam int ST_CAPTURE_DONE = 24;
  localparam int ST_CNT_SAT = 25;
  localparam int ST_DEINT_LOST = 26;
  localparam logic [STATUS_W-1:0] STATUS_MASK = 32'h077F_3FFF;

  localparam int LOCK_W = 6;
  localparam int LOCK_FRAME = 4;
  localparam int LOCK_TS = 5;

  // COUNTERS
  localparam int NUM_COUNTERS = 8;
  localparam int CNT_W = 32;
  localparam int CNT_INC_W = 7;  // up to 64 corrected bits per packet
  localparam int CNT_IN_DROPS = 0;
  localparam int CNT_FIFO_ERRORS = 1;
  localparam int CNT_PKTS_SENT = 2;
  localparam int CNT_CORR_BYTES = 3;
  localparam int CNT_CORR_BITS = 4;
  localparam int CNT_UNCORR_PKTS = 5;
  localparam int CNT_RING_DROPS = 6;
  localparam int CNT_DEINT_LOST = 7;

  // MODE LIMITS
  localparam logic [2:0] ORDER_MAX = 3'd4;  // 1024-QAM (5) is refused until the equalizer decides it
  localparam logic [1:0] DECIM_MAX = 2'd2;
  localparam logic [23:0] RATIO_MIN = 24'd7294442;  // just above 2 / 4.6 in Q0.24
  localparam logic [23:0] RATIO_MAX = 24'd16368015;  // just below 2 / 2.05 in Q0.24

  // STAGED MODE, AS HELD IN THE REGISTER
  typedef struct packed {
    logic       dfe;             // [10]
    logic       invert;          // [9]
    logic       rolloff_loaded;  // [8]
    logic [1:0] decim;           // [5:4]
    logic [2:0] order;           // [2:0]
  } mode_reg_t;

  function automatic logic [31:0] mode_word(mode_reg_t mode);
    return {21'd0, mode.dfe, mode.invert, mode.rolloff_loaded, 2'd0, mode.decim, 1'b0, mode.order};
  endfunction

  // The reserved bits of the MODE word are dropped on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mode_reg_t mode_fields(logic [10:0] word);
    mode_reg_t mode;
    mode.dfe            = word[10];
    mode.invert         = word[9];
    mode.rolloff_loaded = word[8];
    mode.decim          = word[5:4];
    mode.order          = word[2:0];
    return mode;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Byte lanes with a low strobe keep their old bits.
  function automatic logic [31:0] merge_lanes(logic [31:0] old_word, logic [31:0] new_word,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? new_word[lane*8+:8] : old_word[lane*8+:8];
    end
    return merged;
  endfunction

  function automatic logic [31:0] lane_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // APB ACCESS KINDS
  typedef enum logic [2:0] {
    ACC_REG     = 3'd0,
    ACC_MAP     = 3'd1,
    ACC_COEF    = 3'd2,
    ACC_CAPTURE = 3'd3,
    ACC_ERR     = 3'd4
  } access_e;

  // Writable registers.
  typedef enum logic [4:0] {
    WR_NONE,
    WR_SNAPSHOT,
    WR_CAPTURE_CTRL,
    WR_CTRL,
    WR_MODE,
    WR_RATIO,
    WR_CARRIER_FREQ,
    WR_AGC,
    WR_FSYNC,
    WR_CREDIT,
    WR_LOOPCTL,
    WR_TIMING_GAIN_ACQ,
    WR_TIMING_GAIN_TRK,
    WR_CARRIER_GAIN_ACQ,
    WR_CARRIER_GAIN_TRK,
    WR_EQ_STEP,
    WR_EQ_THRESH,
    WR_LOS_THRESH,
    WR_MER_WINDOW,
    WR_PHASE_GAIN_WIDE,
    WR_PHASE_GAIN_NARROW,
    WR_PHASE_OFFLOAD,
    WR_LOS_MARGIN,
    WR_TIMING_LIMIT,
    WR_STATUS,
    WR_IRQ_ENABLE
  } write_e;

  // A completed register write, as the submodules see it.
  typedef struct packed {
    logic          valid;
    write_e        sel;
    dh_pkg::chan_t chan;
    logic [31:0]   data;
    logic [3:0]    strobe;
  } reg_write_t;

  // GAIN REGISTER LAYOUT
  function automatic logic [31:0] gain_word(dh_pkg::gain_t gain);
    return {
      3'd0, gain.ki_shift, 4'd0, gain.ki_mantissa, 3'd0, gain.kp_shift, 4'd0, gain.kp_mantissa
    };
  endfunction

  function automatic logic [31:0] eq_step_word(logic [4:0] cma_step, logic [4:0] lms_step);
    return {19'd0, lms_step, 3'd0, cma_step};
  endfunction

  // The spacer bits of the word are dropped on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dh_pkg::gain_t gain_fields(logic [31:0] word);
    dh_pkg::gain_t gain;
    gain.kp_mantissa = word[3:0];
    gain.kp_shift    = word[12:8];
    gain.ki_mantissa = word[19:16];
    gain.ki_shift    = word[28:24];
    return gain;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
