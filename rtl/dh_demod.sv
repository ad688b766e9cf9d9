// Eight-channel DVB-C demodulator on one time-multiplexed datapath.
module dh_demod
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

  // CONTROL
  logic           [NUM_CHANNELS-1:0]                  chan_enable;
  logic           [NUM_CHANNELS-1:0]                  chan_restart;
  mode_t          [NUM_CHANNELS-1:0]                  chan_mode;
  live_t          [NUM_CHANNELS-1:0]                  chan_live;
  loopctl_t       [NUM_CHANNELS-1:0]                  chan_loopctl;
  loopctl_t       [NUM_CHANNELS-1:0]                  chan_loopctl_sw;
  logic           [NUM_CHANNELS-1:0]                  chan_override;
  tune_t          [NUM_CHANNELS-1:0]                  chan_tune;
  lock_t          [NUM_CHANNELS-1:0]                  chan_lock;
  logic           [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] seq_state;
  logic           [NUM_CHANNELS-1:0]                  auto_restart;
  restart_cause_e [NUM_CHANNELS-1:0]                  auto_cause;
  logic           [NUM_CHANNELS-1:0]                  los_wait;
  epoch_t         [NUM_CHANNELS-1:0]                  chan_epoch;
  logic           [NUM_CHANNELS-1:0]                  frame_lock;

  logic                                               map_req;
  logic                                               map_we;
  map_addr_t                                          map_addr;
  logic           [             7:0]                  map_wdata;
  logic                                               map_ack;
  logic           [             7:0]                  map_rdata;

  logic                                               coef_req;
  logic                                               coef_we;
  logic           [      CHAN_W+4:0]                  coef_addr;
  logic           [            15:0]                  coef_wdata;
  logic                                               coef_ack;
  logic           [            15:0]                  coef_rdata;

  // EVENTS
  logic                                               in_drop_valid;
  chan_t                                              in_drop_chan;
  logic                                               fifo_err_valid;
  chan_t                                              fifo_err_chan;
  logic                                               clamp_valid;
  chan_t                                              clamp_chan;
  logic                                               gain_valid;
  chan_t                                              gain_chan;
  logic           [            15:0]                  gain_value;
  logic                                               ring_drop_valid;
  chan_t                                              ring_drop_chan;
  logic                                               pkt_sent_valid;
  chan_t                                              pkt_sent_chan;

  logic                                               lost_valid;
  chan_t                                              lost_chan;
  logic           [             3:0]                  lost_count;

  // LOCK DETECTOR POSTS
  logic                                               agc_lock_valid;
  lock_post_t                                         agc_lock;
  logic                                               agc_lock_current;
  logic                                               tim_lock_valid;
  lock_post_t                                         tim_lock;
  logic                                               tim_lock_current;
  logic                                               car_lock_valid;
  lock_post_t                                         car_lock;
  logic                                               car_lock_current;
  logic                                               eq_lock_valid;
  lock_post_t                                         eq_lock;
  lock_post_t                                         eq_lock_carrier;
  logic                                               eq_lock_current;

  // DATAPATH TOKENS
  logic                                               sched_tok_valid;
  tok_t                                               sched_tok;
  logic                                               decim_tok_valid;
  tok_t                                               decim_tok;
  logic                                               agc_tok_valid;
  tok_t                                               agc_tok;
  logic                                               interp_tok_valid;
  tok_t                                               interp_tok;
  logic                                               derot_tok_valid;
  tok_t                                               derot_tok;
  logic                                               mf_tok_valid;
  tok_t                                               mf_tok;

  // Stage inputs with the samples of restarted channels dropped
  tok_t                                               sched_tok_current;
  tok_t                                               decim_tok_current;
  tok_t                                               agc_tok_current;
  tok_t                                               interp_tok_current;
  tok_t                                               derot_tok_current;
  tok_t                                               mf_tok_current;

  // MAILBOX WRITES
  logic                                               tim_valid;
  logic                                               tim_valid_current;
  logic                                               tim_reload;
  logic                                               tim_reload_valid;
  chan_t                                              tim_chan;
  epoch_t                                             tim_epoch;
  logic signed    [            23:0]                  tim_prop;
  logic signed    [            23:0]                  tim_integ;
  logic                                               foff_valid;
  logic                                               foff_valid_current;
  chan_t                                              foff_chan;
  epoch_t                                             foff_epoch;
  logic signed    [            23:0]                  foff_value;

  // BACK END
  logic                                               dec_valid;
  dec_t                                               dec;
  logic                                               sym_valid;
  sym_t                                               sym;
  logic                                               fsync_byte_valid;
  byte_t                                              fsync_byte;
  logic                                               deint_byte_valid;
  byte_t                                              deint_byte;

  logic                                               rs_in_valid;
  logic                                               rs_in_ready;
  logic           [             7:0]                  rs_in_data;
  logic                                               rs_in_sop;
  pkt_desc_t                                          rs_in_desc;
  logic                                               rs_fix_valid;
  logic                                               rs_fix_ready;
  pkt_desc_t                                          rs_fix_desc;
  logic           [             7:0]                  rs_fix_pos;
  logic           [             7:0]                  rs_fix_mask;
  logic                                               rs_done_valid;
  pkt_desc_t                                          rs_done_desc;
  logic                                               rs_done_fail;
  logic           [             3:0]                  rs_done_bytes;
  logic           [             6:0]                  rs_done_bits;

  logic           [NUM_CHANNELS-1:0]                  pkt_ready;
  logic                                               pkt_start;
  chan_t                                              pkt_start_chan;
  logic                                               rd_valid;
  logic                                               rd_ready;
  logic           [             7:0]                  rd_data;
  logic                                               rd_last;
  chan_t                                              rd_chan;
  logic                                               rd_fail;
  logic           [             2:0]                  rd_group;

  // SCHEDULER
  dh_sched #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sched (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_tvalid      (i_s_tvalid),
      .o_s_tready      (o_s_tready),
      .i_s_tdata       (i_s_tdata),
      .i_s_tdest       (i_s_tdest),
      .i_enable        (chan_enable),
      .i_restart       (chan_restart),
      .o_tok_valid     (sched_tok_valid),
      .o_tok           (sched_tok),
      .o_epoch         (chan_epoch),
      .o_drop_valid    (in_drop_valid),
      .o_drop_chan     (in_drop_chan),
      .o_fifo_err_valid(fifo_err_valid),
      .o_fifo_err_chan (fifo_err_chan)
  );


  // STALE SAMPLES
  // Samples that left the scheduler before their channel restarted are dropped at
  // every stage input, so they never seed the channel's fresh contexts.
  dh_epoch_gate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_gate_sched (
      .i_tok    (sched_tok),
      .i_epoch  (chan_epoch),
      .i_restart(chan_restart),
      .o_tok    (sched_tok_current)
  );

  dh_epoch_gate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_gate_decim (
      .i_tok    (decim_tok),
      .i_epoch  (chan_epoch),
      .i_restart(chan_restart),
      .o_tok    (decim_tok_current)
  );

  dh_epoch_gate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_gate_agc (
      .i_tok    (agc_tok),
      .i_epoch  (chan_epoch),
      .i_restart(chan_restart),
      .o_tok    (agc_tok_current)
  );

  dh_epoch_gate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_gate_interp (
      .i_tok    (interp_tok),
      .i_epoch  (chan_epoch),
      .i_restart(chan_restart),
      .o_tok    (interp_tok_current)
  );

  dh_epoch_gate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_gate_derot (
      .i_tok    (derot_tok),
      .i_epoch  (chan_epoch),
      .i_restart(chan_restart),
      .o_tok    (derot_tok_current)
  );

  dh_epoch_gate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_gate_mf (
      .i_tok    (mf_tok),
      .i_epoch  (chan_epoch),
      .i_restart(chan_restart),
      .o_tok    (mf_tok_current)
  );

  // Loop posts computed from symbols of an older epoch are dropped the same way,
  // so a restarted channel's timing and carrier loops start from zero.
  dh_post_gate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_gate_tim (
      .i_valid     (tim_valid),
      .i_chan      (tim_chan),
      .i_post_epoch(tim_epoch),
      .i_epoch     (chan_epoch),
      .i_restart   (chan_restart),
      .o_valid     (tim_valid_current)
  );

  assign tim_reload_valid = tim_valid_current && tim_reload;

  dh_post_gate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_gate_foff (
      .i_valid     (foff_valid),
      .i_chan      (foff_chan),
      .i_post_epoch(foff_epoch),
      .i_epoch     (chan_epoch),
      .i_restart   (chan_restart),
      .o_valid     (foff_valid_current)
  );

  // Lock detector posts of an older epoch are dropped the same way.
  dh_post_gate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_gate_agc_lock (
      .i_valid     (agc_lock_valid),
      .i_chan      (agc_lock.chan),
      .i_post_epoch(agc_lock.epoch),
      .i_epoch     (chan_epoch),
      .i_restart   (chan_restart),
      .o_valid     (agc_lock_current)
  );

  dh_post_gate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_gate_tim_lock (
      .i_valid     (tim_lock_valid),
      .i_chan      (tim_lock.chan),
      .i_post_epoch(tim_lock.epoch),
      .i_epoch     (chan_epoch),
      .i_restart   (chan_restart),
      .o_valid     (tim_lock_current)
  );

  dh_post_gate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_gate_car_lock (
      .i_valid     (car_lock_valid),
      .i_chan      (car_lock.chan),
      .i_post_epoch(car_lock.epoch),
      .i_epoch     (chan_epoch),
      .i_restart   (chan_restart),
      .o_valid     (car_lock_current)
  );

  dh_post_gate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_gate_eq_lock (
      .i_valid     (eq_lock_valid),
      .i_chan      (eq_lock.chan),
      .i_post_epoch(eq_lock.epoch),
      .i_epoch     (chan_epoch),
      .i_restart   (chan_restart),
      .o_valid     (eq_lock_current)
  );

  // DECIMATOR
  dh_decim #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_decim (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_restart  (chan_restart),
      .i_mode     (chan_mode),
      .i_tok_valid(sched_tok_valid),
      .i_tok      (sched_tok_current),
      .o_tok_valid(decim_tok_valid),
      .o_tok      (decim_tok)
  );

  // AGC
  dh_agc #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_agc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (chan_restart),
      .i_live      (chan_live),
      .i_mode      (chan_mode),
      .i_tune      (chan_tune),
      .i_tok_valid (decim_tok_valid),
      .i_tok       (decim_tok_current),
      .o_tok_valid (agc_tok_valid),
      .o_tok       (agc_tok),
      .o_gain_valid(gain_valid),
      .o_gain_chan (gain_chan),
      .o_gain      (gain_value),
      .o_lock_valid(agc_lock_valid),
      .o_lock      (agc_lock)
  );

  // INTERPOLATOR AND TIMING NCO
  dh_interp #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_interp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_restart    (chan_restart),
      .i_mode       (chan_mode),
      .i_loopctl    (chan_loopctl),
      .i_tok_valid  (agc_tok_valid),
      .i_tok        (agc_tok_current),
      .o_tok_valid  (interp_tok_valid),
      .o_tok        (interp_tok),
      .i_tim_valid  (tim_valid_current),
      .i_tim_chan   (tim_chan),
      .i_tim_prop   (tim_prop),
      .i_tim_integ  (tim_integ),
      .o_clamp_valid(clamp_valid),
      .o_clamp_chan (clamp_chan)
  );

  // DEROTATOR AND CARRIER NCO
  dh_derot #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_derot (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (chan_restart),
      .i_live      (chan_live),
      .i_loopctl   (chan_loopctl),
      .i_tok_valid (interp_tok_valid),
      .i_tok       (interp_tok_current),
      .o_tok_valid (derot_tok_valid),
      .o_tok       (derot_tok),
      .i_foff_valid(foff_valid_current),
      .i_foff_chan (foff_chan),
      .i_foff      (foff_value),
      .i_mode      (chan_mode),
      .i_tune      (chan_tune),
      .o_lock_valid(car_lock_valid),
      .o_lock      (car_lock)
  );

  // MATCHED FILTER
  dh_mf #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_mf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (chan_restart),
      .i_enable    (chan_enable),
      .i_mode      (chan_mode),
      .i_tok_valid (derot_tok_valid),
      .i_tok       (derot_tok_current),
      .o_tok_valid (mf_tok_valid),
      .o_tok       (mf_tok),
      .i_coef_req  (coef_req),
      .i_coef_we   (coef_we),
      .i_coef_addr (coef_addr),
      .i_coef_wdata(coef_wdata),
      .o_coef_ack  (coef_ack),
      .o_coef_rdata(coef_rdata)
  );

  // TIMING DETECTOR AND LOOP FILTER
  dh_ted #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ted (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (chan_restart),
      .i_loopctl   (chan_loopctl),
      .i_tok_valid (mf_tok_valid),
      .i_tok       (mf_tok_current),
      .i_acq_valid (derot_tok_valid),
      .i_acq_tok   (derot_tok_current),
      .o_tim_valid (tim_valid),
      .o_tim_chan  (tim_chan),
      .o_tim_epoch (tim_epoch),
      .o_tim_prop  (tim_prop),
      .o_tim_integ (tim_integ),
      .o_tim_reload(tim_reload),
      .i_tune      (chan_tune),
      .i_mode      (chan_mode),
      .o_lock_valid(tim_lock_valid),
      .o_lock      (tim_lock)
  );

  // EQUALIZER AND SLICER
  dh_eq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_eq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (chan_restart),
      .i_mode        (chan_mode),
      .i_loopctl     (chan_loopctl),
      .i_tok_valid   (mf_tok_valid),
      .i_tok         (mf_tok_current),
      .o_dec_valid   (dec_valid),
      .o_dec         (dec),
      .o_foff_valid  (foff_valid),
      .o_foff_chan   (foff_chan),
      .o_foff_epoch  (foff_epoch),
      .o_foff        (foff_value),
      .i_tune        (chan_tune),
      .o_lock_valid  (eq_lock_valid),
      .o_lock        (eq_lock),
      .o_lock_carrier(eq_lock_carrier)
  );

  // DEMAPPER
  dh_demap #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_demap (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_restart  (chan_restart),
      .i_mode     (chan_mode),
      .i_dec_valid(dec_valid),
      .i_dec      (dec),
      .o_sym_valid(sym_valid),
      .o_sym      (sym),
      .i_map_req  (map_req),
      .i_map_we   (map_we),
      .i_map_addr (map_addr),
      .i_map_wdata(map_wdata),
      .o_map_ack  (map_ack),
      .o_map_rdata(map_rdata)
  );

  // FRAME SYNC
  dh_fsync #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_fsync (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (chan_restart),
      .i_live      (chan_live),
      .i_sym_valid (sym_valid),
      .i_sym       (sym),
      .o_byte_valid(fsync_byte_valid),
      .o_byte      (fsync_byte),
      .o_lock      (frame_lock)
  );

  // DEINTERLEAVER
  dh_deint #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_deint (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (chan_restart),
      .i_lock      (frame_lock),
      .i_byte_valid(fsync_byte_valid),
      .i_byte      (fsync_byte),
      .o_byte_valid(deint_byte_valid),
      .o_byte      (deint_byte),
      .o_lost_valid(lost_valid),
      .o_lost_chan (lost_chan),
      .o_lost_count(lost_count)
  );

  // PACKET STORE
  dh_pktbuf #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_pktbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (chan_restart),
      .i_epoch     (chan_epoch),
      .i_byte_valid(deint_byte_valid),
      .i_byte      (deint_byte),
      .o_rs_valid  (rs_in_valid),
      .i_rs_ready  (rs_in_ready),
      .o_rs_data   (rs_in_data),
      .o_rs_sop    (rs_in_sop),
      .o_rs_desc   (rs_in_desc),
      .i_fix_valid (rs_fix_valid),
      .o_fix_ready (rs_fix_ready),
      .i_fix_desc  (rs_fix_desc),
      .i_fix_pos   (rs_fix_pos),
      .i_fix_mask  (rs_fix_mask),
      .i_done_valid(rs_done_valid),
      .i_done_desc (rs_done_desc),
      .i_done_fail (rs_done_fail),
      .o_pkt_ready (pkt_ready),
      .i_pkt_start (pkt_start),
      .i_pkt_chan  (pkt_start_chan),
      .o_rd_valid  (rd_valid),
      .i_rd_ready  (rd_ready),
      .o_rd_data   (rd_data),
      .o_rd_last   (rd_last),
      .o_rd_chan   (rd_chan),
      .o_rd_fail   (rd_fail),
      .o_rd_group  (rd_group),
      .o_drop_valid(ring_drop_valid),
      .o_drop_chan (ring_drop_chan)
  );

  // RS DECODER
  dh_rs u_rs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_in_valid  (rs_in_valid),
      .o_in_ready  (rs_in_ready),
      .i_in_data   (rs_in_data),
      .i_in_sop    (rs_in_sop),
      .i_in_desc   (rs_in_desc),
      .o_fix_valid (rs_fix_valid),
      .i_fix_ready (rs_fix_ready),
      .o_fix_desc  (rs_fix_desc),
      .o_fix_pos   (rs_fix_pos),
      .o_fix_mask  (rs_fix_mask),
      .o_done_valid(rs_done_valid),
      .o_done_desc (rs_done_desc),
      .o_done_fail (rs_done_fail),
      .o_done_bytes(rs_done_bytes),
      .o_done_bits (rs_done_bits)
  );

  // DESCRAMBLER AND OUTPUT
  dh_out #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (chan_restart),
      .i_live        (chan_live),
      .i_pkt_ready   (pkt_ready),
      .o_pkt_start   (pkt_start),
      .o_pkt_chan    (pkt_start_chan),
      .i_rd_valid    (rd_valid),
      .o_rd_ready    (rd_ready),
      .i_rd_data     (rd_data),
      .i_rd_last     (rd_last),
      .i_rd_chan     (rd_chan),
      .i_rd_fail     (rd_fail),
      .i_rd_group    (rd_group),
      .o_m_tvalid    (o_m_tvalid),
      .i_m_tready    (i_m_tready),
      .o_m_tdata     (o_m_tdata),
      .o_m_tlast     (o_m_tlast),
      .o_m_tdest     (o_m_tdest),
      .o_m_tuser     (o_m_tuser),
      .i_credit_valid(i_credit_valid),
      .i_credit_chan (i_credit_chan),
      .o_sent_valid  (pkt_sent_valid),
      .o_sent_chan   (pkt_sent_chan)
  );

  // REGISTERS, COUNTERS AND STATUS
  dh_ctrl #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ctrl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (i_pprot),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_irq            (o_irq),
      .o_enable         (chan_enable),
      .o_restart        (chan_restart),
      .o_mode           (chan_mode),
      .o_live           (chan_live),
      .o_loopctl        (chan_loopctl_sw),
      .o_override       (chan_override),
      .o_tune           (chan_tune),
      .o_map_req        (map_req),
      .o_map_we         (map_we),
      .o_map_addr       (map_addr),
      .o_map_wdata      (map_wdata),
      .i_map_ack        (map_ack),
      .i_map_rdata      (map_rdata),
      .o_coef_req       (coef_req),
      .o_coef_we        (coef_we),
      .o_coef_addr      (coef_addr),
      .o_coef_wdata     (coef_wdata),
      .i_coef_ack       (coef_ack),
      .i_coef_rdata     (coef_rdata),
      .i_frame_lock     (frame_lock),
      .i_in_drop_valid  (in_drop_valid),
      .i_in_drop_chan   (in_drop_chan),
      .i_fifo_err_valid (fifo_err_valid),
      .i_fifo_err_chan  (fifo_err_chan),
      .i_clamp_valid    (clamp_valid),
      .i_clamp_chan     (clamp_chan),
      .i_reload_valid   (tim_reload_valid),
      .i_reload_chan    (tim_chan),
      .i_gain_valid     (gain_valid),
      .i_gain_chan      (gain_chan),
      .i_gain           (gain_value),
      .i_rs_valid       (rs_done_valid),
      .i_rs_chan        (rs_done_desc.chan),
      .i_rs_fail        (rs_done_fail),
      .i_rs_bytes       (rs_done_bytes),
      .i_rs_bits        (rs_done_bits),
      .i_ring_drop_valid(ring_drop_valid),
      .i_ring_drop_chan (ring_drop_chan),
      .i_sent_valid     (pkt_sent_valid),
      .i_sent_chan      (pkt_sent_chan),
      .i_lock           (chan_lock),
      .i_seq_state      (seq_state),
      .i_auto_restart   (auto_restart),
      .i_auto_cause     (auto_cause),
      .i_los_wait       (los_wait),
      .i_lost_valid     (lost_valid),
      .i_lost_chan      (lost_chan),
      .i_lost_count     (lost_count),
      .i_dec_valid      (dec_valid),
      .i_dec            (dec),
      .i_epoch          (chan_epoch),
      .i_loopctl        (chan_loopctl)
  );

  // ACQUISITION SEQUENCER
  dh_seq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (chan_enable),
      .i_restart      (chan_restart),
      .i_mode         (chan_mode),
      .i_tune         (chan_tune),
      .i_override     (chan_override),
      .i_loopctl_sw   (chan_loopctl_sw),
      .i_agc_valid    (agc_lock_current),
      .i_agc          (agc_lock),
      .i_timing_valid (tim_lock_current),
      .i_timing       (tim_lock),
      .i_carrier_valid(car_lock_current),
      .i_carrier      (car_lock),
      .i_eq_valid     (eq_lock_current),
      .i_eq           (eq_lock),
      .i_eq_carrier   (eq_lock_carrier),
      .i_frame_lock   (frame_lock),
      .i_pkt_valid    (deint_byte_valid && deint_byte.sop),
      .i_pkt_chan     (deint_byte.chan),
      .o_loopctl      (chan_loopctl),
      .o_lock         (chan_lock),
      .o_state        (seq_state),
      .i_gain_valid   (gain_valid),
      .i_gain_chan    (gain_chan),
      .i_gain         (gain_value),
      .o_restart_req  (auto_restart),
      .o_restart_cause(auto_cause),
      .o_los_wait     (los_wait)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Slot order at every stage output: a stage serves only the slot's channel
  localparam int STAGES = 5;
  logic [STAGES-1:0]           stage_valid;
  tok_t [STAGES-1:0]           stage_tok;
  logic [STAGES-1:0][CH_W-1:0] stage_chan_r;
  logic [STAGES-1:0]           stage_seen_r;

  assign stage_valid = {
    mf_tok_valid, derot_tok_valid, interp_tok_valid, agc_tok_valid, decim_tok_valid
  };
  assign stage_tok = {mf_tok, derot_tok, interp_tok, agc_tok, decim_tok};

  for (genvar s = 0; s < STAGES; s++) begin : g_stage_order
    logic [CH_W-1:0] chan;
    assign chan = stage_tok[s].hdr.chan[CH_W-1:0];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_seen_r[s] <= 1'b0;
        stage_chan_r[s] <= '0;
      end else if (stage_valid[s]) begin
        stage_seen_r[s] <= 1'b1;
        stage_chan_r[s] <= chan;
      end
    end

    a_slot_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stage_valid[s] && stage_seen_r[s] |->
        chan == (stage_tok[s].hdr.first ? stage_chan_r[s] + CH_W'(1) : stage_chan_r[s]))
    else $error("dh_demod: stage %0d serves channel %0d out of slot order", s, chan);
  end

  // One strobe per symbol: a channel's interpolants alternate between the
  // on-time and the mid-symbol sample, across slots and loop steps
  logic [NUM_CHANNELS-1:0] strobe_last_r;
  logic [NUM_CHANNELS-1:0] strobe_seen_r;
  logic [CH_W-1:0] interp_chan;
  logic interp_sample;

  assign interp_chan = interp_tok.hdr.chan[CH_W-1:0];
  assign interp_sample = interp_tok_valid && interp_tok.data_valid &&
      (interp_tok.hdr.epoch == chan_epoch[interp_chan]) && !chan_restart[interp_chan];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strobe_last_r <= '0;
      strobe_seen_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (chan_restart[c]) begin
          strobe_seen_r[c] <= 1'b0;
        end else if (interp_sample && (interp_chan == CH_W'(c))) begin
          strobe_seen_r[c] <= 1'b1;
          strobe_last_r[c] <= interp_tok.strobe;
        end
      end
    end
  end

  a_strobe_alternates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      interp_sample && strobe_seen_r[interp_chan] |-> interp_tok.strobe != strobe_last_r[interp_chan])
  else
    $error(
        "dh_demod: channel %0d interpolants do not alternate on time and mid-symbol", interp_chan
    );

  // Packet order: per channel, every packet leaves the deinterleaver once and
  // in order, so its group position follows the one before it, unless packets
  // were lost at a fall of frame lock or the channel restarted in between
  logic [NUM_CHANNELS-1:0] order_known_r;
  logic [NUM_CHANNELS-1:0][2:0] order_group_r;
  logic [CH_W-1:0] deint_chan;
  logic deint_sop;

  assign deint_chan = deint_byte.chan[CH_W-1:0];
  assign deint_sop  = deint_byte_valid && deint_byte.sop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_known_r <= '0;
      order_group_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (chan_restart[c] || (lost_valid && (lost_chan[CH_W-1:0] == CH_W'(c)))) begin
          order_known_r[c] <= 1'b0;
        end else if (deint_sop && (deint_chan == CH_W'(c))) begin
          order_known_r[c] <= 1'b1;
          order_group_r[c] <= deint_byte.group;
        end
      end
    end
  end

  a_packet_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deint_sop && order_known_r[deint_chan] && (deint_byte.epoch == chan_epoch[deint_chan]) |->
      deint_byte.group == order_group_r[deint_chan] + 3'd1)
  else
    $error(
        "dh_demod: channel %0d packet of group position %0d out of order",
        deint_chan,
        deint_byte.group
    );
`endif

endmodule
