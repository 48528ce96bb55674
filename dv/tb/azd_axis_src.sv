module azd_axis_src
  import azd_tb_pkg::*;
  import azd_ref_pkg::*;
#(
    parameter int DIR = 0,
    parameter int SLICE = 0,
    parameter string NAME = "axis_src"
) (
    input logic clk,
    input logic dut_rst_n,
    output logic tvalid,
    input logic tready,
    output logic [AZD_AXIS_DATA_W-1:0] tdata,
    output logic [AZD_AXIS_KEEP_W-1:0] tkeep,
    output logic tlast,
    output logic [AZD_TDEST_W-1:0] tdest,
    input logic [AZD_SLICE_CHANNELS-1:0] chan_space
);

  localparam int MaxBytes = AZD_AXIS_KEEP_W;

  // configuration
  bit enable;
  bit respect_space;
  bit interleave;
  bit random_sizes;
  bit check_space;
  int gap_permille;

  azd_pkt pending[AZD_SLICE_CHANNELS][$];
  int offset[AZD_SLICE_CHANNELS];
  int current;
  int current_bytes;
  longint unsigned cycle;
  longint unsigned transfers;
  longint unsigned accepted_bytes;
  longint unsigned packets_done;
  longint unsigned stall_cycles;
  int errors;

  initial begin
    enable = 1;
    respect_space = 1;
    interleave = 1;
    random_sizes = 0;
    check_space = !$test$plusargs("no_space_check");
    gap_permille = 0;
    current = -1;
    current_bytes = 0;
    cycle = 0;
    transfers = 0;
    accepted_bytes = 0;
    packets_done = 0;
    stall_cycles = 0;
    errors = 0;
    for (int c = 0; c < AZD_SLICE_CHANNELS; c++) offset[c] = 0;
    tvalid = 0;
    tdata  = '0;
    tkeep  = '0;
    tlast  = 0;
    tdest  = '0;
  end

  function automatic void push(azd_pkt packet);
    if (packet.channel % 2 != SLICE)
      $fatal(1, "TEST FAILED: %s: channel %0d is not on slice %0d", NAME, packet.channel, SLICE);
    pending[packet.channel/2].push_back(packet);
  endfunction

  function automatic int queued();
    int total = 0;
    for (int c = 0; c < AZD_SLICE_CHANNELS; c++) total += pending[c].size();
    return total;
  endfunction

  function automatic int queued_channel(int local_channel);
    return pending[local_channel].size();
  endfunction

  // packets cut short by a reset of the port are abandoned; the scoreboard already treats them as lossable
  function automatic void abandon_partial();
    for (int c = 0; c < AZD_SLICE_CHANNELS; c++)
    if (offset[c] != 0) begin
      void'(pending[c].pop_front());
      offset[c] = 0;
    end
    current = -1;
  endfunction

  // a transfer held valid across the end of reset must be accepted exactly once
  function automatic void keep_presented();
    if (tvalid && current >= 0 && offset[current] == 0) pending[current][0].lossable = 0;
  endfunction

  function automatic int pick_channel();
    int candidates[$];
    if (current >= 0 && (!interleave || $urandom_range(
            3
        ) != 0) && pending[current].size() != 0 &&
            (!respect_space || chan_space[current] || !interleave))
      return current;
    for (int c = 0; c < AZD_SLICE_CHANNELS; c++)
    if (pending[c].size() != 0 && (!respect_space || chan_space[c]) && (interleave || current < 0 || c == current))
      candidates.push_back(c);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic void drive(int local_channel);
    azd_pkt packet;
    int left;
    int bytes;
    bit last;
    packet = pending[local_channel][0];
    if (!packet.registered) begin
      refm.send(DIR, packet, cycle);
      packet.registered = 1;
    end
    left = packet.data.size() - offset[local_channel];
    if (left <= MaxBytes && (!random_sizes || $urandom_range(3) != 0)) begin
      bytes = left;
      last  = 1;
    end else begin
      bytes = random_sizes ? 8 * (1 + $urandom_range(15)) : MaxBytes;
      if (bytes >= left) bytes = 8 * ((left - 1) / 8);
      if (bytes == 0) begin
        bytes = left;
        last  = 1;
      end else last = 0;
    end
    for (int i = 0; i < MaxBytes; i++)
    tdata[8*i+:8] <= i < bytes ? packet.data[offset[local_channel]+i] : 8'($urandom);
    tkeep  <= (MaxBytes)'((129'd1 << bytes) - 1);
    tlast  <= last;
    tdest  <= AZD_TDEST_W'(local_channel);
    tvalid <= 1;
    current = local_channel;
    current_bytes = bytes;
  endfunction

  always @(posedge clk) begin
    int channel;
    bit accepted;
    azd_pkt packet;
    cycle++;
    accepted = tvalid && tready && dut_rst_n;
    if (!dut_rst_n && tvalid && tready) begin
      errors++;
      tb_error($sformatf("%s cycle %0d: transfer accepted while the port is in reset", NAME, cycle
               ));
    end
    if (check_space && dut_rst_n && tvalid && !tready && chan_space[tdest]) begin
      errors++;
      tb_error($sformatf("%s cycle %0d: TREADY low while chan_space[%0d] is 1", NAME, cycle, tdest));
    end
    if (accepted) begin
      packet = pending[current][0];
      offset[current] += current_bytes;
      transfers++;
      accepted_bytes += current_bytes;
      if (offset[current] >= packet.data.size()) begin
        void'(pending[current].pop_front());
        offset[current] = 0;
        packets_done++;
        current = -1;
      end
    end else if (tvalid && dut_rst_n) begin
      stall_cycles++;
    end
    if (!dut_rst_n) abandon_partial();
    if (!tvalid || accepted || !dut_rst_n) begin
      channel = -1;
      if (enable && $urandom_range(999) >= gap_permille) channel = pick_channel();
      if (channel >= 0) drive(channel);
      else tvalid <= 0;
    end
  end

endmodule
