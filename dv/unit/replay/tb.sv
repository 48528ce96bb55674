// the replay proof environment driven at random, episode by episode, with the
// properties of the proof checked as concurrent assertions
module tb;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int seed = 1;
  int episodes = 200;
  int length = 600;
  int err_pct = 10;
  int drop_pct = 3;
  int guard_pct = 1;
  int adv_pct = 90;
  int pop_pct = 60;
  int mark_pct = 10;
  int calm_max = -1;
  bit spec_timers = 0;
  int unsigned wait_max = 0;
  bit trace = 0;

  logic rst_n;
  logic calm_in;
  logic adv_in;
  logic [5:0] retry_timeout_in;
  logic [6:0] ack_timeout_in;
  logic [3:0] unack_limit_in;
  logic [3:0] pk_ctrl_in;
  logic [3:0] pk_idle_in;
  logic [3:0] pk_mark_in;
  logic fwd_drop_in;
  logic fwd_pop_in;
  logic [3:0] fwd_bad_in;
  logic [3:0] fwd_alter_in;
  logic [7:0] fwd_tag_in;
  logic rev_ack_in;
  logic rev_pop_in;
  logic rev_drop_in;
  logic guard_in;
  logic retrain_in;
  logic freeze_in;
  int retrain_pct = 0;
  int freeze_pct = 0;
  bit freeze_on = 0;
  logic calm_q;
  logic [1:0] dlv1_q;
  logic [1:0] dlv2_q;
  logic order_err_q;
  logic resume_err_q;
  logic beat_err_q;
  logic link_err_q;
  logic t1_sent_q;
  logic t2_sent_q;
  logic [7:0] wait1_q;
  logic retrain_seen_q;

  azd_replay_env #(
      .CM_LAT(3)
  ) u_env (
      `include "azd_replay_env_ports.svh"
  );

  azd_replay_chk u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .dlv1_q(dlv1_q),
      .dlv2_q(dlv2_q),
      .order_err_q(order_err_q),
      .resume_err_q(resume_err_q),
      .beat_err_q(beat_err_q),
      .link_err_q(link_err_q),
      .wait1_q(wait1_q),
      .retrain_seen_q(retrain_seen_q)
  );

  function automatic logic pct(int p);
    return $urandom_range(99) < p;
  endfunction

  // random stimulus, quiet after the episode's calm point
  task automatic drive(bit calm);
    calm_in = calm;
    adv_in  = pct(adv_pct);
    for (int i = 0; i < 4; i++) begin
      pk_ctrl_in[i]   = pct(25);
      pk_mark_in[i]   = pct(mark_pct);
      fwd_bad_in[i]   = pct(err_pct / 4);
      fwd_alter_in[i] = pct(err_pct / 4);
    end
    pk_idle_in = 4'($urandom);
    fwd_drop_in = pct(drop_pct);
    fwd_pop_in = pct(pop_pct);
    fwd_tag_in = 8'($urandom);
    rev_ack_in = pct(50);
    rev_pop_in = pct(pop_pct);
    rev_drop_in = pct(err_pct);
    guard_in = pct(guard_pct);
    retrain_in = pct(retrain_pct);
    if (pct(freeze_pct)) freeze_on = !freeze_on;
    freeze_in = freeze_on;
  endtask

  int unsigned delivered = 0;
  int unsigned replayed = 0;
  int unsigned retrained = 0;
  int unsigned failed = 0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("episodes=%d", episodes));
    void'($value$plusargs("length=%d", length));
    void'($value$plusargs("err_pct=%d", err_pct));
    void'($value$plusargs("drop_pct=%d", drop_pct));
    void'($value$plusargs("guard_pct=%d", guard_pct));
    void'($value$plusargs("adv_pct=%d", adv_pct));
    void'($value$plusargs("calm_max=%d", calm_max));
    void'($value$plusargs("retrain_pct=%d", retrain_pct));
    void'($value$plusargs("freeze_pct=%d", freeze_pct));
    if (calm_max < 0) calm_max = length / 2;
    trace = $test$plusargs("trace");
    spec_timers = $test$plusargs("spec_timers");
    void'($urandom(seed));
    rst_n = 1'b0;
    drive(1'b0);
    for (int e = 0; e < episodes; e++) begin
      int calm_at;
      bit replay_seen;
      calm_at = $urandom_range(calm_max);
      replay_seen = 0;
      rst_n = 1'b0;
      retry_timeout_in = 6'($urandom_range(63, 1));
      ack_timeout_in = 7'($urandom_range(127, 1));
      // timers of the retry chapter: the retry timeout above the round trip and a window
      // discard, the acknowledge timeout above the retry timeout
      if (spec_timers) begin
        retry_timeout_in = 6'($urandom_range(63, 40));
        ack_timeout_in   = 7'($urandom_range(127, retry_timeout_in + 1));
      end
      unack_limit_in = 4'($urandom);
      @(negedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      for (int c = 0; c < length; c++) begin
        drive(c >= calm_at);
        @(negedge clk);
        if (u_env.rt_ev_replay) replay_seen = 1;
        if (trace)
          $display(
              "%0t adv=%0b link=%0b w0=%h seq=%0d | pc v=%0b l=%0b ctrl=%b bad=%b fold=%0d | rr v=%0b seq=%0d res=%0b ab=%0b req=%0b/%0d/%0d ack=%0d | cm %0d.%0d rb=%0b | txin l=%0b a=%0b %0d | d1=%0d d2=%0d t1=%0b",
              $time,
              u_env.adv,
              u_env.rt_beat_link,
              u_env.rt_beat_data[63:0],
              u_env.rt_beat_seq,
              u_env.pc_valid,
              u_env.pc_link,
              u_env.pc_ctrl,
              u_env.pc_bad,
              u_env.pc_fold,
              u_env.rr_valid,
              u_env.rr_seq,
              u_env.rr_resume,
              u_env.rr_abort,
              u_env.rr_req_valid,
              u_env.rr_req_seq,
              u_env.rr_req_id,
              u_env.rr_ack_seq,
              u_env.cm_commit_seq,
              u_env.cm_commit_pos,
              u_env.cm_rollback,
              u_env.tx_pc_link,
              u_env.tx_pc_ack_valid,
              u_env.tx_pc_ack,
              dlv1_q,
              dlv2_q,
              t1_sent_q
          );
      end
      if (!retrain_seen_q && wait1_q > wait_max) wait_max = wait1_q;
      if (retrain_seen_q) retrained++;
      else if (trace || wait1_q > 40)
        $display(
            "episode %0d: timeouts %0d/%0d, limit %0d, word one waited %0d cycles after calm",
            e,
            retry_timeout_in,
            ack_timeout_in,
            unack_limit_in,
            wait1_q
        );
      else begin
        if (t1_sent_q && dlv1_q != 2'd1) begin
          $display("TEST FAILED: episode %0d, word one sent and not committed", e);
          failed++;
        end
        if (t2_sent_q && dlv2_q != 2'd1) begin
          $display("TEST FAILED: episode %0d, word two sent and not committed", e);
          failed++;
        end
      end
      if (dlv2_q == 2'd1) delivered++;
      if (replay_seen) replayed++;
    end
    $display("episodes %0d, both words committed in %0d, replays in %0d, retrain requests in %0d",
             episodes, delivered, replayed, retrained);
    $display("longest wait of word one after the link turned calm: %0d cycles", wait_max);
    // with the chapter's timers every episode recovers without a retrain
    if (spec_timers && retrained != 0) begin
      $display("TEST FAILED: %0d retrain requests with valid timers", retrained);
      failed++;
    end
    if (failed == 0 && delivered > episodes / 2) $display("TEST PASSED");
    else $display("TEST FAILED: %0d failures, %0d episodes delivered", failed, delivered);
    $finish;
  end

endmodule
