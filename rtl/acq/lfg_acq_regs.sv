// Acquisition register window: search settings, commands and readback
module lfg_acq_regs
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lfg_reg_if.unit reg_bus,

    // Unit state
    input logic                   time_valid,
    input logic                   capturing,
    input logic                   snap_valid,
    input logic                   snap_stale,
    input logic [   SnapNumW-1:0] snap_num,
    input logic [      TickW-1:0] snap_tick,
    input logic                   searching,
    input logic                   fill_done,
    input logic [     CauseW-1:0] search_cause,
    input logic [   NumBands-1:0] band_result,
    input logic                   handover_busy,
    input logic                   result_valid,
    input logic [     CauseW-1:0] handover_cause,
    input logic [ 2*AxiDataW-1:0] result,
    input logic [      FreqW-1:0] used_centre,
    input logic [  HalfChipW-1:0] used_first,
    input logic [CycleCountW-1:0] cycles,

    // Commands, pulsed in the accepting cycle
    output logic             capture_cmd,
    output logic             search_cmd,
    output logic             handover_cmd,
    output logic [ChanW-1:0] handover_chan,
    output logic [      1:0] handover_peak,

    output search_cfg_t               cfg,
    output logic        [  FreqW-1:0] aid_car_ratio,
    output logic        [   RegW-1:0] aid_code_ratio,
    output logic        [       15:0] aid_code_offset,
    output logic                      aid_centre,
    output logic                      aid_phase,
    output logic        [  FreqW-1:0] ho_code_nom,
    output logic        [       15:0] ho_ratio,
    output logic        [        4:0] ho_shift,
    output logic        [PeriodW-1:0] ho_period
);

  localparam int unsigned OffsetW = 8;
  localparam logic [OffsetW-1:0] OffCmd = 8'h00;
  localparam logic [OffsetW-1:0] OffState = 8'h04;
  localparam logic [OffsetW-1:0] OffTickLo = 8'h08;
  localparam logic [OffsetW-1:0] OffTickHi = 8'h0c;
  localparam logic [OffsetW-1:0] OffSearchCfg = 8'h10;
  localparam logic [OffsetW-1:0] OffCentre = 8'h14;
  localparam logic [OffsetW-1:0] OffStep = 8'h18;
  localparam logic [OffsetW-1:0] OffBins = 8'h1c;
  localparam logic [OffsetW-1:0] OffFirst = 8'h20;
  localparam logic [OffsetW-1:0] OffCount = 8'h24;
  localparam logic [OffsetW-1:0] OffIntegration = 8'h28;
  localparam logic [OffsetW-1:0] OffTag = 8'h2c;
  localparam logic [OffsetW-1:0] OffAidCar = 8'h30;
  localparam logic [OffsetW-1:0] OffAidCode = 8'h34;
  localparam logic [OffsetW-1:0] OffAidOffset = 8'h38;
  localparam logic [OffsetW-1:0] OffHandover = 8'h40;
  localparam logic [OffsetW-1:0] OffHoCodeNom = 8'h44;
  localparam logic [OffsetW-1:0] OffHoAid = 8'h48;
  localparam logic [OffsetW-1:0] OffHoPeriod = 8'h4c;
  localparam logic [OffsetW-1:0] OffUsedCentre = 8'h50;
  localparam logic [OffsetW-1:0] OffUsedFirst = 8'h54;
  localparam logic [OffsetW-1:0] OffCycles = 8'h58;
  localparam logic [OffsetW-1:0] OffResult = 8'h80;

  localparam logic [RegW-1:0] SearchCfgMask = 32'h0031_7f0d;
  localparam logic [RegW-1:0] IntegrationMask = 32'h0000_0777;
  localparam logic [RegW-1:0] HoAidMask = 32'h001f_ffff;
  localparam logic [RegW-1:0] StepReset = 32'd52480;
  localparam logic [RegW-1:0] BinsReset = 32'd21;
  localparam logic [RegW-1:0] CountReset = 32'd2046;
`ifdef LFG_REDUCED
  localparam logic [RegW-1:0] IntegrationReset = 32'h011;
`else
  localparam logic [RegW-1:0] IntegrationReset = 32'h041;
`endif
  localparam logic [RegW-1:0] HoCodeNomReset = 32'h0666_6666;
  localparam logic [RegW-1:0] HoAidReset = 32'h0008_0000;
  localparam logic [4:0] HoShiftMin = 5'd8;
  localparam logic [RegW-1:0] BinsMask = 32'h0000_007f;
  localparam logic [RegW-1:0] PhaseMask = 32'h0000_7fff;
  localparam logic [RegW-1:0] HalfWordMask = 32'h0000_ffff;

  // Fields
  localparam int unsigned CmdCapture = 0;
  localparam int unsigned CmdSearch = 1;
  localparam int unsigned CfgBand = 0;
  localparam int unsigned CfgModeLow = 2;
  localparam int unsigned CfgChanLow = 8;
  localparam int unsigned CfgActive = 16;
  localparam int unsigned CfgAidCentre = 20;
  localparam int unsigned CfgAidPhase = 21;
  localparam logic [1:0] ModeNone = 2'd3;
  localparam int unsigned IntCohLow = 0;
  localparam int unsigned IntNoncohLow = 4;
  localparam int unsigned IntShiftLow = 8;
  localparam int unsigned HoPeakLow = 8;
  localparam int unsigned PeakCountLow = 5;
  localparam int unsigned HoShiftLow = 16;
  localparam int unsigned ResultWords = 8;

  logic               ack_q;
  logic [   RegW-1:0] rdata_q;
  logic               err_q;
  logic               access;
  logic [OffsetW-1:0] offset;
  logic [   RegW-1:0] byte_mask;

  logic [   RegW-1:0] search_cfg_q;
  logic [   RegW-1:0] centre_q;
  logic [   RegW-1:0] step_q;
  logic [   RegW-1:0] bins_q;
  logic [   RegW-1:0] first_q;
  logic [   RegW-1:0] count_q;
  logic [   RegW-1:0] integration_q;
  logic [   RegW-1:0] tag_q;
  logic [   RegW-1:0] aid_car_q;
  logic [   RegW-1:0] aid_code_q;
  logic [   RegW-1:0] aid_offset_q;
  logic [   RegW-1:0] ho_code_nom_q;
  logic [   RegW-1:0] ho_aid_q;
  logic [   RegW-1:0] ho_period_q;

  logic [   RegW-1:0] merged;
  logic               write_ok;
  logic               read_ok;
  logic [   RegW-1:0] read_value;
  logic               capture_ok;
  logic               search_ok;
  logic               handover_ok;
  logic [   RegW-1:0] state_word;

  function automatic logic [RegW-1:0] merge(
      input logic [RegW-1:0] old, input logic [RegW-1:0] value, input logic [RegW-1:0] mask);
    return (old & ~mask) | (value & mask);
  endfunction

  assign access = reg_bus.req && !ack_q;
  assign offset = reg_bus.addr[OffsetW-1:0];

  always_comb begin
    for (int lane = 0; lane < RegW / 8; lane++) begin
      byte_mask[8*lane+:8] = {8{reg_bus.wstrb[lane]}};
    end
  end

  // Command checks
  assign handover_chan = reg_bus.wdata[ChanW-1:0] & byte_mask[ChanW-1:0];
  assign handover_peak = reg_bus.wdata[HoPeakLow+:2] & byte_mask[HoPeakLow+:2];
  assign capture_ok = !capturing && !searching && !handover_busy && time_valid;
  assign search_ok = !capturing && !searching && snap_valid
      && (!(search_cfg_q[CfgAidCentre] || search_cfg_q[CfgAidPhase]) || band_result[!search_cfg_q[CfgBand]]);
  assign handover_ok = !handover_busy && result_valid && !snap_stale
      && (handover_peak < result[PeakCountLow+:2]) && (handover_chan < ChanW'(NumChannels));

  assign state_word = {
    6'd0,
    band_result,
    snap_num,
    1'b0,
    handover_cause,
    1'b0,
    search_cause,
    2'd0,
    snap_stale,
    handover_busy,
    fill_done,
    searching,
    capturing,
    snap_valid
  };

  // Write decode with range checks
  always_comb begin
    logic [2:0] coh;
    logic [2:0] noncoh;
    write_ok = 1'b0;
    merged   = '0;
    coh      = '0;
    noncoh   = '0;
    unique case (offset)
      OffCmd: begin
        merged = reg_bus.wdata & byte_mask;
        write_ok = !(merged[CmdCapture] && merged[CmdSearch]) && (!merged[CmdCapture] || capture_ok)
            && (!merged[CmdSearch] || search_ok);
      end
      OffSearchCfg: begin
        merged = merge(search_cfg_q, reg_bus.wdata, byte_mask) & SearchCfgMask;
        write_ok = (merged[CfgModeLow+:2] != ModeNone) && (merged[CfgChanLow+:ChanW] < ChanW'(NumChannels));
      end
      OffCentre, OffStep, OffAidCar, OffAidCode, OffHoCodeNom, OffHoPeriod: write_ok = 1'b1;
      OffBins: begin
        merged   = merge(bins_q, reg_bus.wdata, byte_mask) & BinsMask;
        write_ok = merged[0];
      end
      OffFirst: begin
        merged   = merge(first_q, reg_bus.wdata, byte_mask) & PhaseMask;
        write_ok = merged < {17'd0, HalfChipsMax};
      end
      OffCount: begin
        merged   = merge(count_q, reg_bus.wdata, byte_mask) & PhaseMask;
        write_ok = (merged != '0) && (merged <= {17'd0, HalfChipsMax});
      end
      OffIntegration: begin
        merged = merge(integration_q, reg_bus.wdata, byte_mask) & IntegrationMask;
        coh = merged[IntCohLow+:CohW];
        noncoh = merged[IntNoncohLow+:NoncohW];
        write_ok = (coh == 3'd1 || coh == 3'd2 || coh == 3'd4) && (noncoh != '0)
            && (noncoh <= 3'd4) && ((6'(coh) * 6'(noncoh)) <= 6'(AcqSnapshotMs));
      end
      OffTag, OffAidOffset:                                                 write_ok = 1'b1;
      OffHandover:                                                          write_ok = handover_ok;
      OffHoAid: begin
        merged   = merge(ho_aid_q, reg_bus.wdata, byte_mask) & HoAidMask;
        write_ok = merged[HoShiftLow+:5] >= HoShiftMin;
      end
      default:                                                              write_ok = 1'b0;
    endcase
  end

  // Read decode
  always_comb begin
    read_ok    = 1'b1;
    read_value = '0;
    if (offset >= OffResult && offset < OffResult + OffsetW'(4 * ResultWords)) begin
      read_value = result[32*offset[4:2]+:32];
    end else begin
      unique case (offset)
        OffState: read_value = state_word;
        OffTickLo: read_value = snap_tick[31:0];
        OffTickHi: read_value = {16'd0, snap_tick[TickW-1:32]};
        OffSearchCfg: read_value = search_cfg_q;
        OffCentre: read_value = centre_q;
        OffStep: read_value = step_q;
        OffBins: read_value = bins_q;
        OffFirst: read_value = first_q;
        OffCount: read_value = count_q;
        OffIntegration: read_value = integration_q;
        OffTag: read_value = tag_q;
        OffAidCar: read_value = aid_car_q;
        OffAidCode: read_value = aid_code_q;
        OffAidOffset: read_value = aid_offset_q;
        OffHoCodeNom: read_value = ho_code_nom_q;
        OffHoAid: read_value = ho_aid_q;
        OffHoPeriod: read_value = ho_period_q;
        OffUsedCentre: read_value = used_centre;
        OffUsedFirst: read_value = {17'd0, used_first};
        OffCycles: read_value = cycles;
        default: read_ok = 1'b0;
      endcase
    end
  end

  // Bus response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q <= access;
      if (access) begin
        err_q   <= (reg_bus.addr[1:0] != 2'd0) || (reg_bus.write ? !write_ok : !read_ok);
        rdata_q <= reg_bus.write ? '0 : read_value;
      end
    end
  end

  assign reg_bus.ack   = ack_q;
  assign reg_bus.rdata = rdata_q;
  assign reg_bus.err   = err_q;

  // Registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_cfg_q  <= '0;
      centre_q      <= '0;
      step_q        <= StepReset;
      bins_q        <= BinsReset;
      first_q       <= '0;
      count_q       <= CountReset;
      integration_q <= IntegrationReset;
      tag_q         <= '0;
      aid_car_q     <= '0;
      aid_code_q    <= '0;
      aid_offset_q  <= '0;
      ho_code_nom_q <= HoCodeNomReset;
      ho_aid_q      <= HoAidReset;
      ho_period_q   <= '0;
    end else if (access && reg_bus.write && write_ok && reg_bus.addr[1:0] == 2'd0) begin
      unique case (offset)
        OffSearchCfg: search_cfg_q <= merged;
        OffCentre: centre_q <= merge(centre_q, reg_bus.wdata, byte_mask);
        OffStep: step_q <= merge(step_q, reg_bus.wdata, byte_mask);
        OffBins: bins_q <= merged;
        OffFirst: first_q <= merged;
        OffCount: count_q <= merged;
        OffIntegration: integration_q <= merged;
        OffTag: tag_q <= merge(tag_q, reg_bus.wdata, byte_mask) & HalfWordMask;
        OffAidCar: aid_car_q <= merge(aid_car_q, reg_bus.wdata, byte_mask);
        OffAidCode: aid_code_q <= merge(aid_code_q, reg_bus.wdata, byte_mask);
        OffAidOffset: aid_offset_q <= merge(aid_offset_q, reg_bus.wdata, byte_mask) & HalfWordMask;
        OffHoCodeNom: ho_code_nom_q <= merge(ho_code_nom_q, reg_bus.wdata, byte_mask);
        OffHoAid: ho_aid_q <= merged;
        OffHoPeriod: ho_period_q <= merge(ho_period_q, reg_bus.wdata, byte_mask);
        default: ;
      endcase
    end
  end

  // Commands
  always_comb begin
    logic command_write;
    command_write = access && reg_bus.write && write_ok && reg_bus.addr[1:0] == 2'd0;
    capture_cmd   = command_write && offset == OffCmd && merged[CmdCapture];
    search_cmd    = command_write && offset == OffCmd && merged[CmdSearch];
    handover_cmd  = command_write && offset == OffHandover;
  end


  // Settings
  assign cfg.band        = search_cfg_q[CfgBand];
  assign cfg.mode        = sig_mode_e'(search_cfg_q[CfgModeLow+:2]);
  assign cfg.chan        = search_cfg_q[CfgChanLow+:ChanW];
  assign cfg.active      = search_cfg_q[CfgActive];
  assign cfg.centre      = centre_q;
  assign cfg.step        = step_q;
  assign cfg.bin_count   = bins_q[BinW-1:0];
  assign cfg.first       = first_q[HalfChipW-1:0];
  assign cfg.count       = count_q[HalfChipW-1:0];
  assign cfg.coh         = integration_q[IntCohLow+:CohW];
  assign cfg.noncoh      = integration_q[IntNoncohLow+:NoncohW];
  assign cfg.shift       = integration_q[IntShiftLow+:ShiftW];
  assign cfg.tag         = tag_q[TagW-1:0];

  assign aid_car_ratio   = aid_car_q;
  assign aid_code_ratio  = aid_code_q;
  assign aid_code_offset = aid_offset_q[15:0];
  assign aid_centre      = search_cfg_q[CfgAidCentre];
  assign aid_phase       = search_cfg_q[CfgAidPhase];
  assign ho_code_nom     = ho_code_nom_q;
  assign ho_ratio        = ho_aid_q[15:0];
  assign ho_shift        = ho_aid_q[HoShiftLow+:5];
  assign ho_period       = ho_period_q;

endmodule
