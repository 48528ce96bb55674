module azd_axi_req_chk #(
    parameter int RSP_WORDS = 3072,
    parameter int OUT_MAX   = 32
) (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic awready,
    input logic [5:0] awid,
    input logic [47:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic awlock,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic [3:0] awqos,
    input logic wvalid,
    input logic wready,
    input logic [511:0] wdata,
    input logic [63:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic [5:0] bid,
    input logic [1:0] bresp,
    input logic arvalid,
    input logic arready,
    input logic [5:0] arid,
    input logic [47:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic arlock,
    input logic [3:0] arcache,
    input logic [2:0] arprot,
    input logic [3:0] arqos,
    input logic rvalid,
    input logic rready,
    input logic [5:0] rid,
    input logic [511:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic pq_wr_valid,
    input logic pq_wr_ready,
    input logic [4:0] pq_wr_words,
    input logic [4:0] pb_rd_avail,
    input logic [4:0] pb_rd_pop,
    input logic [12:0] resv,
    input logic [5:0] outstanding
);

  // nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  // no transfer is taken or offered while in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      !awready && !wready && !arready && !bvalid && !rvalid);

  default disable iff (!rst_n || !reset_seen);

  // handshake stability, the local master's requests included
  azd_axi_hs_chk u_hs (
      .clk(clk),
      .rst_n(rst_n && reset_seen),
      .awvalid(awvalid),
      .awready(awready),
      .aw({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}),
      .wvalid(wvalid),
      .wready(wready),
      .w({wdata, wstrb, wlast}),
      .bvalid(bvalid),
      .bready(bready),
      .b({bid, bresp}),
      .arvalid(arvalid),
      .arready(arready),
      .ar({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}),
      .rvalid(rvalid),
      .rready(rready),
      .r({rid, rdata, rresp, rlast})
  );

  // queue writes and response buffer reads stay within their limits
  a_pq_write_ready :
  assert property (pq_wr_valid |-> pq_wr_ready && pq_wr_words >= 5'd1 && pq_wr_words <= 5'd16);
  a_pb_pop_avail :
  assert property (pb_rd_pop <= pb_rd_avail);
  a_pb_pop_words :
  assert property (pb_rd_pop inside {5'd0, 5'd1, 5'd9, 5'd10});
  a_resv_bound :
  assert property (resv <= 13'(RSP_WORDS));
  a_outstanding_bound :
  assert property (outstanding <= 6'(OUT_MAX));

  // transaction model: write data, and per-ID order of the responses
  typedef struct {
    int len;
    int beats;
    bit data_done;
    bit answered;
  } write_t;

  write_t writes[$];
  int w_next;
  int rd_open[64][$];
  int wr_open[64][$];
  int r_beats[64];
  int open_count;

  initial begin
    w_next = 0;
    open_count = 0;
    for (int i = 0; i < 64; i++) r_beats[i] = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes.delete();
      w_next = 0;
      open_count = 0;
      for (int i = 0; i < 64; i++) begin
        rd_open[i].delete();
        wr_open[i].delete();
        r_beats[i] = 0;
      end
    end else if (reset_seen) begin
      if (awvalid && awready) begin
        writes.push_back('{len: int'(awlen), beats: 0, data_done: 1'b0, answered: 1'b0});
        wr_open[awid].push_back(writes.size() - 1 + w_next);
        open_count++;
      end
      if (arvalid && arready) begin
        rd_open[arid].push_back(int'(arlen));
        open_count++;
      end

      // WLAST on the AWLEN+1-th beat of the oldest write still taking data
      if (wvalid && wready) begin
        int k;
        k = 0;
        while (k < writes.size() && writes[k].data_done) k++;
        a_w_after_aw :
        assert (k < writes.size())
        else $error("write beat without an accepted write address");
        if (k < writes.size()) begin
          a_wlast :
          assert (wlast == (writes[k].beats == writes[k].len))
          else
            $error(
                "WLAST %0d on beat %0d of a %0d-beat write",
                wlast,
                writes[k].beats + 1,
                writes[k].len + 1
            );
          writes[k].beats++;
          if (writes[k].beats > writes[k].len) writes[k].data_done = 1'b1;
        end
      end

      // a write response answers the oldest open write of its ID, after all its data
      if (bvalid && bready) begin
        a_b_open :
        assert (wr_open[bid].size() != 0)
        else $error("write response for ID %0d with no open write", bid);
        if (wr_open[bid].size() != 0) begin
          int idx;
          idx = wr_open[bid].pop_front() - w_next;
          a_b_after_data :
          assert (idx >= 0 && idx < writes.size() && writes[idx].data_done)
          else $error("write response for ID %0d before all its data", bid);
          if (idx >= 0 && idx < writes.size()) writes[idx].answered = 1'b1;
          open_count--;
        end
      end

      // read beats follow the oldest open read of their ID and end on its last beat; reads of
      // different IDs interleave as the far memory returned them
      if (rvalid && rready) begin
        a_r_open :
        assert (rd_open[rid].size() != 0)
        else $error("read data for ID %0d with no open read", rid);
        if (rd_open[rid].size() != 0) begin
          a_rlast :
          assert (rlast == (r_beats[rid] == rd_open[rid][0]))
          else
            $error(
                "RLAST %0d on beat %0d of a %0d-beat read of ID %0d",
                rlast,
                r_beats[rid] + 1,
                rd_open[rid][0] + 1,
                rid
            );
          if (rlast) begin
            void'(rd_open[rid].pop_front());
            r_beats[rid] = 0;
            open_count--;
          end else begin
            r_beats[rid]++;
          end
        end
      end

      // completed writes at the head of the data list are forgotten
      while (writes.size() != 0 && writes[0].data_done && writes[0].answered) begin
        void'(writes.pop_front());
        w_next++;
      end

      a_open_count :
      assert (open_count <= OUT_MAX)
      else $error("%0d transactions outstanding", open_count);
    end
  end

endmodule

bind azd_axi_req azd_axi_req_chk #(
    .RSP_WORDS(RSP_WORDS),
    .OUT_MAX  (OUT_MAX)
) u_axi_req_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(s_axi_awvalid),
    .awready(s_axi_awready),
    .awid(s_axi_awid),
    .awaddr(s_axi_awaddr),
    .awlen(s_axi_awlen),
    .awsize(s_axi_awsize),
    .awburst(s_axi_awburst),
    .awlock(s_axi_awlock),
    .awcache(s_axi_awcache),
    .awprot(s_axi_awprot),
    .awqos(s_axi_awqos),
    .wvalid(s_axi_wvalid),
    .wready(s_axi_wready),
    .wdata(s_axi_wdata),
    .wstrb(s_axi_wstrb),
    .wlast(s_axi_wlast),
    .bvalid(s_axi_bvalid),
    .bready(s_axi_bready),
    .bid(s_axi_bid),
    .bresp(s_axi_bresp),
    .arvalid(s_axi_arvalid),
    .arready(s_axi_arready),
    .arid(s_axi_arid),
    .araddr(s_axi_araddr),
    .arlen(s_axi_arlen),
    .arsize(s_axi_arsize),
    .arburst(s_axi_arburst),
    .arlock(s_axi_arlock),
    .arcache(s_axi_arcache),
    .arprot(s_axi_arprot),
    .arqos(s_axi_arqos),
    .rvalid(s_axi_rvalid),
    .rready(s_axi_rready),
    .rid(s_axi_rid),
    .rdata(s_axi_rdata),
    .rresp(s_axi_rresp),
    .rlast(s_axi_rlast),
    .pq_wr_valid(pq_wr_valid),
    .pq_wr_ready(pq_wr_ready),
    .pq_wr_words(pq_wr_words),
    .pb_rd_avail(pb_rd_avail),
    .pb_rd_pop(pb_rd_pop),
    .resv(rq_resv_q),
    .outstanding(rq_out_q)
);
