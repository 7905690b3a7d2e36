// Loop configuration banks: APB access to the shadow bank and copy-forward
//
// Each bank entry is split over two RAMs, one read just after an event issues
// and one read just before the filters. Entries never written since reset read
// as the reset values, so the RAMs need no clearing.
module lfg_loop_cfg
  import lfg_pkg::*;
  import lfg_loop_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
           lfg_reg_if.unit                     reg_bus,
           lfg_bank_if.unit                    bank,
    input  logic             [NumChannels-1:0] chan_active,
    input  logic                               pipe_a_req,
    input  logic                               pipe_a_bank,
    input  logic             [   ChanIdxW-1:0] pipe_a_chan,
    output cfg_a_t                             cfg_a,
    input  logic                               pipe_b_req,
    input  logic                               pipe_b_bank,
    input  logic             [   ChanIdxW-1:0] pipe_b_chan,
    output cfg_b_t                             cfg_b,
           lfg_integ_if.loop                   integ,
    input  logic                               integ_bs_found,
    input  logic             [            4:0] integ_bs_phase
);

  // The bank bit is the top address bit, which leaves a gap above the last
  // channel of each bank but keeps an add off the address
  localparam int unsigned Entries = 2 * 2 ** ChanIdxW;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned NumRegs = 16;

  typedef enum logic [4:0] {
    REG_LOOP_CFG   = 5'd0,
    REG_BIT_START  = 5'd1,
    REG_PLL_K1     = 5'd2,
    REG_PLL_K2     = 5'd3,
    REG_PLL_K3     = 5'd4,
    REG_FLL_K1     = 5'd5,
    REG_FLL_K2     = 5'd6,
    REG_DLL_K1     = 5'd7,
    REG_DLL_K2     = 5'd8,
    REG_AID        = 5'd9,
    REG_LOCK_CFG   = 5'd10,
    REG_LOCK_THR   = 5'd11,
    REG_CN0_CFG    = 5'd12,
    REG_CN0_OFFSET = 5'd13,
    REG_CN0_THR    = 5'd14,
    REG_BS_THR     = 5'd15
  } reg_idx_e;

  typedef enum logic [3:0] {
    CFG_IDLE,
    CFG_COPY_READ,
    CFG_COPY_WRITE,
    CFG_ACCESS_READ,
    CFG_ACCESS_DONE,
    CFG_ACK_ERROR,
    CFG_GAP,
    CFG_INTEG_ACTIVE,
    CFG_INTEG_HOLD,
    CFG_INTEG_SHADOW,
    CFG_INTEG_DONE
  } cfg_state_e;

  // Flags padded to a power of two, so every channel number selects a bit
  function automatic logic chan_bit(input logic [NumChannels-1:0] flags,
                                    input logic [ChanW-1:0] chan);
    logic [2**ChanW-1:0] padded;
    padded = (2 ** ChanW)'(flags);
    return padded[chan];
  endfunction

  function automatic logic [EntryW-1:0] entry(input logic which, input logic [ChanIdxW-1:0] chan);
    return {which, chan};
  endfunction

  function automatic logic in_a(input reg_idx_e idx);
    return (idx == REG_LOOP_CFG) || (idx == REG_BIT_START) || (idx == REG_CN0_CFG)
        || (idx == REG_BS_THR);
  endfunction

  function automatic logic [31:0] coef_word(input coef_t coef);
    return {11'd0, coef.s, coef.k};
  endfunction

  function automatic coef_t word_coef(input logic [CoefW+ShiftW-1:0] field);
    return '{k: field[CoefW-1:0], s: field[CoefW+:ShiftW]};
  endfunction

  function automatic logic [31:0] read_reg(input reg_idx_e idx, input cfg_a_t a, input cfg_b_t b);
    case (idx)
      REG_LOOP_CFG:
      return {
        15'd0,
        a.loop.sp_en,
        2'd0,
        a.loop.bit_src,
        1'b0,
        a.loop.bit_len,
        1'b0,
        a.loop.int_len,
        1'b0,
        a.loop.comp,
        a.loop.order
      };
      REG_BIT_START: return a.bit_start;
      REG_PLL_K1: return coef_word(b.gain.pll_k1);
      REG_PLL_K2: return coef_word(b.gain.pll_k2);
      REG_PLL_K3: return coef_word(b.gain.pll_k3);
      REG_FLL_K1: return coef_word(b.gain.fll_k1);
      REG_FLL_K2: return coef_word(b.gain.fll_k2);
      REG_DLL_K1: return coef_word(b.gain.dll_k1);
      REG_DLL_K2: return coef_word(b.gain.dll_k2);
      REG_AID: return {11'd0, b.gain.aid_shift, b.gain.aid_ratio};
      REG_LOCK_CFG: return {29'd0, b.status.lock_shift};
      REG_LOCK_THR: return {b.status.lock_off, b.status.lock_on};
      REG_CN0_CFG: return {25'd0, a.cn0_win, a.cn0_shift};
      REG_CN0_OFFSET: return {16'd0, b.status.cn0_offset};
      REG_CN0_THR: return {b.status.cn0_off, b.status.cn0_on};
      default: return {24'd0, a.bs_thr};
    endcase
  endfunction

  function automatic logic legal(input reg_idx_e idx, input logic [31:0] word);
    case (idx)
      REG_LOOP_CFG:
      return (word[1:0] != 2'd0) && (word[6:4] <= 3'd5) && (word[10:8] <= 3'd5)
          && (word[13:12] != 2'd3) && (word[2] || len_divides(
          word[6:4], word[10:8]
      ));
      REG_AID: return word[20:16] >= 5'(AidShiftMin);
      REG_LOCK_THR: return word[31:16] >= word[15:0];
      REG_CN0_CFG: return word[6:4] != 3'd0;
      REG_CN0_THR: return word[31:16] <= word[15:0];
      REG_BS_THR: return word[7:0] != 8'd0;
      default: return 1'b1;
    endcase
  endfunction

  // Register fields
  logic     [ChanW-1:0] req_chan;
  reg_idx_e             req_idx;
  logic                 req_bad;

  always_comb begin
    logic [5:0] word_offset;
    logic [7:0] chan_field;
    word_offset = reg_bus.addr[7:2];
    chan_field = reg_bus.addr[15:8];
    req_chan = ChanW'(chan_field);
    req_idx = reg_idx_e'(word_offset[4:0]);
    req_bad = (reg_bus.addr[1:0] != 2'd0) || !word_offset[5] || (word_offset[4:0] >= 5'(NumRegs))
        || (32'(chan_field) >= NumChannels);
  end

  // Sequencer for the register bus, the copy-forward and the integration query
  // of a commit
  cfg_state_e                                    state_q;
  logic       [      ChanW-1:0]                  chan_q;
  reg_idx_e                                      idx_q;
  logic                                          shadow_q;
  logic       [NumChannels-1:0]                  pending_q;
  logic       [            1:0][NumChannels-1:0] valid_a_q;
  logic       [            1:0][NumChannels-1:0] valid_b_q;
  logic                                          seq_bank;
  logic                                          copy_bank_q;
  logic                                          wr_bank;
  logic                                          read_valid_a_q;
  logic                                          read_valid_b_q;
  logic                                          ack_q;
  logic                                          err_q;
  logic       [       RegW-1:0]                  rdata_q;

  logic       [NumChannels-1:0]                  copy_ready;
  logic       [      ChanW-1:0]                  copy_chan;
  logic                                          copy_found;

  logic                                          a_rd_en;
  logic       [     EntryW-1:0]                  a_rd_addr;
  logic                                          a_wr_en;
  logic       [     EntryW-1:0]                  a_wr_addr;
  cfg_a_t                                        a_wr_data;
  cfg_a_t                                        a_rd_data;
  logic                                          b_rd_en;
  logic       [     EntryW-1:0]                  b_rd_addr;
  logic                                          b_wr_en;
  logic       [     EntryW-1:0]                  b_wr_addr;
  cfg_b_t                                        b_wr_data;
  cfg_b_t                                        b_rd_data;
  logic                                          seq_a_read;
  logic                                          seq_b_read;
  logic       [     EntryW-1:0]                  seq_addr;

  assign copy_ready = pending_q & ~chan_active;

  always_comb begin
    copy_found = 1'b0;
    copy_chan  = '0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (copy_ready[c]) begin
        copy_found = 1'b1;
        copy_chan  = ChanW'(c);
      end
    end
  end

  // Read ports: the sequencer takes a port when the pipeline leaves it free
  always_comb begin
    seq_a_read = 1'b0;
    seq_b_read = 1'b0;
    seq_bank   = shadow_q;
    case (state_q)
      CFG_COPY_READ: begin
        seq_a_read = !pipe_a_req && !pipe_b_req;
        seq_b_read = !pipe_a_req && !pipe_b_req;
        seq_bank   = chan_bit(bank.active, chan_q);
      end
      CFG_INTEG_ACTIVE: begin
        seq_a_read = !pipe_a_req;
        seq_bank   = chan_bit(bank.active, chan_q);
      end
      CFG_INTEG_SHADOW: begin
        seq_a_read = !pipe_a_req;
        seq_bank   = !chan_bit(bank.active, chan_q);
      end
      CFG_ACCESS_READ: begin
        seq_a_read = in_a(idx_q) && !pipe_a_req;
        seq_b_read = !in_a(idx_q) && !pipe_b_req;
      end
      default: ;
    endcase
    seq_addr = entry(seq_bank, ChanIdxW'(chan_q));
  end

  always_comb begin
    a_rd_en   = seq_a_read || pipe_a_req;
    a_rd_addr = seq_a_read ? seq_addr : entry(pipe_a_bank, pipe_a_chan);
    b_rd_en   = seq_b_read || pipe_b_req;
    b_rd_addr = seq_b_read ? seq_addr : entry(pipe_b_bank, pipe_b_chan);
  end

  assign cfg_a = read_valid_a_q ? a_rd_data : CfgAReset;
  assign cfg_b = read_valid_b_q ? b_rd_data : CfgBReset;

  // Written flags of both banks are looked up at once and the bank picks one
  logic [1:0] seq_valid_a;
  logic [1:0] seq_valid_b;
  logic [1:0] pipe_valid_a;
  logic [1:0] pipe_valid_b;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      seq_valid_a[b]  = chan_bit(valid_a_q[b], chan_q);
      seq_valid_b[b]  = chan_bit(valid_b_q[b], chan_q);
      pipe_valid_a[b] = chan_bit(valid_a_q[b], ChanW'(pipe_a_chan));
      pipe_valid_b[b] = chan_bit(valid_b_q[b], ChanW'(pipe_b_chan));
    end
  end

  always_ff @(posedge clk) begin
    if (seq_a_read) read_valid_a_q <= seq_valid_a[seq_bank];
    else if (pipe_a_req) read_valid_a_q <= pipe_valid_a[pipe_a_bank];
    if (seq_b_read) read_valid_b_q <= seq_valid_b[seq_bank];
    else if (pipe_b_req) read_valid_b_q <= pipe_valid_b[pipe_b_bank];
  end

  // The bus holds the write until the ack, so it is taken with the request
  logic              write_q;
  logic [  RegW-1:0] wdata_q;
  logic [RegW/8-1:0] wstrb_q;

  always_ff @(posedge clk) begin
    if (state_q == CFG_IDLE) begin
      write_q <= reg_bus.write;
      wdata_q <= reg_bus.wdata;
      wstrb_q <= reg_bus.wstrb;
    end
  end

  // Access result
  logic   [RegW-1:0] current_word;
  logic   [RegW-1:0] merged_word;
  logic   [RegW-1:0] strobe_mask;
  logic              write_blocked;
  logic              write_ok;
  cfg_a_t            new_a;
  cfg_b_t            new_b;

  always_comb begin
    for (int i = 0; i < RegW / 8; i++) begin
      strobe_mask[8*i+:8] = {8{wstrb_q[i]}};
    end
    current_word = read_reg(idx_q, cfg_a, cfg_b);
    merged_word = (current_word & ~strobe_mask) | (wdata_q & strobe_mask);
    write_blocked = chan_bit(pending_q, chan_q) || chan_bit(bank.lock, chan_q) ||
        (bank.copy_valid && (bank.copy_chan == chan_q)) ||
        (bank.flip_valid && (bank.flip_chan == chan_q)) ||
        (chan_bit(bank.active, chan_q) == shadow_q);
    write_ok = write_q && !write_blocked && legal(idx_q, merged_word);

    new_a = cfg_a;
    new_b = cfg_b;
    case (idx_q)
      REG_LOOP_CFG: begin
        new_a.loop.order = merged_word[1:0];
        new_a.loop.comp = comp_e'(merged_word[2]);
        new_a.loop.int_len = merged_word[6:4];
        new_a.loop.bit_len = merged_word[10:8];
        new_a.loop.bit_src = bit_src_e'(merged_word[13:12]);
        new_a.loop.sp_en = merged_word[16];
      end
      REG_BIT_START: new_a.bit_start = merged_word;
      REG_PLL_K1: new_b.gain.pll_k1 = word_coef(merged_word[CoefW+ShiftW-1:0]);
      REG_PLL_K2: new_b.gain.pll_k2 = word_coef(merged_word[CoefW+ShiftW-1:0]);
      REG_PLL_K3: new_b.gain.pll_k3 = word_coef(merged_word[CoefW+ShiftW-1:0]);
      REG_FLL_K1: new_b.gain.fll_k1 = word_coef(merged_word[CoefW+ShiftW-1:0]);
      REG_FLL_K2: new_b.gain.fll_k2 = word_coef(merged_word[CoefW+ShiftW-1:0]);
      REG_DLL_K1: new_b.gain.dll_k1 = word_coef(merged_word[CoefW+ShiftW-1:0]);
      REG_DLL_K2: new_b.gain.dll_k2 = word_coef(merged_word[CoefW+ShiftW-1:0]);
      REG_AID: begin
        new_b.gain.aid_ratio = merged_word[15:0];
        new_b.gain.aid_shift = merged_word[20:16];
      end
      REG_LOCK_CFG: new_b.status.lock_shift = merged_word[2:0];
      REG_LOCK_THR: begin
        new_b.status.lock_on  = merged_word[15:0];
        new_b.status.lock_off = merged_word[31:16];
      end
      REG_CN0_CFG: begin
        new_a.cn0_shift = merged_word[3:0];
        new_a.cn0_win   = merged_word[6:4];
      end
      REG_CN0_OFFSET: new_b.status.cn0_offset = merged_word[15:0];
      REG_CN0_THR: begin
        new_b.status.cn0_on  = merged_word[15:0];
        new_b.status.cn0_off = merged_word[31:16];
      end
      default: new_a.bs_thr = merged_word[7:0];
    endcase

    a_wr_en   = 1'b0;
    b_wr_en   = 1'b0;
    wr_bank   = shadow_q;
    a_wr_data = new_a;
    b_wr_data = new_b;
    if (state_q == CFG_COPY_WRITE) begin
      a_wr_en   = 1'b1;
      b_wr_en   = 1'b1;
      wr_bank   = copy_bank_q;
      a_wr_data = a_rd_data;
      b_wr_data = b_rd_data;
    end else if (state_q == CFG_ACCESS_DONE && write_ok) begin
      a_wr_en = in_a(idx_q);
      b_wr_en = !in_a(idx_q);
    end
    a_wr_addr = entry(wr_bank, ChanIdxW'(chan_q));
    b_wr_addr = a_wr_addr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CFG_IDLE;
      chan_q <= '0;
      idx_q <= REG_LOOP_CFG;
      shadow_q <= 1'b0;
      pending_q <= '0;
      copy_bank_q <= 1'b0;
      valid_a_q <= '0;
      valid_b_q <= '0;
      ack_q <= 1'b0;
      err_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
      case (state_q)
        CFG_IDLE: begin
          if (copy_found) begin
            chan_q  <= copy_chan;
            state_q <= CFG_COPY_READ;
          end else if (integ.req) begin
            chan_q  <= integ.chan;
            state_q <= (32'(integ.chan) < NumChannels) ? CFG_INTEG_ACTIVE : CFG_INTEG_DONE;
          end else if (reg_bus.req) begin
            chan_q <= req_chan;
            idx_q <= req_idx;
            shadow_q <= !chan_bit(bank.active, req_chan);
            state_q <= req_bad ? CFG_ACK_ERROR : CFG_ACCESS_READ;
          end
        end
        CFG_COPY_READ: begin
          copy_bank_q <= !chan_bit(bank.active, chan_q);
          if (seq_a_read) state_q <= CFG_COPY_WRITE;
        end
        CFG_COPY_WRITE: begin
          valid_a_q[wr_bank][ChanIdxW'(chan_q)] <= read_valid_a_q;
          valid_b_q[wr_bank][ChanIdxW'(chan_q)] <= read_valid_b_q;
          state_q <= CFG_IDLE;
        end
        CFG_ACCESS_READ: begin
          if (seq_a_read || seq_b_read) state_q <= CFG_ACCESS_DONE;
        end
        CFG_ACCESS_DONE: begin
          ack_q   <= 1'b1;
          err_q   <= write_q && !write_ok;
          rdata_q <= write_q ? '0 : current_word;
          if (a_wr_en) valid_a_q[wr_bank][ChanIdxW'(chan_q)] <= 1'b1;
          if (b_wr_en) valid_b_q[wr_bank][ChanIdxW'(chan_q)] <= 1'b1;
          state_q <= CFG_GAP;
        end
        CFG_INTEG_ACTIVE: begin
          if (seq_a_read) state_q <= CFG_INTEG_HOLD;
        end
        CFG_INTEG_HOLD: state_q <= CFG_INTEG_SHADOW;
        CFG_INTEG_SHADOW: begin
          if (seq_a_read) state_q <= CFG_INTEG_DONE;
        end
        CFG_INTEG_DONE: state_q <= CFG_GAP;
        CFG_ACK_ERROR: begin
          ack_q   <= 1'b1;
          err_q   <= 1'b1;
          state_q <= CFG_GAP;
        end
        default: state_q <= CFG_IDLE;
      endcase

      // A copy request sets a copy; the copy write clears it
      if (state_q == CFG_COPY_WRITE) begin
        pending_q[ChanIdxW'(chan_q)] <= 1'b0;
      end
      if (bank.copy_valid && (32'(bank.copy_chan) < NumChannels)) begin
        pending_q[ChanIdxW'(bank.copy_chan)] <= 1'b1;
      end
    end
  end

  // Integration query: the active entry is read first and held
  bit_src_e                integ_src_q;
  logic     [LenCodeW-1:0] integ_len_q;
  logic     [        31:0] integ_start_q;
  logic                    integ_found;
  logic                    active_sync;
  logic                    shadow_sync;

  always_ff @(posedge clk) begin
    if (state_q == CFG_INTEG_HOLD) begin
      integ_src_q   <= cfg_a.loop.bit_src;
      integ_len_q   <= cfg_a.loop.int_len;
      integ_start_q <= cfg_a.bit_start;
    end
  end

  assign integ_found = integ_bs_found && (32'(chan_q) < NumChannels);
  assign active_sync = (integ_src_q == BIT_SYNC) && !integ_found;
  assign shadow_sync = (cfg_a.loop.bit_src == BIT_SYNC) && !integ_found;

  always_comb begin
    integ.ack = (state_q == CFG_INTEG_DONE);
    integ.bit_start = '0;
    integ.len_old = active_sync ? IntegLenW'(1) : IntegLenW'(len_periods(integ_len_q));
    integ.len_new = shadow_sync ? IntegLenW'(1) : IntegLenW'(len_periods(cfg_a.loop.int_len));
    case (integ_src_q)
      BIT_SOFTWARE: integ.bit_start = integ_start_q;
      BIT_SYNC: integ.bit_start = integ_found ? PeriodW'(integ_bs_phase) : '0;
      default: ;
    endcase
    if (32'(chan_q) >= NumChannels) begin
      integ.bit_start = '0;
      integ.len_old   = IntegLenW'(1);
      integ.len_new   = IntegLenW'(1);
    end
  end

  assign reg_bus.ack   = ack_q;
  assign reg_bus.err   = err_q;
  assign reg_bus.rdata = rdata_q;

  // Bank RAMs
  lfg_ram_2p #(
      .DEPTH(Entries),
      .WIDTH($bits(cfg_a_t))
  ) u_bank_a (
      .clk    (clk),
      .rd_en  (a_rd_en),
      .rd_addr(a_rd_addr),
      .rd_data(a_rd_data),
      .wr_en  (a_wr_en),
      .wr_addr(a_wr_addr),
      .wr_data(a_wr_data)
  );

  lfg_ram_2p #(
      .DEPTH(Entries),
      .WIDTH($bits(cfg_b_t))
  ) u_bank_b (
      .clk    (clk),
      .rd_en  (b_rd_en),
      .rd_addr(b_rd_addr),
      .rd_data(b_rd_data),
      .wr_en  (b_wr_en),
      .wr_addr(b_wr_addr),
      .wr_data(b_wr_data)
  );

endmodule
