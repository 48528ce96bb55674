module azd_rowpool_fv (
    clk,
    alloc_in,
    alloc_n_in,
    merge_in,
    merge_row_in,
    merge_n_in,
    dec_a_in,
    dec_a_row_in,
    dec_b_in,
    dec_b_row_in
);

  `include "azd_defs.vh"

  localparam int ROWS = AZD_POOL_ROWS;
  localparam int ROW_W = AZD_POOL_ROW_W;
  localparam int CNT_W = 5;
  localparam int SEG_MAX = 24;

  input logic clk;
  input logic alloc_in;
  input logic [2:0] alloc_n_in;
  input logic merge_in;
  input logic [ROW_W-1:0] merge_row_in;
  input logic [2:0] merge_n_in;
  input logic dec_a_in;
  input logic [ROW_W-1:0] dec_a_row_in;
  input logic dec_b_in;
  input logic [ROW_W-1:0] dec_b_row_in;

  logic init_q = 1'b1;
  logic rst_n;
  always @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic [ROW_W-1:0] rp_row;
  logic rp_avail;
  logic [ROW_W:0] rs_pool_used;
  logic rs_room;

  // a client allocates a row with its first segments, or adds segments to a row it owns
  wire inc_v = alloc_in || merge_in;
  wire [ROW_W-1:0] inc_row = alloc_in ? rp_row : merge_row_in;
  wire [2:0] inc_n = alloc_in ? alloc_n_in : merge_n_in;

  azd_rx_rowpool u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .rp_alloc    (alloc_in),
      .rp_row      (rp_row),
      .rp_avail    (rp_avail),
      .rp_inc_v    (inc_v),
      .rp_inc_row  (inc_row),
      .rp_inc_fresh(alloc_in),
      .rp_inc_n    (inc_n),
      .rp_dec_a_v  (dec_a_in),
      .rp_dec_a_row(dec_a_row_in),
      .rp_dec_b_v  (dec_b_in),
      .rp_dec_b_row(dec_b_row_in),
      .rs_pool_used(rs_pool_used),
      .rs_room     (rs_room)
  );

  // the client's own view: rows it owns and their segments not yet released
  logic [ROWS-1:0] owned_q;
  logic [CNT_W-1:0] segs_q[ROWS];
  wire release_a = u_pool.rp_rel_a;
  wire release_b = u_pool.rp_rel_b;
  wire [ROW_W-1:0] release_a_row = u_pool.rp_dec_a_row_q;
  wire [ROW_W-1:0] release_b_row = u_pool.rp_dec_b_row_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_q <= '0;
      for (int r = 0; r < ROWS; r++) segs_q[r] <= '0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        if (alloc_in && rp_row == r) owned_q[r] <= 1'b1;
        else if ((release_a && release_a_row == r) || (release_b && release_b_row == r))
          owned_q[r] <= 1'b0;
        segs_q[r] <= ((alloc_in && rp_row == r) ? CNT_W'(0) : segs_q[r]) +
            ((inc_v && inc_row == r) ? CNT_W'(inc_n) : CNT_W'(0)) -
            CNT_W'(dec_a_in && dec_a_row_in == r) - CNT_W'(dec_b_in && dec_b_row_in == r);
      end
    end
  end

  // client rules: allocate only an available row, with at least one segment; add segments
  // only to an owned row; release only segments that are there
  wire [CNT_W:0] dec_same = {CNT_W'(0), dec_a_in} + {CNT_W'(0), dec_b_in};
  always_comb begin
    if (!rst_n) assume (!alloc_in && !merge_in && !dec_a_in && !dec_b_in);
    if (alloc_in) assume (rp_avail && alloc_n_in != 3'd0 && !merge_in);
    if (merge_in) assume (owned_q[merge_row_in] && merge_n_in != 3'd0);
    if (merge_in) assume ({1'b0, segs_q[merge_row_in]} + merge_n_in <= SEG_MAX);
    if (dec_a_in) assume (owned_q[dec_a_row_in] && segs_q[dec_a_row_in] != '0);
    if (dec_b_in) assume (owned_q[dec_b_row_in] && segs_q[dec_b_row_in] != '0);
    if (dec_a_in && dec_b_in && dec_a_row_in == dec_b_row_in)
      assume ({1'b0, segs_q[dec_a_row_in]} >= dec_same);
  end

  // free rows: those never given out and those in the two release queues
  localparam int SUM_W = ROW_W + 3;
  wire [SUM_W-1:0] queue_a = SUM_W'(u_pool.rp_fifo_a.rf_ram_cnt) + SUM_W'(u_pool.rp_fifo_a.rf_fetch_q) +
      SUM_W'(u_pool.rp_fifo_a.rf_out0_v) + SUM_W'(u_pool.rp_fifo_a.rf_out1_v);
  wire [SUM_W-1:0] queue_b = SUM_W'(u_pool.rp_fifo_b.rf_ram_cnt) + SUM_W'(u_pool.rp_fifo_b.rf_fetch_q) +
      SUM_W'(u_pool.rp_fifo_b.rf_out0_v) + SUM_W'(u_pool.rp_fifo_b.rf_out1_v);
  wire [SUM_W-1:0] free_rows = SUM_W'(ROWS) - SUM_W'(u_pool.rp_fresh) + queue_a + queue_b;
  wire [SUM_W-1:0] owned_rows = SUM_W'($countones(owned_q));

  // ownership: no owned row is given out, no row is lost, and the used count is exact
  always_comb begin
    if (rst_n) begin
      if (alloc_in) a_alloc_free : assert (!owned_q[rp_row]);
      if (u_pool.rp_a_v) a_queue_a_free : assert (!owned_q[u_pool.rp_a_row]);
      if (u_pool.rp_b_v) a_queue_b_free : assert (!owned_q[u_pool.rp_b_row]);
      a_none_lost : assert (free_rows + owned_rows == SUM_W'(ROWS));
      a_used : assert (SUM_W'(rs_pool_used) == owned_rows);
    end
  end

  // inductive strengthening: reference counts match the client's view, and the free rows
  // (never given out, or in a queue's ram, fetch register or output entries) are distinct
  // and not owned
  localparam int SLOTS = ROWS + 3;
  logic [2*SLOTS-1:0] slot_v;
  logic [  ROW_W-1:0] slot_row[2*SLOTS];
  `define AZD_QUEUE_SLOTS(q, base) \
    for (int k = 0; k < ROWS; k++) begin \
      slot_v[base+k] = ROW_W'(k - int'(u_pool.q.rf_rd_ptr)) < u_pool.q.rf_ram_cnt; \
      slot_row[base+k] = u_pool.q.rf_ram.g_flop.mem[k]; \
    end \
    slot_v[base+ROWS] = u_pool.q.rf_fetch_q; \
    slot_row[base+ROWS] = u_pool.q.rf_ram.rd_data; \
    slot_v[base+ROWS+1] = u_pool.q.rf_out0_v; \
    slot_row[base+ROWS+1] = u_pool.q.rf_out0; \
    slot_v[base+ROWS+2] = u_pool.q.rf_out1_v; \
    slot_row[base+ROWS+2] = u_pool.q.rf_out1;
  always_comb begin
    `AZD_QUEUE_SLOTS(rp_fifo_a, 0)
    `AZD_QUEUE_SLOTS(rp_fifo_b, SLOTS)
  end

  always_comb begin
    if (rst_n) begin
      for (int r = 0; r < ROWS; r++) begin
        if (owned_q[r]) begin
          assert ({1'b0, u_pool.rp_rc[r]} == {1'b0, segs_q[r]} +
              (CNT_W + 1)'(u_pool.rp_dec_a_q && u_pool.rp_dec_a_row_q == r) +
              (CNT_W + 1)'(u_pool.rp_dec_b_q && u_pool.rp_dec_b_row_q == r));
        end else begin
          assert (u_pool.rp_rc[r] == '0 && segs_q[r] == '0);
        end
        if (u_pool.rp_dec_a_q && u_pool.rp_dec_a_row_q == r) assert (owned_q[r]);
        if (u_pool.rp_dec_b_q && u_pool.rp_dec_b_row_q == r) assert (owned_q[r]);
        if (r >= int'(u_pool.rp_fresh)) assert (!owned_q[r]);
      end
      assert (u_pool.rp_fresh <= (ROW_W + 1)'(ROWS));
      assert (u_pool.rp_fifo_a.rf_ram_cnt <= (ROW_W + 1)'(ROWS));
      assert (u_pool.rp_fifo_b.rf_ram_cnt <= (ROW_W + 1)'(ROWS));
      assert (ROW_W'(u_pool.rp_fifo_a.rf_wr_ptr - u_pool.rp_fifo_a.rf_rd_ptr) == ROW_W'(u_pool.rp_fifo_a.rf_ram_cnt));
      assert (ROW_W'(u_pool.rp_fifo_b.rf_wr_ptr - u_pool.rp_fifo_b.rf_rd_ptr) == ROW_W'(u_pool.rp_fifo_b.rf_ram_cnt));
      assert (!u_pool.rp_fifo_a.rf_out1_v || u_pool.rp_fifo_a.rf_out0_v);
      assert (!u_pool.rp_fifo_b.rf_out1_v || u_pool.rp_fifo_b.rf_out0_v);
      for (int i = 0; i < 2 * SLOTS; i++) begin
        if (slot_v[i]) begin
          assert (!owned_q[slot_row[i]]);
          assert (slot_row[i] < u_pool.rp_fresh);
          for (int j = i + 1; j < 2 * SLOTS; j++) begin
            if (slot_v[j]) assert (slot_row[i] != slot_row[j]);
          end
        end
      end
    end
  end

  // a row given out again after a release, and every row owned at once
  logic again_q;
  always @(posedge clk) begin
    if (!rst_n) again_q <= 1'b0;
    else if (alloc_in && u_pool.rp_fresh == (ROW_W + 1)'(ROWS)) again_q <= 1'b1;
  end
  always_comb begin
    if (rst_n) begin
      c_again : cover (again_q && owned_q == '0);
      c_full : cover (&owned_q);
    end
  end

endmodule
