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
  localparam logic [OFS_W-1:0] OFS_LATER_FIRST = 10'h028;  // gains, thresholds, MER window
  localparam logic [OFS_W-1:0] OFS_LATER_LAST = 10'h044;
  localparam logic [OFS_W-1:0] OFS_STATUS = 10'h080;
  localparam logic [OFS_W-1:0] OFS_IRQ_ENABLE = 10'h084;
  localparam logic [OFS_W-1:0] OFS_LOCK = 10'h088;
  localparam logic [OFS_W-1:0] OFS_AGC_GAIN = 10'h08C;
  localparam logic [OFS_W-1:0] OFS_MER = 10'h090;
  localparam logic [OFS_W-1:0] OFS_CNT_FIRST = 10'h0A0;
  localparam logic [1:0] OFS_MAP_PAGE = 2'b01;  // 0x100 .. 0x1FC
  localparam logic [1:0] OFS_SRRC_PAGE = 2'b10;  // 0x200 .. 0x250

  localparam int MAP_BITS = 6;
  localparam int SRRC_WORDS = 21;

  // STATUS BITS
  localparam int STATUS_W = 8;
  localparam int ST_IN_DROP = 0;
  localparam int ST_FIFO_ERR = 1;
  localparam int ST_NCO_CLAMP = 2;
  localparam int ST_CONFIG_ERR = 3;
  localparam int ST_RING_DROP = 4;
  localparam int ST_RS_FAIL = 5;
  localparam int ST_FRAME_LOCK_FALL = 6;
  localparam int ST_TS_LOCK_FALL = 7;

  localparam int LOCK_FRAME = 4;

  // COUNTERS
  localparam int NUM_COUNTERS = 7;
  localparam int CNT_W = 32;
  localparam int CNT_INC_W = 7;  // up to 64 corrected bits per packet
  localparam int CNT_IN_DROPS = 0;
  localparam int CNT_FIFO_ERRORS = 1;
  localparam int CNT_PKTS_SENT = 2;
  localparam int CNT_CORR_BYTES = 3;
  localparam int CNT_CORR_BITS = 4;
  localparam int CNT_UNCORR_PKTS = 5;
  localparam int CNT_RING_DROPS = 6;

  // MODE LIMITS
  localparam logic [2:0] ORDER_MAX = 3'd4;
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
  typedef enum logic [1:0] {
    ACC_REG  = 2'd0,
    ACC_MAP  = 2'd1,
    ACC_COEF = 2'd2,
    ACC_ERR  = 2'd3
  } access_e;

  // Writable registers.
  typedef enum logic [3:0] {
    WR_NONE,
    WR_SNAPSHOT,
    WR_CTRL,
    WR_MODE,
    WR_RATIO,
    WR_CARRIER_FREQ,
    WR_AGC,
    WR_FSYNC,
    WR_CREDIT,
    WR_LOOPCTL,
    WR_STATUS,
    WR_IRQ_ENABLE
  } write_e;

endpackage
