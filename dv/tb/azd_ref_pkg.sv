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

    // C2C error-flagged delivery: a flagged packet is a run of whole words of one packet sent on its channel,
    // and a packet may go missing only when a flagged packet follows it on its channel; an empty flagged
    // packet names no packet, so it covers whatever is missing before the next delivery
    bit c2c = 0;
    bit flag_allowed[Directions];
    int flagged_since_good[Directions][AZD_PKT_CHANNELS];
    bit cover_pending[Directions][AZD_PKT_CHANNELS];
    int flagged_on[Directions][AZD_PKT_CHANNELS];
    int head_used[Directions][AZD_PKT_CHANNELS];
    longint unsigned c2c_missing[Directions];
    longint unsigned c2c_flagged_bytes[Directions];
    longint unsigned c2c_flagged_whole[Directions];
    longint unsigned c2c_flagged_empty[Directions];
    localparam int C2cSearch = 24;

    // offset of part in whole at a word boundary from first on; a part that stops short of the packet's end
    // holds whole words
    function int fragment_at(azd_pkt part, azd_pkt whole, int first);
      int n;
      int i;
      n = part.data.size();
      for (int start = first; start + n <= whole.data.size(); start += 8) begin
        if (start + n != whole.data.size() && n % 8 != 0) continue;
        for (i = 0; i < n; i++) if (part.data[i] != whole.data[start+i]) break;
        if (i == n) return start;
      end
      return -1;
    endfunction

    function string missing_text(int dir, int channel, int count);
      string text;
      text = "";
      for (int k = 0; k < count; k++)
      text = {text, $sformatf(" %s", describe(expected[dir][channel][k]))};
      return text;
    endfunction

    // packets ahead of position k go missing; only lossable ones, or one already delivered in part, may go
    // without a flagged packet after them
    function void c2c_skip(int dir, int channel, int k, bit covered, string why);
      for (int i = 0; i < k; i++)
      if (!covered && !expected[dir][channel][i].lossable && !(i == 0 && head_used[dir][channel] != 0))
        fail($sformatf(
             "dir %0d channel %0d: packet %s missing with no flagged packet on its channel (%s)",
             dir,
             channel,
             describe(
                 expected[dir][channel][i]
             ),
             why
             ));
      for (int i = 0; i < k; i++) begin
        if (expected[dir][channel][0].lossable) lost_packets[dir]++;
        else c2c_missing[dir]++;
        void'(expected[dir][channel].pop_front());
        head_used[dir][channel] = 0;
      end
    endfunction

    function void deliver_c2c(int dir, int channel, azd_pkt got, bit flagged);
      int depth;
      int found;
      int offset;
      bit any_lossable;
      depth = expected[dir][channel].size() < C2cSearch ? expected[dir][channel].size() : C2cSearch;
      any_lossable = 0;
      for (int k = 0; k < depth; k++) any_lossable |= expected[dir][channel][k].lossable;

      // an unflagged packet is exactly a packet sent on the channel, never one already delivered in part
      if (!flagged) begin
        found = -1;
        for (int k = 0; k < depth && found < 0; k++)
        if (same(got, expected[dir][channel][k])) found = k;
        if (found < 0 || (found == 0 && head_used[dir][channel] != 0)) begin
          if (depth == 0)
            fail($sformatf(
                 "dir %0d channel %0d: unflagged packet of %0d bytes with none expected",
                 dir,
                 channel,
                 got.data.size()
                 ));
          else if (found == 0)
            fail($sformatf(
                 "dir %0d channel %0d: packet %s delivered whole after a flagged part of it",
                 dir,
                 channel,
                 describe(
                     expected[dir][channel][0]
                 )
                 ));
          else
            fail($sformatf(
                 "dir %0d channel %0d: unflagged packet of %0d bytes matches no packet sent (head %s, first difference at byte %0d)",
                 dir,
                 channel,
                 got.data.size(),
                 describe(
                     expected[dir][channel][0]
                 ),
                 first_difference(
                     got, expected[dir][channel][0]
                 )
                 ));
          if (depth != 0) begin
            void'(expected[dir][channel].pop_front());
            head_used[dir][channel] = 0;
          end
          return;
        end
        if (found > 0)
          c2c_skip(dir, channel, found, cover_pending[dir][channel], $sformatf(
                   "unflagged packet %s delivered after it", describe(expected[dir][channel][found])));
        void'(expected[dir][channel].pop_front());
        head_used[dir][channel] = 0;
        flagged_since_good[dir][channel] = 0;
        cover_pending[dir][channel] = 0;
        delivered_packets[dir]++;
        delivered_bytes[dir] += got.data.size();
        return;
      end

      // a flagged packet: allowed only where errors are injected or packets may be lost
      flagged_packets[dir]++;
      flagged_since_good[dir][channel]++;
      flagged_on[dir][channel]++;
      c2c_flagged_bytes[dir] += got.data.size();
      if (!flag_allowed[dir] && !any_lossable)
        fail($sformatf(
             "dir %0d channel %0d: flagged packet of %0d bytes where no error was injected",
             dir,
             channel,
             got.data.size()
             ));
      if (got.data.size() == 0) begin
        c2c_flagged_empty[dir]++;
        cover_pending[dir][channel] = 1;
        return;
      end
      found  = -1;
      offset = -1;
      for (int k = 0; k < depth && found < 0; k++) begin
        offset = fragment_at(got, expected[dir][channel][k], k == 0 ? head_used[dir][channel] : 0);
        if (offset >= 0) found = k;
      end
      if (found < 0) begin
        fail($sformatf(
             "dir %0d channel %0d: flagged packet of %0d bytes is no run of words of a packet sent on the channel (%0d waiting)",
             dir,
             channel,
             got.data.size(),
             depth
             ));
        return;
      end
      if (found > 0) c2c_skip(dir, channel, found, 1, "");
      cover_pending[dir][channel] = 0;
      if (offset == 0 && got.data.size() == expected[dir][channel][0].data.size())
        c2c_flagged_whole[dir]++;
      if (offset + got.data.size() >= expected[dir][channel][0].data.size()) begin
        void'(expected[dir][channel].pop_front());
        head_used[dir][channel] = 0;
      end else head_used[dir][channel] = offset + got.data.size();
    endfunction

    // before final_check: packets left after a flagged packet on their channel, or delivered in part, are
    // missing as the C2C rules allow
    function void c2c_final();
      for (int d = 0; d < Directions; d++)
      for (int c = 0; c < AZD_PKT_CHANNELS; c++)
      while (expected[d][c].size() != 0 && !expected[d][c][0].lossable &&
             (cover_pending[d][c] || head_used[d][c] != 0)) begin
        c2c_missing[d]++;
        head_used[d][c] = 0;
        void'(expected[d][c].pop_front());
      end
      for (int d = 0; d < Directions; d++)
      $display(
          "scoreboard dir %0d C2C: %0d flagged packets (%0d bytes, %0d whole packets, %0d empty), %0d packets missing beside a flagged packet",
          d,
          flagged_packets[d],
          c2c_flagged_bytes[d],
          c2c_flagged_whole[d],
          c2c_flagged_empty[d],
          c2c_missing[d]
      );
    endfunction

    function void deliver(int dir, int channel, azd_pkt got, bit flagged, longint unsigned now);
      azd_pkt head;
      cycle = now;
      if (c2c) begin
        deliver_c2c(dir, channel, got, flagged);
        return;
      end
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
