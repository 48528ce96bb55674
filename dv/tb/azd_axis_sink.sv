module azd_axis_sink
  import azd_tb_pkg::*;
  import azd_ref_pkg::*;
#(
    parameter int DIR = 0,
    parameter int SLICE = 0,
    parameter string NAME = "axis_sink"
) (
    input logic clk,
    input logic dut_rst_n,
    input logic tvalid,
    output logic tready,
    input logic [AZD_AXIS_DATA_W-1:0] tdata,
    input logic [AZD_AXIS_KEEP_W-1:0] tkeep,
    input logic tlast,
    input logic [AZD_TDEST_W-1:0] tdest,
    input logic tuser,
    output logic [AZD_SLICE_CHANNELS-1:0] chan_ready
);

  localparam int MaxBytes = AZD_AXIS_KEEP_W;
  // a burst starts within this many cycles that are not stall cycles after a cycle with chan_ready high
  localparam int StartWindow = 15;

  // configuration
  int ready_permille;
  int chan_off_permille;
  int chan_on_permille;
  bit [AZD_SLICE_CHANNELS-1:0] stall_mask;
  // TREADY from the test when 0 or 1, random when negative
  int ready_force;

  azd_pkt assembly[AZD_SLICE_CHANNELS];
  bit chan_state[AZD_SLICE_CHANNELS];
  int ready_age[AZD_SLICE_CHANNELS];
  longint unsigned ready_fell[AZD_SLICE_CHANNELS];
  bit ready_check;
  int last_channel;
  bit last_ended;
  bit held;
  bit [AZD_AXIS_DATA_W-1:0] held_data;
  bit [AZD_AXIS_KEEP_W-1:0] held_keep;
  bit held_last;
  bit [AZD_TDEST_W-1:0] held_dest;
  bit held_user;
  longint unsigned cycle;
  longint unsigned transfers;
  longint unsigned bytes;
  longint unsigned packets;
  longint unsigned window_bytes;
  longint unsigned cut_by_reset;
  int errors;

  initial begin
    ready_permille = 1000;
    chan_off_permille = 0;
    chan_on_permille = 1000;
    stall_mask = '0;
    ready_force = -1;
    cycle = 0;
    transfers = 0;
    bytes = 0;
    packets = 0;
    window_bytes = 0;
    cut_by_reset = 0;
    errors = 0;
    last_channel = -1;
    ready_check = !$test$plusargs("no_ready_check");
    last_ended = 1;
    held = 0;
    for (int c = 0; c < AZD_SLICE_CHANNELS; c++) begin
      assembly[c] = null;
      chan_state[c] = 1;
      ready_age[c] = 0;
      ready_fell[c] = 0;
    end
    tready = 1;
    chan_ready = '1;
  end

  function automatic void fail(string what);
    errors++;
    tb_error($sformatf("%s cycle %0d: %s", NAME, cycle, what));
  endfunction

  function automatic int keep_bytes(bit [AZD_AXIS_KEEP_W-1:0] keep);
    int n;
    n = $countones(keep);
    if (keep != (MaxBytes)'((129'd1 << n) - 1)) return -1;
    return n;
  endfunction

  // a burst ends with TLAST, with a transfer short of 16 words, or where TDEST changes
  function automatic void burst_start_rule();
    int local_channel;
    local_channel = int'(tdest);
    if ((last_ended || last_channel != local_channel) && ready_age[local_channel] > StartWindow &&
        ready_check)
      fail($sformatf(
           "burst started on channel %0d with chan_ready low since cycle %0d (%0d cycles not stalled)",
           2 * local_channel + SLICE,
           ready_fell[local_channel],
           ready_age[local_channel]
           ));
  endfunction

  function automatic void burst_end_rule(int local_channel, int n);
    last_channel = local_channel;
    last_ended   = tlast || n < MaxBytes;
  endfunction

  function automatic void transfer();
    int n;
    int local_channel;
    int channel;
    n = keep_bytes(tkeep);
    local_channel = int'(tdest);
    channel = 2 * local_channel + SLICE;
    if (n < 0) begin
      fail($sformatf("TKEEP %h not contiguous from byte 0", tkeep));
      return;
    end
    if (n == 0 && !(tlast && tuser)) begin
      fail("empty transfer without TLAST and TUSER");
      return;
    end
    if (!tlast && n % 8 != 0) fail($sformatf("transfer of %0d bytes without TLAST", n));
    if (!tlast && tuser) fail("TUSER set without TLAST");
    burst_end_rule(local_channel, n);
    refm.egress_transfer(DIR, channel, n, tlast, cycle);
    transfers++;
    bytes += n;
    window_bytes += n;
    if (assembly[local_channel] == null) assembly[local_channel] = new(0, channel);
    for (int i = 0; i < n; i++) assembly[local_channel].data.push_back(tdata[8*i+:8]);
    if (tlast) begin
      refm.deliver(DIR, channel, assembly[local_channel], tuser, cycle);
      packets++;
      assembly[local_channel] = null;
    end
  endfunction

  // transfer held stable while TREADY is low
  function automatic void hold_rules();
    if (held && (!tvalid || tdata != held_data || tkeep != held_keep || tlast != held_last ||
                 tdest != held_dest || tuser != held_user))
      fail("transfer changed while TVALID was high and TREADY low");
    held = tvalid && !tready;
    held_data = tdata;
    held_keep = tkeep;
    held_last = tlast;
    held_dest = tdest;
    held_user = tuser;
  endfunction

  always @(posedge clk) begin
    bit next;
    cycle++;
    if (dut_rst_n && tvalid && !held) burst_start_rule();
    // non-stall cycles since the channel's chan_ready was last high
    for (int c = 0; c < AZD_SLICE_CHANNELS; c++) begin
      if (chan_ready[c]) ready_age[c] = 0;
      else begin
        if (ready_age[c] == 0) ready_fell[c] = cycle;
        if (!(tvalid && !tready)) ready_age[c]++;
      end
    end
    if (dut_rst_n) hold_rules();
    else held = 0;
    if (!dut_rst_n) begin
      last_ended = 1;
      if (tvalid && cycle > 1) fail("TVALID high while the port is in reset");
      for (int c = 0; c < AZD_SLICE_CHANNELS; c++)
      if (assembly[c] != null) begin
        cut_by_reset++;
        assembly[c] = null;
      end
    end else if (tvalid && tready) transfer();

    // per-channel ready, a channel that stops keeps counting until it is ready again
    for (int c = 0; c < AZD_SLICE_CHANNELS; c++) begin
      if (stall_mask[c]) next = 0;
      else if (chan_state[c]) next = $urandom_range(999) >= chan_off_permille;
      else next = $urandom_range(999) < chan_on_permille;
      chan_state[c] = next;
      chan_ready[c] <= next;
    end
    next = $urandom_range(999) < ready_permille;
    tready <= ready_force < 0 ? next : ready_force[0];
  end

endmodule
