module azd_oob_model
  import azd_tb_pkg::*;
#(
    parameter string NAME = "oob"
) (
    input logic clk,
    input logic fc_rst_n_a,
    input logic fc_rst_n_b,
    output logic fc_clk_a,
    output logic fc_clk_b,
    input logic tx_clk_a,
    input logic tx_data_a,
    input logic tx_sync_a,
    input logic tx_clk_b,
    input logic tx_data_b,
    input logic tx_sync_b,
    output logic rx_clk_a,
    output logic rx_data_a,
    output logic rx_sync_a,
    output logic rx_clk_b,
    output logic rx_data_b,
    output logic rx_sync_b
);

  // 90 MHz in picoseconds; a round is 34 periods of two half-bits
  localparam real NominalPeriod = 11111.0;
  localparam int RoundBits = 2 * (AZD_OOB_CAL_ENTRIES / 2 + 2);
  localparam int CrcBit0 = AZD_OOB_CAL_ENTRIES;
  // pins reach the far receiver this long after the FC_CLK edge that launched them
  localparam int LaunchDelay = 300;

  // link 0 carries side a's calendar to side b, link 1 side b's calendar to side a
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // clock configuration, per side
  int offset_ppm[2];
  int drift_ppm;
  int drift_fc_cycles;
  int phase_ps[2];
  longint unsigned fc_edges[2];
  longint unsigned fc_tx_edges[2];
  int errors;

  // faults, per link; a position is a half-bit of a round, 2 * period + half
  int corrupt_pending[2];
  int corrupt_position[2];
  bit corrupt_armed[2];
  int drop_pending[2];
  bit drop_armed[2];
  logic flip0 = 0, flip1 = 0, drop0 = 0, drop1 = 0;
  longint unsigned corrupted_rounds[2];
  longint unsigned dropped_syncs[2];

  // receivers written from the pin rules: decoders 0 and 1 read the pins as sent, 2 and 3 as delivered
  bit in_round[4];
  int period[4];
  bit first_data[4];
  bit first_sync[4];
  bit [AZD_OOB_CAL_ENTRIES-1:0] entries[4];
  bit [3:0] crc_bits[4];
  longint unsigned round_start[4];

  // delivered rounds and failures, in core cycles at the FC_CLK rising edge that ends them
  longint unsigned good_rounds[2];
  longint unsigned bad_rounds[2];
  longint unsigned format_errors[2];
  longint unsigned sent_rounds[2];
  longint unsigned last_good_end[2];
  longint unsigned last_good_start[2];
  longint unsigned last_bad_end[2];
  bit [AZD_OOB_CAL_ENTRIES-1:0] good_cal[2];
  bit [AZD_OOB_CAL_ENTRIES-1:0] sent_cal[2];
  longint unsigned sent_end[2];

  // own generator, so the clocks do not depend on the order in which tests draw random numbers
  int unsigned lcg;
  function automatic int unsigned draw(int unsigned range);
    lcg = lcg * 32'd1664525 + 32'd1013904223;
    return (lcg >> 8) % range;
  endfunction

  function automatic bit [3:0] crc4(bit [AZD_OOB_CAL_ENTRIES-1:0] entries);
    bit [3:0] crc;
    bit feedback;
    crc = 4'hF;
    for (int c = 0; c < AZD_OOB_CAL_ENTRIES; c++) begin
      feedback = crc[3] ^ entries[c];
      crc = {crc[2:0], 1'b0};
      if (feedback) crc = crc ^ 4'b0011;
    end
    return crc;
  endfunction

  function automatic void fail(string what);
    errors++;
    tb_error($sformatf("%s cycle %0d: %s", NAME, cycle, what));
  endfunction

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    lcg = 32'h9E37_79B9 ^ seed;
    errors = 0;
    offset_ppm[0] = int'(draw(1001)) - 500;
    offset_ppm[1] = int'(draw(4001)) - 2000;
    drift_ppm = 300;
    drift_fc_cycles = 4000;
    void'($value$plusargs("fc_ppm_a=%d", offset_ppm[0]));
    void'($value$plusargs("fc_ppm_b=%d", offset_ppm[1]));
    void'($value$plusargs("fc_drift_ppm=%d", drift_ppm));
    phase_ps[0] = int'(draw(11111));
    phase_ps[1] = int'(draw(11111));
    for (int l = 0; l < 2; l++) begin
      fc_edges[l] = 0;
      fc_tx_edges[l] = 0;
      corrupt_pending[l] = 0;
      corrupt_position[l] = 0;
      corrupt_armed[l] = 0;
      drop_pending[l] = 0;
      drop_armed[l] = 0;
      corrupted_rounds[l] = 0;
      dropped_syncs[l] = 0;
      good_rounds[l] = 0;
      bad_rounds[l] = 0;
      format_errors[l] = 0;
      sent_rounds[l] = 0;
      last_good_end[l] = 0;
      last_good_start[l] = 0;
      last_bad_end[l] = 0;
      good_cal[l] = '0;
      sent_cal[l] = '0;
      sent_end[l] = 0;
    end
    for (int d = 0; d < 4; d++) begin
      in_round[d] = 0;
      period[d] = 0;
      first_data[d] = 0;
      first_sync[d] = 0;
      entries[d] = '0;
      crc_bits[d] = '0;
      round_start[d] = 0;
    end

    // worked examples of the link format
    if (crc4('0) != 4'h2 || crc4({32'h0, 32'hFFFF_FFFF}) != 4'h5 || crc4('1) != 4'h0)
      $fatal(1, "TEST FAILED: %s: CRC4 reference misses the worked examples", NAME);
    $display(
        "%s: fc_clk a %0d ppm, b %0d ppm from 90 MHz, drift +/-%0d ppm over %0d periods, phase a %0d ps b %0d ps",
        NAME, offset_ppm[0], offset_ppm[1], drift_ppm, drift_fc_cycles, phase_ps[0], phase_ps[1]);
  end

  // each fc_clk runs at its own offset with a triangular drift and a random phase against the core clock
  function automatic real half_period(int side, longint unsigned edges);
    longint unsigned position;
    real drift;
    position = (edges / 2) % longint'(2 * drift_fc_cycles);
    drift = position < drift_fc_cycles ? real'(position) : real'(2 * drift_fc_cycles - position);
    drift = real'(drift_ppm) * (2.0 * drift / real'(drift_fc_cycles) - 1.0);
    return NominalPeriod / 2.0 * (1.0 + (real'(offset_ppm[side]) + drift) * 1.0e-6);
  endfunction

  task automatic run_clock(int side);
    real edge_time;
    longint unsigned wait_ps;
    edge_time = real'(phase_ps[side]) + 1.0;
    forever begin
      edge_time += half_period(side, fc_edges[side]);
      wait_ps = longint'(edge_time) - $time;
      #(wait_ps);
      if (side == 0) fc_clk_a = ~fc_clk_a;
      else fc_clk_b = ~fc_clk_b;
      fc_edges[side]++;
    end
  endtask

  initial begin
    fc_clk_a = 0;
    fc_clk_b = 0;
    #2;
    fork
      run_clock(0);
      run_clock(1);
    join_none
  end

  // reference transmitter in place of side a's pins, for the bench self-test
  bit gen_active = 0;
  bit [AZD_OOB_CAL_ENTRIES-1:0] gen_cal = '0;
  bit [AZD_OOB_CAL_ENTRIES-1:0] gen_round;
  logic gen_data = 0;
  logic gen_sync = 0;
  int gen_half = 0;
  always @(fc_clk_a)
    if (!gen_active) gen_half = 0;
    else if (gen_half != 0 || fc_clk_a) begin
      if (gen_half == 0) gen_round = gen_cal;
      if (gen_half < AZD_OOB_CAL_ENTRIES) gen_data <= gen_round[gen_half];
      else gen_data <= crc4(gen_round) >> (RoundBits - 1 - gen_half);
      gen_sync <= gen_half < 2;
      gen_half = (gen_half + 1) % RoundBits;
    end
  logic pin_clk0, pin_data0, pin_sync0;
  assign pin_clk0  = gen_active ? fc_clk_a : tx_clk_a;
  assign pin_data0 = gen_active ? gen_data : tx_data_a;
  assign pin_sync0 = gen_active ? gen_sync : tx_sync_a;

  // FC_CLK follows fc_clk at all times, reset or not
  always @(tx_clk_a) fc_tx_edges[0]++;
  always @(tx_clk_b) fc_tx_edges[1]++;
  always @(fc_clk_a)
    if (!gen_active && fc_edges[0] > 4 && (fc_edges[0] > fc_tx_edges[0] + 2 || fc_tx_edges[0] > fc_edges[0] + 2))
      fail($sformatf("side a FC_CLK made %0d edges against %0d of fc_clk", fc_tx_edges[0], fc_edges[0]));
  always @(fc_clk_b)
    if (fc_edges[1] > 4 && (fc_edges[1] > fc_tx_edges[1] + 2 || fc_tx_edges[1] > fc_edges[1] + 2))
      fail($sformatf("side b FC_CLK made %0d edges against %0d of fc_clk", fc_tx_edges[1], fc_edges[1]));

  // pins as sent, and as delivered with the faults applied
  logic raw_data0, raw_sync0, raw_data1, raw_sync1;
  always @(pin_data0) raw_data0 <= #(LaunchDelay) pin_data0;
  always @(pin_sync0) raw_sync0 <= #(LaunchDelay) pin_sync0;
  always @(tx_data_b) raw_data1 <= #(LaunchDelay) tx_data_b;
  always @(tx_sync_b) raw_sync1 <= #(LaunchDelay) tx_sync_b;
  always @(pin_data0 or flip0) rx_data_b <= #(LaunchDelay) pin_data0 ^ flip0;
  always @(pin_sync0 or drop0) rx_sync_b <= #(LaunchDelay) pin_sync0 & ~drop0;
  always @(tx_data_b or flip1) rx_data_a <= #(LaunchDelay) tx_data_b ^ flip1;
  always @(tx_sync_b or drop1) rx_sync_a <= #(LaunchDelay) tx_sync_b & ~drop1;
  assign rx_clk_b = pin_clk0;
  assign rx_clk_a = tx_clk_b;

  // test controls

  // flip one half-bit of the next whole round, an entry or a CRC bit; position -1 picks one at random
  function automatic void corrupt_round(int link, int position);
    corrupt_pending[link]++;
    corrupt_position[link] = position < 0 ? int'(draw(RoundBits)) : position;
  endfunction

  // remove FC_SYNC from the next whole round
  function automatic void drop_sync(int link);
    drop_pending[link]++;
  endfunction

  function automatic bit idle(int link);
    return corrupt_pending[link] == 0 && !corrupt_armed[link] && drop_pending[link] == 0 && !drop_armed[link];
  endfunction

  // decoding

  function automatic void failure(int decoder, bit sender_active, string what);
    int link;
    link = decoder % 2;
    if (decoder < 2) begin
      if (sender_active) begin
        format_errors[link]++;
        fail($sformatf("side %s FC pins: %s", link == 0 ? "a" : "b", what));
      end
    end else begin
      bad_rounds[link]++;
      last_bad_end[link] = cycle;
    end
  endfunction

  function automatic void round_done(int decoder);
    int link;
    bit good;
    link = decoder % 2;
    good = crc_bits[decoder] == crc4(entries[decoder]);
    if (decoder < 2) begin
      if (!good)
        fail($sformatf(
             "side %s sent CRC4 %h for entries %h, expected %h",
             link == 0 ? "a" : "b",
             crc_bits[decoder],
             entries[decoder],
             crc4(
                 entries[decoder]
             )
             ));
      if (!good) format_errors[link]++;
      sent_rounds[link]++;
      sent_cal[link] = entries[decoder];
      sent_end[link] = cycle;
      return;
    end
    if (good) begin
      good_rounds[link]++;
      good_cal[link] = entries[decoder];
      last_good_end[link] = cycle;
      last_good_start[link] = round_start[decoder];
    end else begin
      bad_rounds[link]++;
      last_bad_end[link] = cycle;
    end
  endfunction

  function automatic void store(int decoder, int index, bit first, bit second);
    if (index < AZD_OOB_CAL_ENTRIES / 2) begin
      entries[decoder][2*index] = first;
      entries[decoder][2*index+1] = second;
    end else begin
      crc_bits[decoder][3-2*(index-AZD_OOB_CAL_ENTRIES/2)] = first;
      crc_bits[decoder][2-2*(index-AZD_OOB_CAL_ENTRIES/2)] = second;
    end
  endfunction

  // a falling edge samples the first half of a period, the next rising edge the second half and ends it
  function automatic void sample(int decoder, bit rising, bit data, bit sync, bit sender_active);
    bit both;
    bit one;
    if (decoder < 2 && !sender_active) begin
      in_round[decoder] = 0;
      return;
    end
    if (!rising) begin
      first_data[decoder] = data;
      first_sync[decoder] = sync;
      return;
    end
    both = first_sync[decoder] && sync;
    one  = first_sync[decoder] != sync;
    if (!in_round[decoder]) begin
      if (both) begin
        in_round[decoder] = 1;
        round_start[decoder] = cycle;
        store(decoder, 0, first_data[decoder], data);
        period[decoder] = 1;
      end
      return;
    end
    if (period[decoder] == 0) begin
      if (!both) begin
        failure(decoder, sender_active, one ? "FC_SYNC in one half of period 0" : "FC_SYNC missing");
        in_round[decoder] = 0;
        return;
      end
      round_start[decoder] = cycle;
      store(decoder, 0, first_data[decoder], data);
      period[decoder] = 1;
      return;
    end
    if (both) begin
      failure(decoder, sender_active, $sformatf("FC_SYNC in period %0d", period[decoder]));
      round_start[decoder] = cycle;
      store(decoder, 0, first_data[decoder], data);
      period[decoder] = 1;
      return;
    end
    if (one) begin
      failure(decoder, sender_active, $sformatf("FC_SYNC in one half of period %0d", period[decoder]));
      in_round[decoder] = 0;
      return;
    end
    store(decoder, period[decoder], first_data[decoder], data);
    period[decoder]++;
    if (period[decoder] == RoundBits / 2) begin
      round_done(decoder);
      period[decoder] = 0;
    end
  endfunction

  // faults for the half-bit launched at this edge: at a rising edge the first half of the next period,
  // at a falling edge the second half of the current one
  function automatic void faults(int link, bit rising, output bit flip, output bit drop);
    int next;
    flip = 0;
    drop = 0;
    if (!in_round[link]) return;
    next = rising ? 2 * period[link] : 2 * period[link] + 1;
    if (next == 0) begin
      if (!corrupt_armed[link] && corrupt_pending[link] > 0) begin
        corrupt_pending[link]--;
        corrupt_armed[link] = 1;
      end
      if (!drop_armed[link] && drop_pending[link] > 0) begin
        drop_pending[link]--;
        drop_armed[link] = 1;
        dropped_syncs[link]++;
      end
    end
    if (corrupt_armed[link] && next == corrupt_position[link]) begin
      flip = 1;
      corrupt_armed[link] = 0;
      corrupted_rounds[link]++;
    end
    if (drop_armed[link] && next <= 1) begin
      drop = 1;
      if (next == 1) drop_armed[link] = 0;
    end
  endfunction

  always @(pin_clk0) begin
    bit flip;
    bit drop;
    sample(0, pin_clk0, raw_data0, raw_sync0, fc_rst_n_a || gen_active);
    sample(2, pin_clk0, rx_data_b, rx_sync_b, 1'b1);
    faults(0, pin_clk0, flip, drop);
    flip0 <= flip;
    drop0 <= drop;
  end

  always @(tx_clk_b) begin
    bit flip;
    bit drop;
    sample(1, tx_clk_b, raw_data1, raw_sync1, fc_rst_n_b);
    sample(3, tx_clk_b, rx_data_a, rx_sync_a, 1'b1);
    faults(1, tx_clk_b, flip, drop);
    flip1 <= flip;
    drop1 <= drop;
  end

endmodule
