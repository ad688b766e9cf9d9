// Scoreboard and reference-model imports of the top-level testbench.
package dh_tb_pkg;

  localparam int TS_BYTES = 188;
  localparam int GROUP_PKTS = 8;

  import "DPI-C" function int dh_dpi_model_packet(
    input int chan,
    output byte unsigned data[TS_BYTES]
  );

  import "DPI-C" function int dh_dpi_expected(
    input int chan,
    input int index,
    output byte unsigned data[TS_BYTES]
  );

  // PER-CHANNEL SCOREBOARD
  // The packet counter in bytes 4..7 names each packet, so order, loss and
  // duplication show directly. A packet that leaves clean must equal the
  // transmitted one. With the back-end trace on, every packet must also equal
  // what the model's RS decoder and descrambler make of the design's own
  // deinterleaver bytes, which decides the error flag when symbol errors
  // reach the decoder.
  class dh_scoreboard;
    int num_channels;
    bit started[8];
    longint next_index[8];
    int checked[8];
    int tei_packets[8];
    int errors;
    bit first_at_group[8];  // the first packet must open a group
    bit use_back_model;  // compare with the model's back end as well
    int model_tei[8];
    int skipped[8];  // uncorrectable packets before the first clean one
    bit allow_gaps[8];  // packets may be missing, each a counted drop
    int gaps[8];
    bit allow_loss[8];  // packets may be lost at a loss of frame lock
    int lost[8];
    int losses[8];  // places where packets were lost
    longint first_index[8];  // first packet of the current stream

    function new(int channels);
      num_channels = channels;
      foreach (started[c]) begin
        started[c] = 0;
        next_index[c] = 0;
        checked[c] = 0;
        tei_packets[c] = 0;
        first_at_group[c] = 1;
        model_tei[c] = 0;
        skipped[c] = 0;
        allow_gaps[c] = 0;
        gaps[c] = 0;
        allow_loss[c] = 0;
        lost[c] = 0;
        losses[c] = 0;
        first_index[c] = -1;
      end
      errors = 0;
      use_back_model = 0;
    endfunction

    // A block reset abandons every stream, so each channel starts afresh.
    function void restart_all();
      foreach (started[c]) started[c] = 0;
    endfunction

    // A channel restarted by software starts a new stream.
    function void restart(int chan);
      started[chan] = 0;
      skipped[chan] = 0;
      first_index[chan] = -1;
    endfunction

    function void fail(string text);
      errors++;
      $error("scoreboard: %s", text);
    endfunction

    function void packet(int chan, byte unsigned data[TS_BYTES], bit tuser, bit tuser_mixed,
                         bit tdest_mixed);
      byte unsigned expected[TS_BYTES];
      longint index = {data[4], data[5], data[6], data[7]};
      int tei, differences;

      if (chan >= num_channels) begin
        fail($sformatf("packet on channel %0d of %0d", chan, num_channels));
        return;
      end
      if (tuser_mixed) fail($sformatf("channel %0d: TUSER changes within a packet", chan));
      if (tdest_mixed) fail($sformatf("channel %0d: TDEST changes within a packet", chan));
      if (data[8] != 8'(chan) && !(use_back_model && tuser))
        fail($sformatf(
             "channel %0d: packet %0d of channel %0d, TUSER %0b", chan, index, data[8], tuser));

      // the model's back end on the design's own bytes
      if (use_back_model) begin
        byte unsigned model[TS_BYTES];
        int verdict, differences;
        verdict = dh_dpi_model_packet(chan, model);
        // A packet dropped at a full ring leaves the model's stream too.
        if (allow_gaps[chan] && !tuser)
          for (int skip = 0; skip < 48 && verdict >= 0; skip++) begin
            longint model_index = {model[4], model[5], model[6], model[7]};
            if (verdict != 0 || model_index >= index) break;
            verdict = dh_dpi_model_packet(chan, model);
          end
        if (verdict < 0)
          fail($sformatf("channel %0d: packet with no packet from the model's back end", chan));
        else begin
          differences = 0;
          for (int i = 0; i < TS_BYTES; i++) if (data[i] != model[i]) differences++;
          if (differences != 0 || tuser != (verdict != 0))
            fail($sformatf(
                 "channel %0d: %0d bytes and TUSER %0b against the model's back end (flag %0d)",
                 chan,
                 differences,
                 tuser,
                 verdict
                 ));
          model_tei[chan] += verdict;
        end
        // An uncorrectable packet may carry a damaged counter, so it takes the
        // due index, and the stream's order starts at the first clean packet.
        if (tuser && started[chan]) index = next_index[chan];
        if (tuser && !started[chan]) begin
          skipped[chan]++;
          tei_packets[chan]++;
          checked[chan]++;
          return;
        end
      end

      // order, loss and duplication
      if (!started[chan]) begin
        if (first_at_group[chan] && (index - skipped[chan]) % GROUP_PKTS != 0)
          fail($sformatf("channel %0d: first packet %0d does not open a group", chan, index));
        started[chan] = 1;
        first_index[chan] = index;
        next_index[chan] = index;
      end
      if (allow_gaps[chan] && index > next_index[chan]) begin
        gaps[chan] += int'(index - next_index[chan]);
        next_index[chan] = index;
      end

      // After a loss of frame lock the output resumes at a group start.
      if (allow_loss[chan] && !allow_gaps[chan] && !tuser && index > next_index[chan]) begin
        if (index % GROUP_PKTS != 0)
          fail($sformatf("channel %0d: packet %0d after a loss does not open a group", chan, index
               ));
        lost[chan] += int'(index - next_index[chan]);
        losses[chan]++;
        next_index[chan] = index;
      end
      if (index != next_index[chan]) begin
        fail($sformatf("channel %0d: packet %0d where %0d was due", chan, index, next_index[chan]));
        next_index[chan] = index;
      end

      // content and error flag against the transmitted stream; a packet that
      // the model's decoder also finds uncorrectable was checked above
      tei = dh_dpi_expected(chan, int'(index), expected);
      differences = 0;
      for (int i = 0; i < TS_BYTES; i++) if (data[i] != expected[i]) differences++;
      if (!(use_back_model && tuser)) begin
        if (differences != 0)
          fail($sformatf("channel %0d packet %0d: %0d bytes differ", chan, index, differences));
        if (tuser != (tei != 0))
          fail($sformatf("channel %0d packet %0d: TUSER %0b, model %0d", chan, index, tuser, tei));
      end

      tei_packets[chan] += int'(tuser);
      checked[chan]++;
      next_index[chan]++;
    endfunction
  endclass

endpackage
