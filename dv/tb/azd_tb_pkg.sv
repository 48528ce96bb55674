package azd_tb_pkg;

  `include "azd_defs.vh"
  `include "azd_link.vh"
  `include "azd_regmap.vh"

  // packet shared by sources, sinks and the reference model
  class azd_pkt;
    int unsigned id;
    int unsigned channel;
    bit error;
    bit lossable;
    bit registered;
    longint unsigned sent_cycle;
    bit [7:0] data[$];

    function new(int unsigned id = 0, int unsigned channel = 0);
      this.id = id;
      this.channel = channel;
    endfunction
  endclass

  // burst observed on the lanes
  typedef struct {
    int unsigned channel;
    bit sop;
    bit eop;
    bit error;
    int unsigned words;
    int unsigned bytes;
    longint unsigned cycle;
  } burst_t;

  // every check of the testbench reports here; the run goes on and ends failed, the first reports printed
  int tb_errors = 0;
  function automatic void tb_error(string what);
    tb_errors++;
    if (tb_errors <= 20) $display("TEST FAILED: [%0t] %s", $time, what);
    else if (tb_errors == 21) $display("further errors are counted and not printed");
  endfunction

  // additive scrambler, word bit 63 first; returns the new state through state
  function automatic bit [63:0] scramble_word(input bit [63:0] word, ref bit [57:0] state);
    bit [63:0] result;
    bit key;
    for (int i = 63; i >= 0; i--) begin
      key = state[57] ^ state[38];
      result[i] = word[i] ^ key;
      state = {state[56:0], key};
    end
    return result;
  endfunction

  function automatic bit [57:0] lane_seed(input int lane);
    bit [57:0] offset;
    offset = 58'(lane) << AZD_SCR_SEED_LANE_SHIFT;
    return AZD_SCR_SEED_BASE ^ offset;
  endfunction

  function automatic bit [23:0] crc24_word(input bit [23:0] crc, input bit [63:0] word);
    bit feedback;
    for (int i = 63; i >= 0; i--) begin
      feedback = crc[23] ^ word[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ AZD_CRC24_POLY;
    end
    return crc;
  endfunction

  function automatic bit [31:0] crc32_word(input bit [31:0] crc, input bit [63:0] word);
    bit feedback;
    for (int i = 63; i >= 0; i--) begin
      feedback = crc[31] ^ word[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ AZD_CRC32_POLY;
    end
    return crc;
  endfunction

  // ones minus zeros over a whole block
  function automatic int block_disparity(input bit [66:0] block);
    int ones;
    ones = $countones(block);
    return 2 * ones - 67;
  endfunction

  // block as the transmitter must send it for a running disparity rd
  function automatic bit [66:0] make_block(input bit [1:0] header, input bit [63:0] payload,
                                           input int rd);
    bit [66:0] plain;
    int d;
    plain = {1'b0, header, payload};
    d = block_disparity(plain);
    if (rd != 0 && d != 0 && ((rd > 0) == (d > 0))) return {1'b1, header, ~payload};
    return plain;
  endfunction

  function automatic bit is_burst_kind(input bit [63:0] word);
    return word[63] && word[62];
  endfunction

  function automatic bit [63:0] crc_field_zero(input bit [63:0] word);
    return {word[63:24], 24'd0};
  endfunction

  // bytes carried by a burst that a control word with this EOP_Format closes
  function automatic int eop_last_bytes(input bit [3:0] eopf);
    if (eopf[AZD_EOPF_EOP] == 1'b0) return 8;
    return (eopf[2:0] == 3'd0) ? 8 : int'(eopf[2:0]);
  endfunction

  function automatic bit eopf_known(input bit [3:0] eopf);
    return eopf == AZD_EOPF_NONE || eopf == AZD_EOPF_ERR || eopf[AZD_EOPF_EOP];
  endfunction

  function automatic bit ltype_known(input bit [3:0] ltype);
    return ltype == AZD_LTYPE_IDLE || ltype == AZD_LTYPE_RETRY_REQ ||
        ltype == AZD_LTYPE_REPLAY_START || ltype == AZD_LTYPE_SEQ_SYNC;
  endfunction


endpackage
