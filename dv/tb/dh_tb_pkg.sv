// Scoreboard and reference-model imports of the top-level testbench.
package dh_tb_pkg;

  localparam int TS_BYTES = 188;
  localparam int GROUP_PKTS = 8;

  import "DPI-C" function int dh_dpi_expected(
    input int chan,
    input int index,
    output byte unsigned data[TS_BYTES]
  );

  // PER-CHANNEL SCOREBOARD
  // The packet counter in bytes 4..7 names each packet, so order, loss and
  // duplication show directly, and the model gives the exact expected bytes.
  class dh_scoreboard;
    int num_channels;
    bit started[8];
    longint next_index[8];
    int checked[8];
    int tei_packets[8];
    int errors;
    bit first_at_group[8];  // the first packet must open a group

    function new(int channels);
      num_channels = channels;
      foreach (started[c]) begin
        started[c] = 0;
        next_index[c] = 0;
        checked[c] = 0;
        tei_packets[c] = 0;
        first_at_group[c] = 1;
      end
      errors = 0;
    endfunction

    // A block reset abandons every stream, so each channel starts afresh.
    function void restart_all();
      foreach (started[c]) started[c] = 0;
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
      if (data[8] != 8'(chan)) fail($sformatf("channel %0d: packet of channel %0d", chan, data[8]));

      // order, loss and duplication
      if (!started[chan]) begin
        if (first_at_group[chan] && index % GROUP_PKTS != 0)
          fail($sformatf("channel %0d: first packet %0d does not open a group", chan, index));
        started[chan] = 1;
        next_index[chan] = index;
      end
      if (index != next_index[chan]) begin
        fail($sformatf("channel %0d: packet %0d where %0d was due", chan, index, next_index[chan]));
        next_index[chan] = index;
      end

      // content and error flag
      tei = dh_dpi_expected(chan, int'(index), expected);
      differences = 0;
      for (int i = 0; i < TS_BYTES; i++) if (data[i] != expected[i]) differences++;
      if (differences != 0)
        fail($sformatf("channel %0d packet %0d: %0d bytes differ", chan, index, differences));
      if (tuser != (tei != 0))
        fail($sformatf("channel %0d packet %0d: TUSER %0b, model %0d", chan, index, tuser, tei));

      tei_packets[chan] += tei;
      checked[chan]++;
      next_index[chan]++;
    endfunction
  endclass

endpackage
