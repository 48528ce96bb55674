package azd_ref_pkg;

  import azd_tb_pkg::*;

  localparam int Directions = 2;

  // axi4 codes
  localparam bit [1:0] AxiFixed = 2'd0;
  localparam bit [1:0] AxiIncr = 2'd1;
  localparam bit [1:0] AxiWrap = 2'd2;
  localparam bit [1:0] AxiOkay = 2'd0;
  localparam bit [1:0] AxiExOkay = 2'd1;
  localparam bit [1:0] AxiSlvErr = 2'd2;
  localparam bit [1:0] AxiDecErr = 2'd3;
  localparam int AxiBusBytes = AZD_AXI_DATA_W / 8;

  // the completer's memory answers DECERR or SLVERR for addresses with these top bits
  localparam bit [7:0] AxiDecErrRegion = 8'hDE;
  localparam bit [7:0] AxiSlvErrRegion = 8'h5E;

  // one transaction on a requester port, with its outcome so far
  class azd_axi_txn;
    int unsigned tag;
    int dir;
    bit write;
    bit [AZD_AXI_ID_W-1:0] id;
    bit [AZD_AXI_ADDR_W-1:0] addr;
    int beats;
    bit [2:0] size;
    bit [1:0] burst;
    bit lock;
    bit [3:0] cache;
    bit [2:0] prot;
    bit [3:0] qos;
    bit [AZD_AXI_DATA_W-1:0] data[$];
    bit [AZD_AXI_STRB_W-1:0] strb[$];
    bit slverr_allowed;
    bit slverr_required;
    // beats still allowed the memory's response after the event took effect: the read beat that was
    // then presented on s_axi, which AXI4 does not let the requester take back
    int live_left;
    bit never_sent;
    bit lossable;
    bit abandoned;
    bit cpl_issued;
    bit completed;
    int w_sent;
    int done_beats;
    longint unsigned accepted_cycle;
    longint unsigned completed_cycle;
  endclass

  class azd_db_msg;
    bit [AZD_DB_W-1:0] data;
    longint unsigned cycle;
    bit lossable;
  endclass

  // address of beat n as AXI4 defines it, as the bus-aligned base and the byte lanes it uses
  function automatic void axi_beat_lanes(azd_axi_txn t, int n, output longint unsigned base,
                                         output int lo, output int hi);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned boundary;
    longint unsigned address;
    bytes   = longint'(1) << t.size;
    aligned = (longint'(t.addr) / bytes) * bytes;
    if (n == 0 || t.burst == AxiFixed) address = t.addr;
    else begin
      address = aligned + longint'(n) * bytes;
      if (t.burst == AxiWrap) begin
        total = bytes * t.beats;
        boundary = (longint'(t.addr) / total) * total;
        if (address >= boundary + total) address -= total;
      end
    end
    base = (address / AxiBusBytes) * AxiBusBytes;
    lo   = int'(address - base);
    hi   = int'(((address / bytes) * bytes) - base + bytes - 1);
  endfunction

  // first byte and one past the last byte a transaction can touch
  function automatic void axi_span(azd_axi_txn t, output longint unsigned first,
                                   output longint unsigned last);
    longint unsigned bytes;
    longint unsigned total;
    bytes = longint'(1) << t.size;
    total = bytes * t.beats;
    if (t.burst == AxiWrap) begin
      first = (longint'(t.addr) / total) * total;
      last  = first + total;
    end else if (t.burst == AxiFixed) begin
      first = t.addr;
      last  = (longint'(t.addr) / bytes) * bytes + bytes;
    end else begin
      first = t.addr;
      last  = (longint'(t.addr) / bytes) * bytes + total;
    end
  endfunction

  function automatic bit axi_overlap(azd_axi_txn a, azd_axi_txn b);
    longint unsigned a_first;
    longint unsigned a_last;
    longint unsigned b_first;
    longint unsigned b_last;
    axi_span(a, a_first, a_last);
    axi_span(b, b_first, b_last);
    return a_first < b_last && b_first < a_last;
  endfunction

  // what the completer's memory answers
  function automatic bit [1:0] axi_memory_resp(azd_axi_txn t);
    if (t.addr[AZD_AXI_ADDR_W-1-:8] == AxiDecErrRegion) return AxiDecErr;
    if (t.addr[AZD_AXI_ADDR_W-1-:8] == AxiSlvErrRegion) return AxiSlvErr;
    if (t.lock) return AxiExOkay;
    return AxiOkay;
  endfunction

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

    // flagged packets as delivered, kept for tests that predict each one
    bit log_flagged = 0;
    azd_pkt flagged_log[Directions][$];

    // egress transfer shape: each burst seen on the transmit lanes leaves as ceil(n / 16) transfers, all but
    // the last of 16 words; only in runs without replay or reset
    bit shape_check;
    int shape_bursts[Directions][AZD_PKT_CHANNELS][$];
    int shape_left[Directions][AZD_PKT_CHANNELS];

    // axi tunnel: memory behind each completer as the requester wrote it, bytes of unknown outcome, the
    // transactions not yet completed and the requests each completer still has to issue
    bit [7:0] far_memory[Directions][longint unsigned];
    bit far_unknown[Directions][longint unsigned];
    azd_axi_txn axi_active[Directions][$];
    azd_axi_txn cpl_writes[Directions][$];
    azd_axi_txn cpl_reads[Directions][$];
    bit axi_event_open[Directions];
    bit axi_event_effective[Directions];
    int unsigned axi_next_tag;
    longint unsigned axi_done[Directions][2];
    longint unsigned axi_slverr[Directions];
    longint unsigned axi_exokay[Directions];
    longint unsigned axi_decerr[Directions];
    longint unsigned axi_abandoned[Directions];
    longint unsigned cpl_seen[Directions];
    longint unsigned cpl_skipped[Directions];

    // doorbell messages accepted on db_tx and not yet delivered on the far db_rx
    azd_db_msg db_expected[Directions][$];
    longint unsigned db_sent[Directions];
    longint unsigned db_delivered[Directions];
    longint unsigned db_lost[Directions];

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
        axi_event_open[d] = 0;
        axi_event_effective[d] = 0;
        axi_done[d][0] = 0;
        axi_done[d][1] = 0;
        axi_slverr[d] = 0;
        axi_exokay[d] = 0;
        axi_decerr[d] = 0;
        axi_abandoned[d] = 0;
        cpl_seen[d] = 0;
        cpl_skipped[d] = 0;
        db_sent[d] = 0;
        db_delivered[d] = 0;
        db_lost[d] = 0;
      end
      axi_next_tag = 1;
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
      if (flagged && log_flagged) flagged_log[dir].push_back(got);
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
      axi_final_check();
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
      axi_report();
    endfunction

    // axi tunnel: a transaction is registered when the test creates it
    function void axi_register(azd_axi_txn t);
      t.tag = axi_next_tag++;
      if (axi_event_open[t.dir]) begin
        t.slverr_allowed = 1;
        t.lossable = 1;
        if (t.write) axi_mark_unknown(t);
      end
      if (axi_event_effective[t.dir]) begin
        t.slverr_required = 1;
        t.never_sent = 1;
      end
      axi_active[t.dir].push_back(t);
    endfunction

    // accepted on s_axi: the far completer must now issue it in this order
    function void axi_accepted(azd_axi_txn t, longint unsigned now);
      t.accepted_cycle = now;
      if (t.write) cpl_writes[t.dir].push_back(t);
      else cpl_reads[t.dir].push_back(t);
    endfunction

    function void axi_mark_unknown(azd_axi_txn t);
      longint unsigned base;
      int lo;
      int hi;
      for (int n = 0; n < t.beats; n++) begin
        axi_beat_lanes(t, n, base, lo, hi);
        for (int i = lo; i <= hi; i++) far_unknown[t.dir][base+i] = 1;
      end
    endfunction

    // an injected event (peer reset, link failure) may end every outstanding and every new transaction of
    // requester dir with SLVERR; writes among them may or may not have been executed
    function void axi_event_start(int dir);
      axi_event_open[dir] = 1;
      foreach (axi_active[dir][i]) begin
        axi_active[dir][i].slverr_allowed = 1;
        axi_active[dir][i].lossable = 1;
        if (axi_active[dir][i].write) axi_mark_unknown(axi_active[dir][i]);
      end
    endfunction

    // the event has taken effect: every further response beat of those transactions is SLVERR, and new ones
    // are answered with SLVERR without being sent
    function void axi_event_effect(int dir);
      axi_event_effective[dir] = 1;
      foreach (axi_active[dir][i])
      if (axi_active[dir][i].slverr_allowed) axi_active[dir][i].slverr_required = 1;
    endfunction

    // the read beat of t that was presented on s_axi when the event took effect may still leave live
    function void axi_event_presented(azd_axi_txn t);
      t.live_left = 1;
    endfunction

    function void axi_event_end(int dir);
      axi_event_open[dir] = 0;
      axi_event_effective[dir] = 0;
    endfunction

    // the requester's own core was reset: its transactions are gone, and the completer may or may not see them
    function void axi_requester_reset(int dir);
      foreach (axi_active[dir][i]) begin
        axi_active[dir][i].abandoned = 1;
        axi_active[dir][i].lossable  = 1;
        if (axi_active[dir][i].write) axi_mark_unknown(axi_active[dir][i]);
        axi_abandoned[dir]++;
      end
      axi_active[dir].delete();
    endfunction

    function void axi_retire(azd_axi_txn t, longint unsigned now);
      t.completed = 1;
      t.completed_cycle = now;
      foreach (axi_active[t.dir][i])
      if (axi_active[t.dir][i] == t) begin
        axi_active[t.dir].delete(i);
        break;
      end
    endfunction

    function string axi_describe(azd_axi_txn t);
      return $sformatf(
          "%s tag %0d id %0d addr %h len %0d size %0d burst %0d lock %0d",
          t.write ? "write" : "read",
          t.tag,
          t.id,
          t.addr,
          t.beats - 1,
          t.size,
          t.burst,
          t.lock
      );
    endfunction

    // a response beat on s_axi, checked against the memory's answer or the SLVERR the events allow
    function bit axi_resp_ok(azd_axi_txn t, bit [1:0] resp, string where);
      bit live_allowed;
      live_allowed = t.live_left > 0;
      if (live_allowed) t.live_left--;
      if (resp == AxiSlvErr && t.slverr_allowed) begin
        if (t.done_beats == 0 && axi_memory_resp(t) != AxiSlvErr) axi_slverr[t.dir]++;
        return 1;
      end
      if (t.slverr_required && !live_allowed) begin
        fail($sformatf(
             "dir %0d %s: %s %0d after the event took effect, expected SLVERR",
             t.dir,
             axi_describe(
                 t
             ),
             where,
             resp
             ));
        return 0;
      end
      if (resp != axi_memory_resp(t)) begin
        fail($sformatf(
             "dir %0d %s: %s %0d, expected %0d",
             t.dir,
             axi_describe(
                 t
             ),
             where,
             resp,
             axi_memory_resp(
                 t
             )
             ));
        return 0;
      end
      return 1;
    endfunction

    function void axi_write_response(azd_axi_txn t, bit [1:0] resp, longint unsigned now);
      longint unsigned base;
      int lo;
      int hi;
      cycle = now;
      if (t.w_sent != t.beats)
        fail($sformatf(
             "dir %0d %s: write response after %0d of %0d data beats",
             t.dir,
             axi_describe(
                 t
             ),
             t.w_sent,
             t.beats
             ));
      if (axi_resp_ok(t, resp, "BRESP") && (resp == AxiOkay || resp == AxiExOkay)) begin
        if (resp == AxiExOkay) axi_exokay[t.dir]++;
        for (int n = 0; n < t.beats; n++) begin
          axi_beat_lanes(t, n, base, lo, hi);
          for (int i = lo; i <= hi; i++)
          if (t.strb[n][i]) begin
            far_memory[t.dir][base+i] = t.data[n][8*i+:8];
            if (!t.lossable && far_unknown[t.dir].exists(base + i))
              far_unknown[t.dir].delete(base + i);
          end
        end
      end
      if (resp == AxiDecErr) axi_decerr[t.dir]++;
      t.done_beats = 1;
      axi_done[t.dir][1]++;
      axi_retire(t, now);
    endfunction

    // one read beat; the bytes of the beat's lanes must equal the memory unless their outcome is unknown
    function void axi_read_beat(azd_axi_txn t, bit [AZD_AXI_DATA_W-1:0] data, bit [1:0] resp,
                                bit last, longint unsigned now);
      longint unsigned base;
      int lo;
      int hi;
      bit [7:0] expected;
      cycle = now;
      if (last != (t.done_beats == t.beats - 1))
        fail($sformatf(
             "dir %0d %s: RLAST %0d on beat %0d", t.dir, axi_describe(t), last, t.done_beats));
      if (axi_resp_ok(t, resp, "RRESP")) begin
        axi_beat_lanes(t, t.done_beats, base, lo, hi);
        if (resp == AxiSlvErr) begin
          if (data != '0)
            fail($sformatf(
                 "dir %0d %s: SLVERR beat %0d with nonzero RDATA",
                 t.dir,
                 axi_describe(
                     t
                 ),
                 t.done_beats
                 ));
        end else if (resp == AxiOkay || resp == AxiExOkay) begin
          for (int i = lo; i <= hi; i++) begin
            if (far_unknown[t.dir].exists(base + i)) continue;
            expected = far_memory[t.dir].exists(base + i) ? far_memory[t.dir][base+i] : 8'h00;
            if (data[8*i+:8] != expected) begin
              fail($sformatf(
                   "dir %0d %s: beat %0d byte %0d (address %h) is %h, expected %h",
                   t.dir,
                   axi_describe(
                       t
                   ),
                   t.done_beats,
                   i,
                   base + i,
                   data[8*i+:8],
                   expected
                   ));
              break;
            end
          end
        end
      end
      if (resp == AxiExOkay && t.done_beats == 0) axi_exokay[t.dir]++;
      if (resp == AxiDecErr && t.done_beats == 0) axi_decerr[t.dir]++;
      t.done_beats++;
      if (last || t.done_beats == t.beats) begin
        axi_done[t.dir][0]++;
        axi_retire(t, now);
      end
    endfunction

    // a request issued on the far m_axi: the oldest one still to be issued, after requests that an event
    // allows to be dropped; a request that matches none is a duplicate, stale or altered
    function bit axi_same_request(azd_axi_txn t, azd_axi_txn seen);
      return t.id == seen.id && t.addr == seen.addr && t.beats == seen.beats && t.size == seen.size &&
          t.burst == seen.burst && t.lock == seen.lock && t.cache == seen.cache && t.prot == seen.prot &&
          t.qos == seen.qos;
    endfunction

    function azd_axi_txn cpl_request(int dir, azd_axi_txn seen, longint unsigned now);
      azd_axi_txn t;
      int index;
      cycle = now;
      index = -1;
      if (seen.write) begin
        foreach (cpl_writes[dir][i])
        if (axi_same_request(cpl_writes[dir][i], seen)) begin
          index = i;
          break;
        end
      end else
        foreach (cpl_reads[dir][i])
        if (axi_same_request(cpl_reads[dir][i], seen)) begin
          index = i;
          break;
        end
      if (index < 0) begin
        fail($sformatf(
             "dir %0d completer issued %s, which no requester sent or which was already issued",
             dir,
             axi_describe(
                 seen
             )
             ));
        return null;
      end
      for (int i = 0; i < index; i++) begin
        t = seen.write ? cpl_writes[dir].pop_front() : cpl_reads[dir].pop_front();
        if (!t.lossable)
          fail($sformatf(
               "dir %0d completer issued %s before %s, which was accepted first",
               dir,
               axi_describe(
                   seen
               ),
               axi_describe(
                   t
               )
               ));
        cpl_skipped[dir]++;
      end
      t = seen.write ? cpl_writes[dir].pop_front() : cpl_reads[dir].pop_front();
      if (t.never_sent)
        fail($sformatf(
             "dir %0d completer issued %s, accepted while the link had failed", dir, axi_describe(t)
             ));
      cpl_seen[dir]++;
      t.cpl_issued = 1;
      return t;
    endfunction

    // one write beat on the far m_axi; after a reset of its requester the missing beats come with WSTRB zero
    function void cpl_write_beat(azd_axi_txn t, int beat, bit [AZD_AXI_DATA_W-1:0] data,
                                 bit [AZD_AXI_STRB_W-1:0] strb, bit last, longint unsigned now);
      cycle = now;
      if (last != (beat == t.beats - 1))
        fail($sformatf(
             "dir %0d completer %s: WLAST %0d on beat %0d", t.dir, axi_describe(t), last, beat));
      if (beat >= t.beats) return;
      if (t.lossable && strb == '0) return;
      if (strb != t.strb[beat])
        fail($sformatf(
             "dir %0d completer %s: beat %0d WSTRB %h, sent %h",
             t.dir,
             axi_describe(
                 t
             ),
             beat,
             strb,
             t.strb[beat]
             ));
      else
        for (int i = 0; i < AZD_AXI_STRB_W; i++)
        if (strb[i] && data[8*i+:8] != t.data[beat][8*i+:8]) begin
          fail($sformatf(
               "dir %0d completer %s: beat %0d byte %0d is %h, sent %h",
               t.dir,
               axi_describe(
                   t
               ),
               beat,
               i,
               data[8*i+:8],
               t.data[beat][8*i+:8]
               ));
          break;
        end
    endfunction

    function int axi_outstanding(int dir);
      return axi_active[dir].size();
    endfunction

    // a memory behind a completer against what its requester wrote
    function void axi_memory_check(int dir, ref bit [7:0] memory[longint unsigned]);
      int reported;
      reported = 0;
      foreach (memory[address])
      if (!far_unknown[dir].exists(
              address
          ) && reported < 4 && (!far_memory[dir].exists(
              address
          ) || far_memory[dir][address] != memory[address])) begin
        fail($sformatf(
             "dir %0d completer memory at %h holds %h, expected %h",
             dir,
             address,
             memory[address],
             far_memory[dir].exists(
                 address
             ) ? far_memory[dir][address] : 8'h00
             ));
        reported++;
      end
      foreach (far_memory[dir][address])
      if (!far_unknown[dir].exists(address) && !memory.exists(address) && reported < 4) begin
        fail($sformatf(
             "dir %0d completer memory at %h never written, expected %h",
             dir,
             address,
             far_memory[dir][address]
             ));
        reported++;
      end
    endfunction

    function void axi_final_check();
      for (int d = 0; d < Directions; d++) begin
        foreach (axi_active[d][i])
        fail($sformatf(
             "dir %0d %s accepted at cycle %0d never completed (%0d response beats)",
             d,
             axi_describe(
                 axi_active[d][i]
             ),
             axi_active[d][i].accepted_cycle,
             axi_active[d][i].done_beats
             ));
        foreach (cpl_writes[d][i])
        if (!cpl_writes[d][i].lossable)
          fail($sformatf(
               "dir %0d %s never issued at the completer", d, axi_describe(cpl_writes[d][i])));
        foreach (cpl_reads[d][i])
        if (!cpl_reads[d][i].lossable)
          fail($sformatf(
               "dir %0d %s never issued at the completer", d, axi_describe(cpl_reads[d][i])));
        foreach (db_expected[d][i])
        if (db_expected[d][i].lossable) db_lost[d]++;
        else
          fail($sformatf(
               "dir %0d doorbell %h accepted at cycle %0d never delivered",
               d,
               db_expected[d][i].data,
               db_expected[d][i].cycle
               ));
        db_expected[d].delete();
      end
    endfunction

    function void axi_report();
      for (int d = 0; d < Directions; d++) begin
        if (axi_done[d][0] + axi_done[d][1] + axi_abandoned[d] + db_sent[d] == 0) continue;
        $display(
            "tunnel dir %0d: %0d writes %0d reads completed, %0d SLVERR, %0d EXOKAY, %0d DECERR, %0d abandoned by a reset, completer issued %0d and dropped %0d; doorbells sent %0d delivered %0d lost %0d",
            d, axi_done[d][1], axi_done[d][0], axi_slverr[d], axi_exokay[d], axi_decerr[d],
            axi_abandoned[d], cpl_seen[d], cpl_skipped[d], db_sent[d], db_delivered[d], db_lost[d]);
      end
    endfunction

    // doorbell messages
    function void db_send(int dir, bit [AZD_DB_W-1:0] data, longint unsigned now);
      azd_db_msg message;
      message = new();
      message.data = data;
      message.cycle = now;
      message.lossable = 0;
      db_expected[dir].push_back(message);
      db_sent[dir]++;
    endfunction

    // a peer reset loses the messages in flight either way
    function void db_loss(int dir);
      foreach (db_expected[dir][i]) db_expected[dir][i].lossable = 1;
    endfunction

    function void db_deliver(int dir, bit [AZD_DB_W-1:0] data, longint unsigned now);
      cycle = now;
      while (db_expected[dir].size() > 0 && db_expected[dir][0].data != data && db_expected[dir][0].lossable) begin
        void'(db_expected[dir].pop_front());
        db_lost[dir]++;
      end
      if (db_expected[dir].size() == 0) begin
        fail($sformatf("dir %0d doorbell %h delivered with none expected", dir, data));
        return;
      end
      if (db_expected[dir][0].data != data) begin
        fail($sformatf(
             "dir %0d doorbell %h delivered, expected %h accepted at cycle %0d",
             dir,
             data,
             db_expected[dir][0].data,
             db_expected[dir][0].cycle
             ));
        return;
      end
      void'(db_expected[dir].pop_front());
      db_delivered[dir]++;
    endfunction
  endclass

  azd_ref_model refm;

endpackage
