// AXI4-Stream packet sink with random backpressure and per-channel credit.
module dh_tb_sink #(
    parameter int NUM_CHANNELS = 8,
    parameter int CH_W = 3
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_tvalid,
    output logic            o_tready,
    input  logic [     7:0] i_tdata,
    input  logic            i_tlast,
    input  logic [CH_W-1:0] i_tdest,
    input  logic            i_tuser,
    output logic            o_credit_valid,
    output logic [CH_W-1:0] o_credit_chan
);

  import dh_tb_pkg::*;

  localparam int BUFFERS = 4;  // packets the sink holds per channel

  dh_scoreboard scoreboard = new(NUM_CHANNELS);

  int ready_percent = 100;
  int protocol_errors = 0;
  int abandoned = 0;  // packets open at a block reset
  bit [NUM_CHANNELS-1:0] credit_mask = '0;  // channels whose output waits for credit

  // PACKET ASSEMBLY
  byte unsigned data[TS_BYTES];
  int count;
  bit open_tuser, tuser_mixed, tdest_mixed;
  logic [CH_W-1:0] open_dest;
  int dump_fd = 0;  // every complete packet, for a comparison between runs

  initial begin
    string path;
    if ($value$plusargs("packet_dump=%s", path)) dump_fd = $fopen(path, "w");
  end

  final if (dump_fd != 0) $fclose(dump_fd);

  // CREDIT
  // The sink grants its free buffers after reset and returns one credit per
  // packet after a random drain time.
  int granted[NUM_CHANNELS];  // credit the block holds
  int first_packet[NUM_CHANNELS] = '{default: -1};  // cycle of the channel's first complete packet
  longint hold_until[NUM_CHANNELS] = '{default: 0};  // no credit returns before this cycle
  longint release_at[$];
  int release_chan[$];
  int grant_pending[NUM_CHANNELS];
  longint cycle = 0;
  longint rise_credit_cycle = -1;  // a return in the cycle the reset rises
  int rise_credit_chan = 0;

  function automatic void configure(int percent, int mask);
    ready_percent = percent;
    credit_mask   = NUM_CHANNELS'(mask);
  endfunction

  function automatic void hold_credit(int chan, longint cycles);
    hold_until[chan] = cycle + cycles;
    scoreboard.allow_gaps[chan] = 1;
  endfunction

  function automatic int packets(int chan);
    return scoreboard.checked[chan];
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    o_credit_valid <= 1'b0;
    if (!i_rst_n) begin
      o_tready <= 1'b0;
      if (count > 0) abandoned++;
      count = 0;
      // The block must ignore this return, so it grants nothing here.
      if (cycle == rise_credit_cycle) begin
        o_credit_valid <= 1'b1;
        o_credit_chan  <= CH_W'(rise_credit_chan);
      end
      scoreboard.restart_all();
      release_at.delete();
      release_chan.delete();
      foreach (granted[c]) begin
        granted[c] = 0;
        grant_pending[c] = BUFFERS;
      end
    end else begin
      o_tready <= $urandom_range(99) < ready_percent;

      // accept one byte
      if (i_tvalid && o_tready) begin
        if (count == 0) begin
          open_dest   = i_tdest;
          open_tuser  = i_tuser;
          tuser_mixed = 0;
          tdest_mixed = 0;
          if (credit_mask[i_tdest]) begin
            if (granted[i_tdest] == 0) begin
              protocol_errors++;
              $error("sink: channel %0d started a packet without credit", i_tdest);
            end else granted[i_tdest]--;
          end
        end
        tuser_mixed |= i_tuser != open_tuser;
        tdest_mixed |= i_tdest != open_dest;
        data[count] = i_tdata;
        count++;
        if (i_tlast != (count == TS_BYTES)) begin
          protocol_errors++;
          $error("sink: TLAST %0b at byte %0d of a packet on channel %0d", i_tlast, count,
                 open_dest);
        end
        if (i_tlast || count == TS_BYTES) begin
          if (count == TS_BYTES && first_packet[open_dest] < 0)
            first_packet[open_dest] = int'(cycle);
          if (count == TS_BYTES)
            scoreboard.packet(int'(open_dest), data, open_tuser, tuser_mixed, tdest_mixed);
          if (count == TS_BYTES && dump_fd != 0) begin
            $fwrite(dump_fd, "%0d", open_dest);
            foreach (data[k]) $fwrite(dump_fd, " %02x", data[k]);
            $fwrite(dump_fd, "\n");
          end
          release_at.push_back(cycle + $urandom_range(400, 20));
          release_chan.push_back(int'(open_dest));
          count = 0;
        end
      end

      // drained buffers become credit again
      if (release_at.size() > 0 && release_at[0] <= cycle) begin
        grant_pending[release_chan[0]]++;
        void'(release_at.pop_front());
        void'(release_chan.pop_front());
      end

      // one credit return per cycle
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (grant_pending[c] > 0 && cycle >= hold_until[c]) begin
          o_credit_valid <= 1'b1;
          o_credit_chan  <= CH_W'(c);
          grant_pending[c]--;
          granted[c]++;
          break;
        end
      end
    end
  end

endmodule
