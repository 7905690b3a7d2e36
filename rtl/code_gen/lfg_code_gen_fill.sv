// Code buffer fill for the acquisition unit
//
// A fill reads the channel's bank entry, then walks the primary code from chip
// 0 through a window generator of its own that leaves out the secondary code.
// Each window's chips go out as 19 beats of eight while the next one is made.
module lfg_code_gen_fill
  import lfg_pkg::*;
  import lfg_code_gen_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
           lfg_fill_if.generator                   fill,
    input  logic                 [NumChannels-1:0] bank_active,
    output logic                                   cfg_rd_req,
    output logic                 [   CfgAddrW-1:0] cfg_rd_addr,
    input  logic                                   cfg_rd_gnt,
    // Only the length, the source and the seeds are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_cfg_t                              cfg_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
           lfg_chip_if.requester                   chip
);

  typedef enum logic [2:0] {
    FILL_IDLE,
    FILL_CFG_REQ,
    FILL_CFG_DATA,
    FILL_RUN,
    FILL_REFUSE
  } fill_state_e;

  localparam int unsigned FillChips = 8;
  localparam int unsigned StrideChips = WindowChips - GroupChips;
  localparam int unsigned StrideBeats = StrideChips / FillChips;
  localparam int unsigned BeatCountW = $clog2(StrideBeats + 1);

  typedef logic [StrideChips-1:0] stride_t;

  fill_state_e                  state_q;
  logic                         up_q;
  logic        [  ChanIdxW-1:0] chan_q;
  logic                         bank_q;
  logic        [     ChipW-1:0] length_q;

  // Window requests
  logic                         req_valid_q;
  logic                         outstanding_q;
  code_state_t                  base_q;
  logic        [ CodeSpanW-1:0] req_left_q;

  // Beat slots
  logic                         cur_valid_q;
  stride_t                      cur_chips_q;
  logic        [BeatCountW-1:0] cur_beats_q;
  logic                         pend_valid_q;
  stride_t                      pend_chips_q;
  logic        [ CodeSpanW-1:0] send_left_q;

  logic                         accept;
  logic                         chan_ok;
  logic                         bank_bit;
  logic                         beat_last;
  logic                         cur_done;
  logic                         cur_free;
  logic        [ FillChips-1:0] beat_mask;

  assign chan_ok = (fill.chan < ChanW'(NumChannels));
  assign bank_bit = |(bank_active & (NumChannels'(1) << fill.chan[ChanIdxW-1:0]));
  assign accept = fill.req_valid && fill.req_ready;

  // Beats
  assign beat_last = (send_left_q <= CodeSpanW'(FillChips));
  assign cur_done = cur_valid_q && ((cur_beats_q == BeatCountW'(1)) || beat_last);
  assign cur_free = !cur_valid_q || cur_done;

  always_comb begin
    for (int position = 0; position < FillChips; position++) begin
      beat_mask[position] = (CodeSpanW'(position) < send_left_q);
    end
  end

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= FILL_IDLE;
      up_q          <= 1'b0;
      req_valid_q   <= 1'b0;
      outstanding_q <= 1'b0;
      cur_valid_q   <= 1'b0;
      pend_valid_q  <= 1'b0;
    end else begin
      up_q <= 1'b1;
      case (state_q)
        FILL_IDLE: begin
          if (accept) begin
            state_q <= chan_ok ? FILL_CFG_REQ : FILL_REFUSE;
          end
        end
        FILL_CFG_REQ: begin
          if (cfg_rd_gnt) begin
            state_q <= FILL_CFG_DATA;
          end
        end
        FILL_CFG_DATA: begin
          state_q <= FILL_RUN;
        end
        FILL_RUN: begin
          if (chip.req_valid && chip.req_ready) begin
            req_valid_q   <= 1'b0;
            outstanding_q <= 1'b1;
          end else if (!req_valid_q && !outstanding_q && !pend_valid_q && (req_left_q != '0)) begin
            req_valid_q <= 1'b1;
          end

          if (chip.rsp_valid) begin
            outstanding_q <= 1'b0;
            if (cur_free && !pend_valid_q) begin
              cur_valid_q <= 1'b1;
            end else begin
              pend_valid_q <= 1'b1;
            end
          end

          if (cur_done) begin
            if (pend_valid_q) begin
              pend_valid_q <= 1'b0;
            end else if (!chip.rsp_valid) begin
              cur_valid_q <= 1'b0;
            end
          end

          if (cur_valid_q && beat_last) begin
            state_q      <= FILL_IDLE;
            req_valid_q  <= 1'b0;
            cur_valid_q  <= 1'b0;
            pend_valid_q <= 1'b0;
          end
        end
        default: begin
          state_q <= FILL_IDLE;
        end
      endcase
    end
  end

  // Request and slot contents
  always_ff @(posedge clk) begin
    if (accept) begin
      chan_q <= fill.chan[ChanIdxW-1:0];
      bank_q <= fill.active ? bank_bit : !bank_bit;
    end

    if (state_q == FILL_CFG_DATA) begin
      length_q      <= cfg_rd_data.code_len;
      req_left_q    <= CodeSpanW'(cfg_rd_data.code_len);
      send_left_q   <= CodeSpanW'(cfg_rd_data.code_len);
      base_q        <= '0;
      base_q.lfsr_a <= cfg_rd_data.memory ? '0 : cfg_rd_data.lfsr_a.seed;
      base_q.lfsr_b <= cfg_rd_data.memory ? '0 : cfg_rd_data.lfsr_b.seed;
    end

    if (chip.req_valid && chip.req_ready) begin
      req_left_q <= (req_left_q <= CodeSpanW'(StrideChips)) ? '0 :
          req_left_q - CodeSpanW'(StrideChips);
    end

    if (chip.rsp_valid) begin
      base_q <= chip.rsp.next;
    end

    // A response goes to the current slot when it is free, else it waits
    if (cur_valid_q) begin
      cur_chips_q <= cur_chips_q >> FillChips;
      cur_beats_q <= cur_beats_q - 1'b1;
      send_left_q <= send_left_q - CodeSpanW'(FillChips);
    end
    if (cur_done && pend_valid_q) begin
      cur_chips_q <= pend_chips_q;
      cur_beats_q <= BeatCountW'(StrideBeats);
    end else if (chip.rsp_valid && cur_free && !pend_valid_q) begin
      cur_chips_q <= chip.rsp.chips[StrideChips-1:0];
      cur_beats_q <= BeatCountW'(StrideBeats);
    end
    if (chip.rsp_valid && !(cur_free && !pend_valid_q)) begin
      pend_chips_q <= chip.rsp.chips[StrideChips-1:0];
    end
  end

  // Configuration read
  assign cfg_rd_req = (state_q == FILL_CFG_REQ);
  assign cfg_rd_addr = {chan_q, bank_q};

  // Window requests, each moving the base 152 chips
  assign chip.req_valid = req_valid_q;
  always_comb begin
    chip.req         = '0;
    chip.req.chan    = ChanW'(chan_q);
    chip.req.bank    = bank_q;
    chip.req.base    = base_q;
    chip.req.advance = WinOffW'(StrideChips);
  end

  // Fill port. Chips past the code length in the last beat are sent as zero.
  assign fill.req_ready = rst_n && up_q && (state_q == FILL_IDLE);
  assign fill.data_valid = ((state_q == FILL_RUN) && cur_valid_q) || (state_q == FILL_REFUSE);
  assign fill.data = (state_q == FILL_RUN) ? (cur_chips_q[FillChips-1:0] & beat_mask) : '0;
  assign fill.data_last = ((state_q == FILL_RUN) && cur_valid_q && beat_last) ||
      (state_q == FILL_REFUSE);
  assign fill.length = (state_q == FILL_REFUSE) ? '0 : length_q;
  assign fill.err = (state_q == FILL_REFUSE);

endmodule
