// Register window, code RAM loads and bank copy-forward of the code generator
//
// Channel registers live in the configuration RAM, so a write reads the shadow
// entry, merges the field under the byte strobes, checks the whole entry and
// writes it back. Writes of a locked or marked channel are refused.
module lfg_code_gen_regs
  import lfg_pkg::*;
  import lfg_code_gen_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
           lfg_reg_if.unit                     reg_bus,
           lfg_bank_if.unit                    bank,
    output logic                               cfg_rd_req,
    output logic            [    CfgAddrW-1:0] cfg_rd_addr,
    input  logic                               cfg_rd_gnt,
    input  code_cfg_t                          cfg_rd_data,
    output logic                               cfg_wr_en,
    output logic            [    CfgAddrW-1:0] cfg_wr_addr,
    output code_cfg_t                          cfg_wr_data,
    output logic                               code_req,
    output logic                               code_we,
    output logic            [CodeRamAddrW-1:0] code_addr,
    output logic            [    CodeRamW-1:0] code_wdata,
    output logic            [    CodeRamW-1:0] code_wmask,
    input  logic                               code_gnt,
    input  logic            [    CodeRamW-1:0] code_rd_data
);

  typedef enum logic [2:0] {
    REGS_IDLE,
    REGS_CFG_READ,
    REGS_CFG_DATA,
    REGS_CODE_ACCESS,
    REGS_CODE_DATA,
    REGS_COPY_READ,
    REGS_COPY_DATA
  } regs_state_e;

  localparam logic [ApbAddrW-1:0] ChanWindowBase = 20'h10000;
  localparam logic [ApbAddrW-1:0] CodeWindowBase = 20'h20000;
  localparam int unsigned ChanWindowW = 16;
  localparam int unsigned CodeWindowW = 15;
  localparam int unsigned ChanFieldLsb = 8;
  localparam int unsigned ChanFieldW = 8;
  localparam logic [1:0] CodePart = 2'b01;
  localparam int unsigned PartLsb = 6;
  localparam int unsigned RegIdxLsb = 2;
  localparam int unsigned LaneLsb = 2;
  localparam int unsigned WordLsb = LaneLsb + CodeLaneIdxW;
  localparam int unsigned ByteW = 8;
  localparam int unsigned StrobeW = RegW / ByteW;

  regs_state_e                           state_q;
  logic                                  up_q;
  logic                                  copy_turn_q;
  logic                                  ack_q;
  logic                                  err_q;
  logic        [               RegW-1:0] rdata_q;

  // Access being served
  logic        [CodeWindowW-1:RegIdxLsb] offset_q;
  logic                                  write_q;
  logic        [               RegW-1:0] wdata_q;
  logic        [            StrobeW-1:0] wstrb_q;
  logic        [           ChanIdxW-1:0] chan_q;
  logic                                  shadow_q;
  logic                                  flip_hit_q;
  logic                                  flip_hit;
  logic                                  copy_hit_q;
  logic                                  copy_hit;
  cfg_reg_e                              reg_index;
  logic        [       CodeLaneIdxW-1:0] lane;

  // Decode of a new access
  logic                                  start_access;
  logic                                  addr_aligned;
  logic                                  addr_code;
  logic                                  addr_chan;
  logic        [         ChanFieldW-1:0] addr_chan_num;
  logic        [           ChanIdxW-1:0] addr_chan_idx;
  logic                                  refuse_now;

  // Field update
  logic        [               RegW-1:0] byte_mask;
  logic        [               RegW-1:0] field_old;
  logic        [               RegW-1:0] field_new;
  code_cfg_t                             entry_new;
  logic                                  write_legal;

  // Copy-forward
  logic        [        NumChannels-1:0] copy_pending_q;
  logic        [        NumChannels-1:0] copy_pending_next;
  logic                                  copy_any;
  logic        [           ChanIdxW-1:0] copy_pick;
  logic        [           ChanIdxW-1:0] copy_chan_q;
  logic                                  copy_shadow_q;
  logic                                  copy_flip_hit_q;
  logic                                  copy_flip_hit;
  logic                                  start_copy;

  // Channel bit of a per-channel vector, without reading past its end
  function automatic logic chan_bit(input logic [NumChannels-1:0] vector,
                                    input logic [ChanIdxW-1:0] chan);
    return |(vector & (NumChannels'(1) << chan));
  endfunction

  assign addr_chan_num = reg_bus.addr[ChanFieldLsb+:ChanFieldW];
  assign addr_chan_idx = reg_bus.addr[ChanFieldLsb+:ChanIdxW];
  assign addr_aligned = (reg_bus.addr[1:0] == 2'b00);
  assign addr_code = (reg_bus.addr[ApbAddrW-1:CodeWindowW] ==
                     CodeWindowBase[ApbAddrW-1:CodeWindowW]);
  assign addr_chan = (reg_bus.addr[ApbAddrW-1:ChanWindowW] ==
                      ChanWindowBase[ApbAddrW-1:ChanWindowW]) &&
      (addr_chan_num < ChanFieldW'(NumChannels)) &&
      (reg_bus.addr[PartLsb+:2] == CodePart);

  assign start_access  = up_q && (state_q == REGS_IDLE) && reg_bus.req && !ack_q &&
      !(copy_turn_q && copy_any);
  assign start_copy = up_q && (state_q == REGS_IDLE) && copy_any && !start_access;

  // Answered with an error at once
  assign refuse_now = !addr_aligned || !(addr_code || addr_chan) ||
      (!addr_code && reg_bus.write && chan_bit(
      copy_pending_q | bank.lock, addr_chan_idx
  ));

  // Lowest pending channel
  always_comb begin
    copy_any  = |copy_pending_q;
    copy_pick = '0;
    for (int channel = NumChannels - 1; channel >= 0; channel--) begin
      if (copy_pending_q[channel]) begin
        copy_pick = ChanIdxW'(channel);
      end
    end
  end

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= REGS_IDLE;
      up_q        <= 1'b0;
      copy_turn_q <= 1'b0;
      ack_q       <= 1'b0;
    end else begin
      up_q  <= 1'b1;
      ack_q <= 1'b0;
      case (state_q)
        REGS_IDLE: begin
          if (start_access) begin
            copy_turn_q <= 1'b1;
            if (refuse_now) begin
              ack_q <= 1'b1;
            end else if (addr_code) begin
              state_q <= REGS_CODE_ACCESS;
            end else begin
              state_q <= REGS_CFG_READ;
            end
          end else if (start_copy) begin
            copy_turn_q <= 1'b0;
            state_q     <= REGS_COPY_READ;
          end
        end
        REGS_CFG_READ: begin
          if (cfg_rd_gnt) begin
            state_q <= REGS_CFG_DATA;
          end
        end
        REGS_CFG_DATA: begin
          state_q <= REGS_IDLE;
          ack_q   <= 1'b1;
        end
        REGS_CODE_ACCESS: begin
          if (code_gnt) begin
            state_q <= write_q ? REGS_IDLE : REGS_CODE_DATA;
            ack_q   <= write_q;
          end
        end
        REGS_CODE_DATA: begin
          state_q <= REGS_IDLE;
          ack_q   <= 1'b1;
        end
        REGS_COPY_READ: begin
          if (cfg_rd_gnt) begin
            state_q <= REGS_COPY_DATA;
          end
        end
        default: begin
          state_q <= REGS_IDLE;
        end
      endcase
    end
  end

  // Access registers
  always_ff @(posedge clk) begin
    if (start_access) begin
      offset_q <= reg_bus.addr[CodeWindowW-1:RegIdxLsb];
      write_q  <= reg_bus.write;
      wdata_q  <= reg_bus.wdata;
      wstrb_q  <= reg_bus.wstrb;
      chan_q   <= addr_chan_idx;
    end
    if ((state_q == REGS_CFG_READ) && cfg_rd_gnt) begin
      shadow_q <= !chan_bit(bank.active, chan_q);
    end
    if (start_copy) begin
      copy_chan_q <= copy_pick;
    end
    if ((state_q == REGS_COPY_READ) && cfg_rd_gnt) begin
      copy_shadow_q <= !chan_bit(bank.active, copy_chan_q);
    end
  end

  // A flip of the channel between the read and the write would make our write
  // land in the new active bank, so such a write is dropped.
  assign flip_hit = flip_hit_q || (bank.flip_valid && (bank.flip_chan == ChanW'(chan_q))) ||
      (chan_bit(
      bank.active, chan_q
  ) == shadow_q);
  assign copy_flip_hit = copy_flip_hit_q ||
      (bank.flip_valid && (bank.flip_chan == ChanW'(copy_chan_q))) ||
      (chan_bit(
      bank.active, copy_chan_q
  ) == copy_shadow_q);

  always_ff @(posedge clk) begin
    if (start_access) begin
      flip_hit_q <= bank.flip_valid && (bank.flip_chan == ChanW'(addr_chan_idx));
    end else if (state_q != REGS_IDLE) begin
      flip_hit_q <= flip_hit_q || (bank.flip_valid && (bank.flip_chan == ChanW'(chan_q)));
    end
    copy_flip_hit_q <= (state_q == REGS_COPY_READ) && cfg_rd_gnt && bank.flip_valid &&
        (bank.flip_chan == ChanW'(copy_chan_q));
  end

  // A copy or lock of the channel that arrives while its write is under way
  // refuses the write as well
  assign copy_hit = copy_hit_q || chan_bit(
      copy_pending_q | bank.lock, chan_q
  ) || (bank.copy_valid && (bank.copy_chan == ChanW'(chan_q)));

  always_ff @(posedge clk) begin
    if (start_access) begin
      copy_hit_q <= 1'b0;
    end else if (state_q != REGS_IDLE) begin
      copy_hit_q <= copy_hit;
    end
  end

  // Pending copies. A copy request marks the channel, and its active entry is
  // copied into the shadow between register accesses, taking turns with them.
  always_comb begin
    copy_pending_next = copy_pending_q;
    if ((state_q == REGS_COPY_READ) && cfg_rd_gnt) begin
      copy_pending_next[copy_chan_q] = 1'b0;
    end
    if (bank.copy_valid && (bank.copy_chan < ChanW'(NumChannels))) begin
      copy_pending_next[bank.copy_chan[ChanIdxW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_pending_q <= '0;
    end else begin
      copy_pending_q <= copy_pending_next;
    end
  end

  // Configuration entry update
  assign reg_index = cfg_reg_e'(offset_q[RegIdxLsb+:CfgRegIdxW]);

  always_comb begin
    for (int byte_index = 0; byte_index < StrobeW; byte_index++) begin
      byte_mask[byte_index*ByteW+:ByteW] = {ByteW{wstrb_q[byte_index]}};
    end
    field_old = cfg_reg_read(cfg_rd_data, reg_index);
    field_new = (field_old & ~byte_mask) | (wdata_q & byte_mask);
    entry_new = cfg_reg_write(cfg_rd_data, reg_index, field_new);
    write_legal = ((field_new & ~cfg_reg_mask(reg_index)) == '0) && cfg_legal(entry_new) &&
        !flip_hit && !copy_hit;
  end

  // Configuration RAM ports
  always_comb begin
    cfg_rd_req = (state_q == REGS_CFG_READ) || (state_q == REGS_COPY_READ);
    cfg_rd_addr = (state_q == REGS_COPY_READ) ? {copy_chan_q, chan_bit(bank.active, copy_chan_q)} :
        {chan_q, !chan_bit(bank.active, chan_q)};
    cfg_wr_en = 1'b0;
    cfg_wr_addr = {chan_q, shadow_q};
    cfg_wr_data = entry_new;
    if ((state_q == REGS_CFG_DATA) && write_q && write_legal) begin
      cfg_wr_en = 1'b1;
    end
    if ((state_q == REGS_COPY_DATA) && !copy_flip_hit) begin
      cfg_wr_en   = 1'b1;
      cfg_wr_addr = {copy_chan_q, copy_shadow_q};
      cfg_wr_data = cfg_rd_data;
    end
  end

  // Code RAM port, masked writes through the wrapper
  assign lane = offset_q[LaneLsb+:CodeLaneIdxW];

  always_comb begin
    code_req   = (state_q == REGS_CODE_ACCESS);
    code_we    = write_q;
    code_addr  = offset_q[WordLsb+:CodeRamAddrW];
    code_wdata = {CodeLanes{wdata_q}};
    code_wmask = '0;
    for (int byte_index = 0; byte_index < StrobeW; byte_index++) begin
      code_wmask[lane*RegW+byte_index*ByteW+:ByteW] = {ByteW{wstrb_q[byte_index]}};
    end
  end

  // Response
  always_ff @(posedge clk) begin
    if (start_access) begin
      rdata_q <= '0;
      err_q   <= refuse_now;
    end else if (state_q == REGS_CFG_DATA) begin
      rdata_q <= write_q ? '0 : field_old;
      err_q   <= write_q && !write_legal;
    end else if (state_q == REGS_CODE_DATA) begin
      rdata_q <= code_rd_data[lane*RegW+:RegW];
    end
  end

  assign reg_bus.ack   = rst_n && ack_q;
  assign reg_bus.rdata = rdata_q;
  assign reg_bus.err   = err_q;

endmodule
