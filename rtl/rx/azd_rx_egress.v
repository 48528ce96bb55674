module azd_rx_egress (
    clk,
    rst_n,
    bf_v,
    bf_ch,
    bf_row,
    bf_next,
    bf_desc,
    bf_close,
    bf_pop,
    rn_we,
    rn_addr,
    rn_data,
    eg_rd_en,
    eg_rd_addr,
    eg_rd_data,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tdest,
    m_axis_tuser,
    eg_dec_a_v,
    eg_dec_a_row,
    eg_dec_b_v,
    eg_dec_b_row,
    eg_dec_ch,
    rs_ev_rx_pkt,
    rs_ev_err_pkt
);

  // shared constants, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LCH_W = AZD_TDEST_W;
  localparam integer ROW_W = AZD_POOL_ROW_W;
  localparam integer NW_W = 7;
  localparam integer DESC_W = 17;
  localparam integer D_BANK_LO = 0;
  localparam integer D_NW_LO = 4;
  localparam integer D_BYTES_LO = 11;
  localparam integer D_EOP = 14;
  localparam integer D_ERR = 15;
  localparam integer D_CP = 16;
  localparam integer KCNT_W = 8;

  input wire clk;
  input wire rst_n;
  input wire bf_v;
  input wire [LCH_W-1:0] bf_ch;
  input wire [ROW_W-1:0] bf_row;
  input wire [ROW_W-1:0] bf_next;
  input wire [DESC_W-1:0] bf_desc;
  input wire bf_close;
  output wire bf_pop;
  input wire rn_we;
  input wire [ROW_W-1:0] rn_addr;
  input wire [ROW_W-1:0] rn_data;
  output reg [AZD_BEAT_WORDS-1:0] eg_rd_en;
  output reg [AZD_BEAT_WORDS*ROW_W-1:0] eg_rd_addr;
  input wire [AZD_BEAT_W-1:0] eg_rd_data;
  output reg m_axis_tvalid;
  input wire m_axis_tready;
  output reg [AZD_AXIS_DATA_W-1:0] m_axis_tdata;
  output reg [AZD_AXIS_KEEP_W-1:0] m_axis_tkeep;
  output reg m_axis_tlast;
  output reg [AZD_TDEST_W-1:0] m_axis_tdest;
  output reg m_axis_tuser;
  output wire eg_dec_a_v;
  output wire [ROW_W-1:0] eg_dec_a_row;
  output wire eg_dec_b_v;
  output wire [ROW_W-1:0] eg_dec_b_row;
  output wire [LCH_W-1:0] eg_dec_ch;
  output reg rs_ev_rx_pkt;
  output reg rs_ev_err_pkt;

  // burst being read
  reg eg_act;
  reg [LCH_W-1:0] eg_ch;
  reg [ROW_W-1:0] eg_row;
  reg [ROW_W-1:0] eg_nrow;
  reg eg_n_ram;
  reg [AZD_POS_W-1:0] eg_bank;
  reg [NW_W-1:0] eg_rem;
  reg [2:0] eg_bytes;
  reg eg_eop;
  reg eg_err;
  reg eg_cp;
  reg eg_norow;
  wire [ROW_W-1:0] eg_rn_q;
  wire [ROW_W-1:0] eg_next_row_eff;
  wire eg_adv;
  wire eg_issue;
  wire eg_null;
  wire eg_last;
  wire eg_fin;
  wire eg_uses_next;
  wire eg_emit;
  wire [AZD_POS_W:0] eg_words;
  wire [3:0] eg_last_bytes;
  wire [KCNT_W-1:0] eg_kcnt;
  wire eg_load;

  // read data pipeline: bank read, coarse rotate, fine rotate
  reg eg_d1_v;
  reg [AZD_POS_W-1:0] eg_d1_rot;
  reg [KCNT_W-1:0] eg_d1_kcnt;
  reg eg_d1_last;
  reg eg_d1_user;
  reg [LCH_W-1:0] eg_d1_dest;
  reg eg_d2_v;
  reg [1:0] eg_d2_rot;
  reg [KCNT_W-1:0] eg_d2_kcnt;
  reg eg_d2_last;
  reg eg_d2_user;
  reg [LCH_W-1:0] eg_d2_dest;
  reg [AZD_BEAT_W-1:0] eg_d2_data;
  reg [AZD_BEAT_W-1:0] eg_coarse_data;
  reg [AZD_BEAT_W-1:0] eg_fine_data;
  reg [AZD_AXIS_KEEP_W-1:0] eg_keep;
  reg [AZD_POS_W-1:0] eg_off;
  reg [AZD_POS_W-1:0] eg_coarse_idx;
  reg [AZD_POS_W-1:0] eg_fine_idx;

  integer i;

  assign eg_adv = ~(m_axis_tvalid & ~m_axis_tready);
  assign eg_next_row_eff = eg_n_ram ? eg_rn_q : eg_nrow;

  assign eg_issue = eg_act & eg_adv;
  assign eg_null = eg_cp | (eg_rem == {NW_W{1'b0}});
  assign eg_last = (eg_rem <= AZD_BEAT_WORDS[NW_W-1:0]);
  assign eg_fin = eg_cp ? eg_norow : eg_last;
  assign eg_uses_next = ({1'b0, eg_rem} + {{(NW_W - AZD_POS_W + 1) {1'b0}}, eg_bank}) >
      AZD_BEAT_WORDS[NW_W:0];
  assign eg_words = eg_last ? eg_rem[AZD_POS_W:0] : AZD_BEAT_WORDS[AZD_POS_W:0];
  // an empty burst without EOP only closes its row reference
  assign eg_emit = eg_cp | ~eg_null | eg_eop;
  assign eg_last_bytes = (eg_bytes == 3'd0) ? 4'd8 : {1'b0, eg_bytes};
  assign eg_kcnt = eg_null ? {KCNT_W{1'b0}} :
      (eg_eop && eg_last) ? {eg_words - 1'b1, 3'b000} + {4'b0000, eg_last_bytes} : {eg_words, 3'b000};

  assign eg_load = bf_v & eg_adv & (~eg_act | eg_fin);
  assign bf_pop = eg_load;

  assign eg_dec_a_v = eg_issue & ~eg_cp;
  assign eg_dec_a_row = eg_row;
  assign eg_dec_b_v = eg_issue & ~eg_null & eg_uses_next & eg_last;
  assign eg_dec_b_row = eg_next_row_eff;
  assign eg_dec_ch = eg_ch;

  // bank reads: banks from the start bank up take the current row, the rest the next
  always @* begin
    for (i = 0; i < AZD_BEAT_WORDS; i = i + 1) begin
      eg_off = i[AZD_POS_W-1:0] - eg_bank;
      eg_rd_en[i] = eg_issue & ~eg_null & ({1'b0, eg_off} < eg_words);
      eg_rd_addr[i*ROW_W+:ROW_W] = (i[AZD_POS_W-1:0] >= eg_bank) ? eg_row : eg_next_row_eff;
    end
  end

  azd_ram_1r1w #(
      .DEPTH (AZD_POOL_ROWS),
      .WIDTH (ROW_W),
      .ADDR_W(ROW_W)
  ) eg_rn_ram (
      .clk    (clk),
      .wr_en  (rn_we),
      .wr_addr(rn_addr),
      .wr_data(rn_data),
      .rd_en  (eg_issue & ~eg_null & ~eg_last),
      .rd_addr(eg_next_row_eff),
      .rd_data(eg_rn_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eg_act <= 1'b0;
      eg_ch <= {LCH_W{1'b0}};
      eg_row <= {ROW_W{1'b0}};
      eg_nrow <= {ROW_W{1'b0}};
      eg_n_ram <= 1'b0;
      eg_bank <= {AZD_POS_W{1'b0}};
      eg_rem <= {NW_W{1'b0}};
      eg_bytes <= 3'd0;
      eg_eop <= 1'b0;
      eg_err <= 1'b0;
      eg_cp <= 1'b0;
      eg_norow <= 1'b0;
    end else if (eg_load) begin
      eg_act <= 1'b1;
      eg_ch <= bf_ch;
      eg_row <= bf_row;
      eg_nrow <= bf_next;
      eg_n_ram <= 1'b0;
      eg_bank <= bf_desc[D_BANK_LO+:AZD_POS_W];
      eg_rem <= bf_desc[D_NW_LO+:NW_W];
      eg_bytes <= bf_desc[D_BYTES_LO+:3];
      eg_eop <= bf_desc[D_EOP];
      eg_err <= bf_desc[D_ERR];
      eg_cp <= bf_desc[D_CP];
      eg_norow <= bf_close;
    end else if (eg_issue) begin
      if (eg_cp && eg_norow) begin
        eg_act <= 1'b0;
      end else if (eg_cp) begin
        eg_cp <= 1'b0;
      end else if (eg_last) begin
        eg_act <= 1'b0;
      end else begin
        eg_row   <= eg_next_row_eff;
        eg_n_ram <= 1'b1;
        eg_rem   <= eg_rem - AZD_BEAT_WORDS[NW_W-1:0];
      end
    end
  end

  // transfer attributes travel beside the read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eg_d1_v <= 1'b0;
      eg_d1_rot <= {AZD_POS_W{1'b0}};
      eg_d1_kcnt <= {KCNT_W{1'b0}};
      eg_d1_last <= 1'b0;
      eg_d1_user <= 1'b0;
      eg_d1_dest <= {LCH_W{1'b0}};
      eg_d2_v <= 1'b0;
      eg_d2_rot <= 2'd0;
      eg_d2_kcnt <= {KCNT_W{1'b0}};
      eg_d2_last <= 1'b0;
      eg_d2_user <= 1'b0;
      eg_d2_dest <= {LCH_W{1'b0}};
    end else if (eg_adv) begin
      eg_d1_v <= eg_issue & eg_emit;
      eg_d1_rot <= eg_bank;
      eg_d1_kcnt <= eg_kcnt;
      eg_d1_last <= eg_cp | (eg_eop & eg_last);
      eg_d1_user <= eg_cp | (eg_eop & eg_last & eg_err);
      eg_d1_dest <= eg_ch;
      eg_d2_v <= eg_d1_v;
      eg_d2_rot <= eg_d1_rot[1:0];
      eg_d2_kcnt <= eg_d1_kcnt;
      eg_d2_last <= eg_d1_last;
      eg_d2_user <= eg_d1_user;
      eg_d2_dest <= eg_d1_dest;
    end
  end

  // rotate so that the first word of the transfer lands in lane 0
  always @* begin
    for (i = 0; i < AZD_BEAT_WORDS; i = i + 1) begin
      eg_coarse_idx = i[AZD_POS_W-1:0] + {eg_d1_rot[3:2], 2'b00};
      eg_fine_idx = i[AZD_POS_W-1:0] + {2'b00, eg_d2_rot};
      eg_coarse_data[i*AZD_WORD_W+:AZD_WORD_W] = eg_rd_data[eg_coarse_idx*AZD_WORD_W+:AZD_WORD_W];
      eg_fine_data[i*AZD_WORD_W+:AZD_WORD_W] = eg_d2_data[eg_fine_idx*AZD_WORD_W+:AZD_WORD_W];
    end
    for (i = 0; i < AZD_AXIS_KEEP_W; i = i + 1) begin
      eg_keep[i] = (i < eg_d2_kcnt);
    end
  end

  // the data registers are qualified by the valid bits
  always @(posedge clk) begin
    if (eg_adv) eg_d2_data <= eg_coarse_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= {AZD_AXIS_DATA_W{1'b0}};
      m_axis_tkeep  <= {AZD_AXIS_KEEP_W{1'b0}};
      m_axis_tlast  <= 1'b0;
      m_axis_tdest  <= {AZD_TDEST_W{1'b0}};
      m_axis_tuser  <= 1'b0;
      rs_ev_rx_pkt  <= 1'b0;
      rs_ev_err_pkt <= 1'b0;
    end else begin
      if (eg_adv) begin
        m_axis_tvalid <= eg_d2_v;
        m_axis_tdata  <= eg_fine_data;
        m_axis_tkeep  <= eg_keep;
        m_axis_tlast  <= eg_d2_last;
        m_axis_tdest  <= eg_d2_dest;
        m_axis_tuser  <= eg_d2_user;
      end
      rs_ev_rx_pkt  <= m_axis_tvalid & m_axis_tready & m_axis_tlast;
      rs_ev_err_pkt <= m_axis_tvalid & m_axis_tready & m_axis_tlast & m_axis_tuser;
    end
  end

endmodule
