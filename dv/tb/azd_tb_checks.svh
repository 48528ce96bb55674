// internal signals of each side: pool occupancy, scheduler XON, packer output beat
logic [AZD_POOL_ROW_W:0] pool_used[2][AZD_SLICES];
logic [AZD_CHANNELS-1:0] sched_xon[2];
logic pk_valid[2];
logic [AZD_BEAT_W-1:0] pk_data[2];
logic [AZD_BEAT_WORDS-1:0] pk_ctrl[2];
// flow-control loop and retry window, read by the link measurement tests; the numbering and
// acknowledge signals stay zero in C2C
logic [AZD_SLICES-1:0] fc_pool_off[2];
logic beat_numbered[2];
logic [AZD_SEQ_W-1:0] beat_seq[2];
logic [AZD_SEQ_W-1:0] commit_seq[2];
logic [AZD_SEQ_W-1:0] tx_acked[2];
logic [AZD_SEQ_W-1:0] tx_next[2];
logic [AZD_POOL_ROW_W:0] pool_xoff[2];
logic [7:0] unack_limit[2];
// the retry transmitter would send a new beat but its window of unacknowledged beats is full
logic window_full[2];
// state of the retry receiver, zero in C2C
logic [1:0] rx_retry_state[2];
// the C2C file list sets the define, since Verilator resolves hierarchical names in unbuilt branches too;
// a netlist in place of the top has none of these signals
`ifdef AZD_TB_PORTS_ONLY
`include "azd_tb_paths_ports.svh"
`elsif AZD_TB_C2C
`include "azd_tb_paths_c2c.svh"
`else
`include "azd_tb_paths.svh"
`endif

azd_beat_dec #(
    .CHECK_FIELDS(0),
    .STRICT(1),
    .NAME("packer a")
) dec_pk_a (
    .clk(clk),
    .restart_in(!side_a.dut_active),
    .valid(pk_valid[0] && side_a.dut_active),
    .data(pk_data[0]),
    .ctrl(pk_ctrl[0])
);

azd_beat_dec #(
    .CHECK_FIELDS(0),
    .STRICT(1),
    .NAME("packer b")
) dec_pk_b (
    .clk(clk),
    .restart_in(!side_b.dut_active),
    .valid(pk_valid[1] && side_b.dut_active),
    .data(pk_data[1]),
    .ctrl(pk_ctrl[1])
);

int check_errors = 0;
int pool_max[2][AZD_SLICES];
int xoff_bound_words = AZD_BEAT_WORDS * 8;
longint unsigned xoff_start[2][AZD_CHANNELS];
bit xoff_seen[2][AZD_CHANNELS];
bit xoff_pending[2][AZD_CHANNELS];
bit xoff_closing[2][AZD_CHANNELS];
longint unsigned xoff_events[2];
longint unsigned xoff_max_words[2];
longint unsigned watchdog_cycles = 200000;

function automatic void check_fail(string what);
  check_errors++;
  tb_error($sformatf("checker cycle %0d: %s", cycle, what));
endfunction

// the packer output carries placeholders, so its bursts are checked against the sizing rule as well
initial begin
  dec_pk_a.split_check = !$test$plusargs("no_split_check");
  dec_pk_b.split_check = !$test$plusargs("no_split_check");
  for (int s = 0; s < 2; s++) begin
    xoff_events[s] = 0;
    xoff_max_words[s] = 0;
    for (int p = 0; p < AZD_SLICES; p++) pool_max[s][p] = 0;
    for (int c = 0; c < AZD_CHANNELS; c++) begin
      xoff_start[s][c] = 0;
      xoff_seen[s][c]  = 0;
    end
  end
end

function automatic longint unsigned packer_words(int side, int channel);
  return side == 0 ? dec_pk_a.ch_words[channel] : dec_pk_b.ch_words[channel];
endfunction

function automatic bit side_active(int side);
  return side == 0 ? side_a.dut_active : side_b.dut_active;
endfunction

// no pool above its rows; after the scheduler samples XOFF at most the bound of further words leave the
// packer, up to and including the beat of the edge that samples XON again. Checked at the falling edge,
// where fc_xon holds the value the next rising edge samples and the packer count holds every beat consumed
// up to the last rising edge.
always @(negedge clk) begin
  longint unsigned words;
  if (cycle > watchdog_cycles) begin
    $display("TEST FAILED: watchdog, %0d cycles", cycle);
    $fatal(1, "TEST FAILED: watchdog");
  end
  if (InternalConnected) begin
    for (int s = 0; s < 2; s++) begin
      if (!side_active(s)) begin
        for (int c = 0; c < AZD_CHANNELS; c++) begin
          xoff_seen[s][c] = 0;
          xoff_pending[s][c] = 0;
          xoff_closing[s][c] = 0;
        end
        continue;
      end
      for (int p = 0; p < AZD_SLICES; p++) begin
        if (int'(pool_used[s][p]) > pool_max[s][p]) pool_max[s][p] = int'(pool_used[s][p]);
        if (pool_used[s][p] > AZD_POOL_ROWS)
          check_fail(
              $sformatf(
              "side %0d pool %0d holds %0d rows of %0d", s, p, pool_used[s][p], AZD_POOL_ROWS));
      end
      for (int c = 0; c < AZD_CHANNELS; c++) begin
        if (xoff_closing[s][c] || (xoff_seen[s][c] && !xoff_pending[s][c])) begin
          words = packer_words(s, c) - xoff_start[s][c];
          if (words > xoff_max_words[s]) xoff_max_words[s] = words;
          if (words > xoff_bound_words) begin
            check_fail($sformatf(
                       "side %0d channel %0d: %0d words left the packer after XOFF, bound %0d",
                       s,
                       c,
                       words,
                       xoff_bound_words
                       ));
            xoff_start[s][c] = packer_words(s, c);
          end
          xoff_closing[s][c] = 0;
        end
        if (xoff_pending[s][c]) begin
          xoff_pending[s][c] = 0;
          xoff_start[s][c]   = packer_words(s, c);
        end
        if (xoff_seen[s][c] && sched_xon[s][c]) begin
          xoff_seen[s][c] = 0;
          xoff_closing[s][c] = 1;
        end else if (!xoff_seen[s][c] && !sched_xon[s][c]) begin
          xoff_seen[s][c] = 1;
          xoff_pending[s][c] = 1;
          xoff_events[s]++;
        end
      end
    end
  end
end
