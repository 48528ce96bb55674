package azd_ref_pkg;

  import azd_tb_pkg::*;

  localparam int Directions = 2;

  // what was sent per channel and direction, and what the far side must deliver
  class azd_ref_model;
    azd_pkt expected[Directions][AZD_PKT_CHANNELS][$];
    bit loss_window[Directions];
    int unsigned next_id;
    longint unsigned cycle;

    longint unsigned sent_packets[Directions];
    longint unsigned sent_bytes[Directions];
    longint unsigned delivered_packets[Directions];
    longint unsigned delivered_bytes[Directions];
    longint unsigned flagged_packets[Directions];
    longint unsigned lost_packets[Directions];
    int errors;
    int max_reports;

    // egress transfer shape: each burst seen on the transmit lanes leaves as ceil(n / 16) transfers, all but
    // the last of 16 words; only in runs without replay or reset
    bit shape_check;
    int shape_bursts[Directions][AZD_PKT_CHANNELS][$];
    int shape_left[Directions][AZD_PKT_CHANNELS];

    // axi tunnel: far memory as written through the tunnel, and reads awaiting data
    bit [7:0] far_memory[Directions][longint unsigned];

    function new();
      next_id = 1;
      shape_check = 0;
      errors = 0;
      max_reports = 20;
      cycle = 0;
      for (int d = 0; d < Directions; d++) begin
        loss_window[d] = 0;
        sent_packets[d] = 0;
        sent_bytes[d] = 0;
        delivered_packets[d] = 0;
        delivered_bytes[d] = 0;
        flagged_packets[d] = 0;
        lost_packets[d] = 0;
        for (int c = 0; c < AZD_PKT_CHANNELS; c++) shape_left[d][c] = 0;
      end
    endfunction

    function void lane_burst(int dir, int channel, int words);
      if (shape_check && channel < AZD_PKT_CHANNELS && words > 0)
        shape_bursts[dir][channel].push_back(words);
    endfunction

    function void egress_transfer(int dir, int channel, int bytes, bit last, longint unsigned now);
      int words;
      int expected;
      if (!shape_check) return;
      cycle = now;
      words = (bytes + 7) / 8;
      if (shape_left[dir][channel] == 0) begin
        if (shape_bursts[dir][channel].size() == 0) begin
          fail($sformatf(
               "dir %0d channel %0d: egress transfer with no burst seen on the lanes", dir, channel
               ));
          return;
        end
        shape_left[dir][channel] = shape_bursts[dir][channel].pop_front();
      end
      expected = shape_left[dir][channel] < 16 ? shape_left[dir][channel] : 16;
      if (words != expected)
        fail($sformatf(
             "dir %0d channel %0d: egress transfer of %0d words, burst on the lanes leaves %0d for it",
             dir,
             channel,
             words,
             expected
             ));
      shape_left[dir][channel] -= expected;
      if (last && shape_left[dir][channel] != 0)
        fail($sformatf(
             "dir %0d channel %0d: TLAST with %0d words of the burst still to come",
             dir,
             channel,
             shape_left[dir][channel]
             ));
    endfunction

    function void fail(string what);
      errors++;
      if (errors <= max_reports) tb_error($sformatf("scoreboard cycle %0d: %s", cycle, what));
    endfunction

    // packet with its id, channel and length at the front, so a duplicate never matches
    function azd_pkt make_packet(int channel, int bytes);
      azd_pkt packet;
      packet = new(next_id++, channel);
      for (int i = 0; i < bytes; i++) begin
        case (i)
          0, 1, 2, 3: packet.data.push_back(8'(packet.id >> (8 * i)));
          4: packet.data.push_back(8'(channel));
          5, 6: packet.data.push_back(8'(bytes >> (8 * (i - 5))));
          default: packet.data.push_back(8'($urandom));
        endcase
      end
      return packet;
    endfunction

    function void send(int dir, azd_pkt packet, longint unsigned now);
      packet.sent_cycle = now;
      packet.lossable   = loss_window[dir];
      expected[dir][packet.channel].push_back(packet);
      sent_packets[dir]++;
      sent_bytes[dir] += packet.data.size();
    endfunction

    // every packet sent so far in dir may be lost or closed with the error flag
    function void open_loss_window(int dir);
      loss_window[dir] = 1;
      for (int c = 0; c < AZD_PKT_CHANNELS; c++)
      foreach (expected[dir][c][i]) expected[dir][c][i].lossable = 1;
    endfunction

    function void close_loss_window(int dir);
      loss_window[dir] = 0;
    endfunction

    function string describe(azd_pkt packet);
      string text;
      text = $sformatf("id %0d, %0d bytes", packet.id, packet.data.size());
      return text;
    endfunction

    function int first_difference(azd_pkt a, azd_pkt b);
      int n;
      n = a.data.size() < b.data.size() ? a.data.size() : b.data.size();
      for (int i = 0; i < n; i++) if (a.data[i] != b.data[i]) return i;
      return n;
    endfunction

    function bit same(azd_pkt a, azd_pkt b);
      return a.data.size() == b.data.size() && first_difference(a, b) == a.data.size();
    endfunction

    // a flagged packet is a run of whole words of a packet sent around a peer reset: a prefix cut by the
    // reset, or the bursts that followed it, which arrive without their SOP
    function bit part_of(azd_pkt part, azd_pkt whole);
      int n;
      n = part.data.size();
      if (n > whole.data.size()) return 0;
      for (int start = 0; start + n <= whole.data.size(); start += 8) begin
        int i;
        for (i = 0; i < n; i++) if (part.data[i] != whole.data[start+i]) break;
        if (i == n) return 1;
      end
      return 0;
    endfunction

    function void deliver(int dir, int channel, azd_pkt got, bit flagged, longint unsigned now);
      azd_pkt head;
      cycle = now;
      forever begin
        if (expected[dir][channel].size() == 0) begin
          fail($sformatf(
               "dir %0d channel %0d: packet delivered with none expected (%0d bytes, flag %0d)",
               dir,
               channel,
               got.data.size(),
               flagged
               ));
          return;
        end
        head = expected[dir][channel][0];
        if (!flagged && same(got, head)) begin
          void'(expected[dir][channel].pop_front());
          delivered_packets[dir]++;
          delivered_bytes[dir] += got.data.size();
          return;
        end
        if (flagged && head.lossable && part_of(got, head)) begin
          void'(expected[dir][channel].pop_front());
          flagged_packets[dir]++;
          return;
        end
        if (head.lossable) begin
          void'(expected[dir][channel].pop_front());
          lost_packets[dir]++;
          continue;
        end
        if (flagged)
          fail($sformatf(
               "dir %0d channel %0d: error flag on packet %s, %0d bytes delivered",
               dir,
               channel,
               describe(
                   head
               ),
               got.data.size()
               ));
        else if (got.data.size() > 4 && got.data[0] != head.data[0])
          fail($sformatf(
               "dir %0d channel %0d: expected packet %s, got another packet or a duplicate (%0d bytes)",
               dir,
               channel,
               describe(
                   head
               ),
               got.data.size()
               ));
        else
          fail($sformatf(
               "dir %0d channel %0d: packet %s delivered with %0d bytes, first difference at byte %0d",
               dir,
               channel,
               describe(
                   head
               ),
               got.data.size(),
               first_difference(
                   got, head
               )
               ));
        void'(expected[dir][channel].pop_front());
        return;
      end
    endfunction

    function int outstanding(int dir);
      int total = 0;
      for (int c = 0; c < AZD_PKT_CHANNELS; c++)
      foreach (expected[dir][c][i]) if (!expected[dir][c][i].lossable) total++;
      return total;
    endfunction

    // at the end of a test every packet that may not be lost is delivered
    function void final_check();
      for (int d = 0; d < Directions; d++)
      for (int c = 0; c < AZD_PKT_CHANNELS; c++)
      foreach (expected[d][c][i]) begin
        if (expected[d][c][i].lossable) lost_packets[d]++;
        else
          fail($sformatf(
               "dir %0d channel %0d: packet %s sent at cycle %0d never delivered",
               d,
               c,
               describe(
                   expected[d][c][i]
               ),
               expected[d][c][i].sent_cycle
               ));
      end
    endfunction

    function void report();
      for (int d = 0; d < Directions; d++)
      $display(
          "scoreboard dir %0d: sent %0d packets %0d bytes, delivered %0d packets %0d bytes, flagged %0d, lost %0d",
          d,
          sent_packets[d],
          sent_bytes[d],
          delivered_packets[d],
          delivered_bytes[d],
          flagged_packets[d],
          lost_packets[d]
      );
    endfunction

    // axi tunnel
    function void axi_write(int dir, longint unsigned address, bit [7:0] value);
      far_memory[dir][address] = value;
    endfunction

    function bit [7:0] axi_read(int dir, longint unsigned address);
      if (far_memory[dir].exists(address)) return far_memory[dir][address];
      return 8'h00;
    endfunction
  endclass

  azd_ref_model refm;

endpackage
