// Configuration layout, register map and LFSR arithmetic of the code generator
package lfg_code_gen_pkg;
  import lfg_pkg::*;

  // Generation groups
  localparam int unsigned GroupChips = 8;
  localparam int unsigned GroupPosW = 3;
  localparam int unsigned WindowGroups = WindowChips / GroupChips;
  localparam int unsigned GroupIdxW = $clog2(WindowGroups);
  localparam int unsigned PowerSteps = 2;
  localparam int unsigned PowerCycles = GroupChips / PowerSteps;

  // Configuration banks
  localparam int unsigned CfgEntries = 2 * NumChannels;
  localparam int unsigned CfgAddrW = ChanIdxW + 1;
  localparam int unsigned CfgRegIdxW = 4;
  localparam int unsigned ResetLenMin = GroupChips;
  localparam int unsigned CodeLenDefault = 1023;
  localparam int unsigned CodeSpanW = ChipW + 1;

  // Code RAM window
  localparam int unsigned CodeLaneW = RegW;
  localparam int unsigned CodeLanes = CodeRamW / CodeLaneW;
  localparam int unsigned CodeLaneIdxW = $clog2(CodeLanes);
  localparam int unsigned ChipInWordW = $clog2(CodeRamW);

  // Seek arithmetic
  localparam int unsigned SeekAdvanceW = 40;
  localparam int unsigned SeekSumW = SeekAdvanceW + 1;
  localparam int unsigned SeekSumLowW = 21;
  localparam int unsigned SeekStepW = $clog2(SeekSumW + 1);
  localparam int unsigned JumpCountW = LfsrW - GroupPosW;

  typedef struct packed {
    logic [LfsrW-1:0] feedback;
    logic [LfsrW-1:0] out_mask;
    logic [LfsrW-1:0] seed;
    logic [ChipW-1:0] reset_len;
  } lfsr_cfg_t;

  typedef struct packed {
    logic                    galois_b;
    logic                    galois_a;
    logic                    combine;
    logic                    memory;
    logic [ChipW-1:0]        code_len;
    logic [CodeRamAddrW-1:0] mem_base;
    lfsr_cfg_t               lfsr_a;
    lfsr_cfg_t               lfsr_b;
    logic [SecIdxW-1:0]      sec_len;
    logic [SecLenMax-1:0]    sec_code;
  } code_cfg_t;

  localparam int unsigned CfgW = $bits(code_cfg_t);

  // Column j holds the image of unit vector j
  typedef logic [LfsrW-1:0][LfsrW-1:0] lfsr_matrix_t;

  typedef enum logic [CfgRegIdxW-1:0] {
    REG_CODE_CFG     = 4'd0,
    REG_CODE_LEN     = 4'd1,
    REG_MEM_BASE     = 4'd2,
    REG_LFSR_A_FB    = 4'd3,
    REG_LFSR_A_OUT   = 4'd4,
    REG_LFSR_A_SEED  = 4'd5,
    REG_LFSR_A_RESET = 4'd6,
    REG_LFSR_B_FB    = 4'd7,
    REG_LFSR_B_OUT   = 4'd8,
    REG_LFSR_B_SEED  = 4'd9,
    REG_LFSR_B_RESET = 4'd10,
    REG_SEC_LEN      = 4'd11,
    REG_SEC_CODE0    = 4'd12,
    REG_SEC_CODE1    = 4'd13,
    REG_SEC_CODE2    = 4'd14,
    REG_SEC_CODE3    = 4'd15
  } cfg_reg_e;

  localparam int unsigned CfgFlagsW = 4;
  localparam int unsigned SecTopW = SecLenMax - 3 * RegW;

  function automatic code_cfg_t cfg_default();
    code_cfg_t cfg;
    cfg = '0;
    cfg.code_len = ChipW'(CodeLenDefault);
    cfg.lfsr_a.reset_len = ChipW'(CodeLenDefault);
    cfg.lfsr_b.reset_len = ChipW'(CodeLenDefault);
    cfg.sec_len = SecIdxW'(1);
    return cfg;
  endfunction

  // One chip of one register
  function automatic logic [LfsrW-1:0] lfsr_step(
      input logic [LfsrW-1:0] state, input logic [LfsrW-1:0] feedback, input logic galois);
    if (galois) begin
      return (state >> 1) ^ (state[0] ? feedback : '0);
    end
    return {state[LfsrW-2:0], ^(state & feedback)};
  endfunction

  function automatic logic [LfsrW-1:0] matrix_apply(input lfsr_matrix_t matrix,
                                                    input logic [LfsrW-1:0] state);
    logic [LfsrW-1:0] result;
    result = '0;
    for (int column = 0; column < LfsrW; column++) begin
      result ^= state[column] ? matrix[column] : '0;
    end
    return result;
  endfunction

  // Register view of one bank entry
  function automatic logic [RegW-1:0] cfg_reg_read(input code_cfg_t cfg, input cfg_reg_e index);
    logic [RegW-1:0] value;
    value = '0;
    case (index)
      REG_CODE_CFG: value[CfgFlagsW-1:0] = {cfg.galois_b, cfg.galois_a, cfg.combine, cfg.memory};
      REG_CODE_LEN: value[ChipW-1:0] = cfg.code_len;
      REG_MEM_BASE: value[CodeRamAddrW-1:0] = cfg.mem_base;
      REG_LFSR_A_FB: value[LfsrW-1:0] = cfg.lfsr_a.feedback;
      REG_LFSR_A_OUT: value[LfsrW-1:0] = cfg.lfsr_a.out_mask;
      REG_LFSR_A_SEED: value[LfsrW-1:0] = cfg.lfsr_a.seed;
      REG_LFSR_A_RESET: value[ChipW-1:0] = cfg.lfsr_a.reset_len;
      REG_LFSR_B_FB: value[LfsrW-1:0] = cfg.lfsr_b.feedback;
      REG_LFSR_B_OUT: value[LfsrW-1:0] = cfg.lfsr_b.out_mask;
      REG_LFSR_B_SEED: value[LfsrW-1:0] = cfg.lfsr_b.seed;
      REG_LFSR_B_RESET: value[ChipW-1:0] = cfg.lfsr_b.reset_len;
      REG_SEC_LEN: value[SecIdxW-1:0] = cfg.sec_len;
      REG_SEC_CODE0: value = cfg.sec_code[0+:RegW];
      REG_SEC_CODE1: value = cfg.sec_code[RegW+:RegW];
      REG_SEC_CODE2: value = cfg.sec_code[2*RegW+:RegW];
      default: value[SecTopW-1:0] = cfg.sec_code[3*RegW+:SecTopW];
    endcase
    return value;
  endfunction

  // Bits that a register holds; any other bit written as one is illegal
  function automatic logic [RegW-1:0] cfg_reg_mask(input cfg_reg_e index);
    case (index)
      REG_CODE_CFG: return RegW'((1 << CfgFlagsW) - 1);
      REG_MEM_BASE: return RegW'((1 << CodeRamAddrW) - 1);
      REG_SEC_LEN: return RegW'((1 << SecIdxW) - 1);
      REG_SEC_CODE0, REG_SEC_CODE1, REG_SEC_CODE2: return '1;
      REG_SEC_CODE3: return RegW'((1 << SecTopW) - 1);
      default: return RegW'((1 << LfsrW) - 1);
    endcase
  endfunction

  function automatic code_cfg_t cfg_reg_write(input code_cfg_t cfg, input cfg_reg_e index,
                                              input logic [RegW-1:0] value);
    code_cfg_t result;
    result = cfg;
    case (index)
      REG_CODE_CFG:
      {result.galois_b, result.galois_a, result.combine, result.memory} = value[CfgFlagsW-1:0];
      REG_CODE_LEN: result.code_len = value[ChipW-1:0];
      REG_MEM_BASE: result.mem_base = value[CodeRamAddrW-1:0];
      REG_LFSR_A_FB: result.lfsr_a.feedback = value[LfsrW-1:0];
      REG_LFSR_A_OUT: result.lfsr_a.out_mask = value[LfsrW-1:0];
      REG_LFSR_A_SEED: result.lfsr_a.seed = value[LfsrW-1:0];
      REG_LFSR_A_RESET: result.lfsr_a.reset_len = value[ChipW-1:0];
      REG_LFSR_B_FB: result.lfsr_b.feedback = value[LfsrW-1:0];
      REG_LFSR_B_OUT: result.lfsr_b.out_mask = value[LfsrW-1:0];
      REG_LFSR_B_SEED: result.lfsr_b.seed = value[LfsrW-1:0];
      REG_LFSR_B_RESET: result.lfsr_b.reset_len = value[ChipW-1:0];
      REG_SEC_LEN: result.sec_len = value[SecIdxW-1:0];
      REG_SEC_CODE0: result.sec_code[0+:RegW] = value;
      REG_SEC_CODE1: result.sec_code[RegW+:RegW] = value;
      REG_SEC_CODE2: result.sec_code[2*RegW+:RegW] = value;
      default: result.sec_code[3*RegW+:SecTopW] = value[SecTopW-1:0];
    endcase
    return result;
  endfunction

  // Words of the code RAM that a memory code occupies, rounded up
  function automatic logic [CodeSpanW-1:0] cfg_mem_words(input logic [ChipW-1:0] code_len);
    return CodeSpanW'((CodeSpanW'(code_len) + CodeSpanW'(CodeRamW - 1)) >> ChipInWordW);
  endfunction

  // Galois, combine and the secondary code bits cannot be illegal
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cfg_legal(input code_cfg_t cfg);
    /* verilator lint_on UNUSEDSIGNAL */
    logic legal;
    logic [CodeSpanW-1:0] mem_end;
    mem_end = CodeSpanW'(cfg.mem_base) + cfg_mem_words(cfg.code_len);
    legal   = (cfg.code_len >= ChipW'(CodeLenMin)) && (cfg.code_len <= ChipW'(CodeLenMax));
    legal &= (cfg.lfsr_a.reset_len >= ChipW'(ResetLenMin));
    legal &= (cfg.lfsr_b.reset_len >= ChipW'(ResetLenMin));
    legal &= (cfg.sec_len >= SecIdxW'(1)) && (cfg.sec_len <= SecIdxW'(SecLenMax));
    legal &= !cfg.memory || (mem_end <= CodeSpanW'(CodeRamWords));
    return legal;
  endfunction

endpackage
