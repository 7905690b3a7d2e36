// APB4 register slave: global registers, interrupts and forwarding to the units
//
// The setup cycle decodes the address. Global and interrupt registers answer in
// the access cycle that follows, and a unit window raises the unit's bus
// request and adds wait states until the unit acknowledges.
module lfg_regs
  import lfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic [ApbAddrW-1:0] paddr,
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [    RegW-1:0] pwdata,
    input  logic [  RegW/8-1:0] pstrb,
    input  logic [         2:0] pprot,
    output logic [    RegW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,

    // Unit buses
    lfg_reg_if.master sample_reg,
    lfg_reg_if.master dma_reg,
    lfg_reg_if.master meas_reg,
    lfg_reg_if.master time_reg,
    lfg_reg_if.master acq_reg,
    lfg_reg_if.master sched_reg,
    lfg_reg_if.master code_reg,
    lfg_reg_if.master loop_reg,
    lfg_reg_if.master rcfg_reg,

    // Interrupt sets
    input logic [           31:0] epoch_set,
    input logic [           31:0] snap_set,
    input logic [           31:0] acq_set,
    input logic [           31:0] time_set,
    input logic [           31:0] err_set,
    input logic [NumChannels-1:0] chan_set,

    // Receiver time
    input logic [TickW-1:0] wr_tick,
    input logic             time_valid,
    input logic             time_lost,

    output logic irq_epoch,
    output logic irq_snapshot,
    output logic irq_acq,
    output logic irq_channel,
    output logic irq_time,
    output logic irq_error
);

  localparam int unsigned NumBuses = 9;
  localparam int unsigned BusIndexW = $clog2(NumBuses);
  localparam int unsigned LocalOffsetW = 9;
  localparam int unsigned PageW = 8;
  localparam int unsigned ChanWindowW = 8;

  typedef enum logic [3:0] {
    TGT_SAMPLE = 4'd0,
    TGT_DMA    = 4'd1,
    TGT_MEAS   = 4'd2,
    TGT_TIME   = 4'd3,
    TGT_ACQ    = 4'd4,
    TGT_SCHED  = 4'd5,
    TGT_CODE   = 4'd6,
    TGT_LOOP   = 4'd7,
    TGT_RCFG   = 4'd8,
    TGT_LOCAL  = 4'd9,
    TGT_NONE   = 4'd10
  } target_e;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_UNIT,
    ST_DONE
  } state_e;

  // Address map, in 256-byte pages. An address that decodes to nothing or is
  // not word aligned answers PSLVERR without reaching any unit.
  localparam logic [ApbAddrW-1:PageW] PageSample = 12'h002;
  localparam logic [ApbAddrW-1:PageW] PageDma = 12'h003;
  localparam logic [ApbAddrW-1:PageW] PageMeas = 12'h004;
  localparam logic [ApbAddrW-1:PageW] PageTime = 12'h005;
  localparam logic [ApbAddrW-1:PageW] PageAcq = 12'h006;
  localparam logic [ApbAddrW-1:PageW] PageRestore = 12'h008;
  localparam logic [ApbAddrW-1:PageW] PageSched = 12'h010;
  localparam int unsigned ChanTopW = ApbAddrW - ChanW - ChanWindowW;
  localparam logic [ChanTopW-1:0] ChanWindows = 5'b00010;
  localparam logic [ChanTopW-1:0] CodeRamWindow = 5'b00100;
  localparam logic [ChanWindowW-1:0] ChanCodeStart = 8'h40;
  localparam logic [ChanWindowW-1:0] ChanLoopStart = 8'h80;
  localparam logic [ChanWindowW-1:0] ChanReconfigStart = 8'he0;

  // One return at the end, so that line coverage counts every arm
  function automatic target_e decode(input logic [ApbAddrW-1:0] addr);
    logic    [      ChanW-1:0] chan;
    logic    [ChanWindowW-1:0] window_offset;
    target_e                   decoded;
    chan          = addr[ChanWindowW+:ChanW];
    window_offset = addr[ChanWindowW-1:0];
    decoded       = TGT_NONE;
    if (addr[1:0] != 2'b00) begin
      decoded = TGT_NONE;
    end else if (addr[ApbAddrW-1:LocalOffsetW] == '0) begin
      decoded = TGT_LOCAL;
    end else begin
      unique case (addr[ApbAddrW-1:PageW])
        PageSample:  decoded = TGT_SAMPLE;
        PageDma:     decoded = TGT_DMA;
        PageMeas:    decoded = TGT_MEAS;
        PageTime:    decoded = TGT_TIME;
        PageAcq:     decoded = TGT_ACQ;
        PageRestore: decoded = TGT_MEAS;
        PageSched:   decoded = TGT_SCHED;
        default: begin
          if (addr[ApbAddrW-1-:ChanTopW] == CodeRamWindow) begin
            decoded = TGT_CODE;
          end else if (addr[ApbAddrW-1-:ChanTopW] == ChanWindows && chan < ChanW'(NumChannels)) begin
            if (window_offset < ChanCodeStart) begin
              decoded = TGT_SCHED;
            end else if (window_offset < ChanLoopStart) begin
              decoded = TGT_CODE;
            end else if (window_offset < ChanReconfigStart) begin
              decoded = TGT_LOOP;
            end else begin
              decoded = TGT_RCFG;
            end
          end
        end
      endcase
    end
    return decoded;
  endfunction

  state_e                                state_q;
  target_e                               target;
  logic    [     NumBuses-1:0]           bus_req_q;
  logic    [     ApbAddrW-1:0]           bus_addr_q;
  logic                                  bus_write_q;
  logic    [         RegW-1:0]           bus_wdata_q;
  logic    [       RegW/8-1:0]           bus_wstrb_q;
  logic    [     NumBuses-1:0]           bus_ack;
  logic    [     NumBuses-1:0]           bus_err;
  logic    [     NumBuses-1:0][RegW-1:0] bus_rdata;
  logic                                  unit_ack;
  logic                                  unit_err;
  logic    [         RegW-1:0]           unit_rdata;

  logic                                  local_access;
  logic                                  local_hit;
  logic    [         RegW-1:0]           local_rdata;
  logic                                  local_err;
  logic    [NumIrqClasses-1:0]           irq;

  logic    [         RegW-1:0]           prdata_q;
  logic                                  pready_q;
  logic                                  pslverr_q;
  logic                                  unused_prot;

  assign unused_prot  = ^pprot;

  // Transfer. The response registers hold PREADY low while the core is in
  // reset.
  // The local test is the decode's own first match, taken straight from the
  // address so that the global read mux does not wait for the full decode
  assign target       = decode(paddr);
  assign local_hit    = (paddr[1:0] == 2'b00) && (paddr[ApbAddrW-1:LocalOffsetW] == '0);
  assign local_access = (state_q == ST_IDLE) && psel && local_hit;

  always_comb begin
    unit_ack   = 1'b0;
    unit_err   = 1'b0;
    unit_rdata = '0;
    for (int bus = 0; bus < NumBuses; bus++) begin
      if (bus_req_q[bus]) begin
        unit_ack   = bus_ack[bus];
        unit_err   = bus_err[bus];
        unit_rdata = bus_rdata[bus];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= ST_IDLE;
      bus_req_q <= '0;
      prdata_q  <= '0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (psel) begin
            if (local_hit || target == TGT_NONE) begin
              state_q   <= ST_DONE;
              pready_q  <= 1'b1;
              pslverr_q <= !local_hit || local_err;
              prdata_q  <= (local_hit && !local_err) ? local_rdata : '0;
            end else begin
              state_q                          <= ST_UNIT;
              bus_req_q[target[BusIndexW-1:0]] <= 1'b1;
            end
          end
        end
        ST_UNIT: begin
          if (unit_ack) begin
            state_q   <= ST_DONE;
            bus_req_q <= '0;
            pready_q  <= 1'b1;
            pslverr_q <= unit_err;
            prdata_q  <= (bus_write_q || unit_err) ? '0 : unit_rdata;
          end
        end
        ST_DONE: begin
          if (psel && penable) begin
            state_q   <= ST_IDLE;
            pready_q  <= 1'b0;
            pslverr_q <= 1'b0;
          end
        end
        // The state register only ever holds a named state
        // verilator coverage_off
        default: state_q <= ST_IDLE;
        // verilator coverage_on
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE && psel) begin
      bus_addr_q  <= paddr;
      bus_write_q <= pwrite;
      bus_wdata_q <= pwdata;
      bus_wstrb_q <= pstrb;
    end
  end

  assign prdata = prdata_q;
  assign pready = pready_q;
  assign pslverr = pslverr_q;

  // Unit buses
  assign sample_reg.req = bus_req_q[BusIndexW'(TGT_SAMPLE)];
  assign sample_reg.write = bus_write_q;
  assign sample_reg.addr = bus_addr_q;
  assign sample_reg.wdata = bus_wdata_q;
  assign sample_reg.wstrb = bus_wstrb_q;
  assign bus_ack[BusIndexW'(TGT_SAMPLE)] = sample_reg.ack;
  assign bus_err[BusIndexW'(TGT_SAMPLE)] = sample_reg.err;
  assign bus_rdata[BusIndexW'(TGT_SAMPLE)] = sample_reg.rdata;

  assign dma_reg.req = bus_req_q[BusIndexW'(TGT_DMA)];
  assign dma_reg.write = bus_write_q;
  assign dma_reg.addr = bus_addr_q;
  assign dma_reg.wdata = bus_wdata_q;
  assign dma_reg.wstrb = bus_wstrb_q;
  assign bus_ack[BusIndexW'(TGT_DMA)] = dma_reg.ack;
  assign bus_err[BusIndexW'(TGT_DMA)] = dma_reg.err;
  assign bus_rdata[BusIndexW'(TGT_DMA)] = dma_reg.rdata;

  assign meas_reg.req = bus_req_q[BusIndexW'(TGT_MEAS)];
  assign meas_reg.write = bus_write_q;
  assign meas_reg.addr = bus_addr_q;
  assign meas_reg.wdata = bus_wdata_q;
  assign meas_reg.wstrb = bus_wstrb_q;
  assign bus_ack[BusIndexW'(TGT_MEAS)] = meas_reg.ack;
  assign bus_err[BusIndexW'(TGT_MEAS)] = meas_reg.err;
  assign bus_rdata[BusIndexW'(TGT_MEAS)] = meas_reg.rdata;

  assign time_reg.req = bus_req_q[BusIndexW'(TGT_TIME)];
  assign time_reg.write = bus_write_q;
  assign time_reg.addr = bus_addr_q;
  assign time_reg.wdata = bus_wdata_q;
  assign time_reg.wstrb = bus_wstrb_q;
  assign bus_ack[BusIndexW'(TGT_TIME)] = time_reg.ack;
  assign bus_err[BusIndexW'(TGT_TIME)] = time_reg.err;
  assign bus_rdata[BusIndexW'(TGT_TIME)] = time_reg.rdata;

  assign acq_reg.req = bus_req_q[BusIndexW'(TGT_ACQ)];
  assign acq_reg.write = bus_write_q;
  assign acq_reg.addr = bus_addr_q;
  assign acq_reg.wdata = bus_wdata_q;
  assign acq_reg.wstrb = bus_wstrb_q;
  assign bus_ack[BusIndexW'(TGT_ACQ)] = acq_reg.ack;
  assign bus_err[BusIndexW'(TGT_ACQ)] = acq_reg.err;
  assign bus_rdata[BusIndexW'(TGT_ACQ)] = acq_reg.rdata;

  assign sched_reg.req = bus_req_q[BusIndexW'(TGT_SCHED)];
  assign sched_reg.write = bus_write_q;
  assign sched_reg.addr = bus_addr_q;
  assign sched_reg.wdata = bus_wdata_q;
  assign sched_reg.wstrb = bus_wstrb_q;
  assign bus_ack[BusIndexW'(TGT_SCHED)] = sched_reg.ack;
  assign bus_err[BusIndexW'(TGT_SCHED)] = sched_reg.err;
  assign bus_rdata[BusIndexW'(TGT_SCHED)] = sched_reg.rdata;

  assign code_reg.req = bus_req_q[BusIndexW'(TGT_CODE)];
  assign code_reg.write = bus_write_q;
  assign code_reg.addr = bus_addr_q;
  assign code_reg.wdata = bus_wdata_q;
  assign code_reg.wstrb = bus_wstrb_q;
  assign bus_ack[BusIndexW'(TGT_CODE)] = code_reg.ack;
  assign bus_err[BusIndexW'(TGT_CODE)] = code_reg.err;
  assign bus_rdata[BusIndexW'(TGT_CODE)] = code_reg.rdata;

  assign loop_reg.req = bus_req_q[BusIndexW'(TGT_LOOP)];
  assign loop_reg.write = bus_write_q;
  assign loop_reg.addr = bus_addr_q;
  assign loop_reg.wdata = bus_wdata_q;
  assign loop_reg.wstrb = bus_wstrb_q;
  assign bus_ack[BusIndexW'(TGT_LOOP)] = loop_reg.ack;
  assign bus_err[BusIndexW'(TGT_LOOP)] = loop_reg.err;
  assign bus_rdata[BusIndexW'(TGT_LOOP)] = loop_reg.rdata;

  assign rcfg_reg.req = bus_req_q[BusIndexW'(TGT_RCFG)];
  assign rcfg_reg.write = bus_write_q;
  assign rcfg_reg.addr = bus_addr_q;
  assign rcfg_reg.wdata = bus_wdata_q;
  assign rcfg_reg.wstrb = bus_wstrb_q;
  assign bus_ack[BusIndexW'(TGT_RCFG)] = rcfg_reg.ack;
  assign bus_err[BusIndexW'(TGT_RCFG)] = rcfg_reg.err;
  assign bus_rdata[BusIndexW'(TGT_RCFG)] = rcfg_reg.rdata;

  // Global registers and interrupts
  lfg_regs_global #(
      .LocalOffsetW(LocalOffsetW)
  ) u_global (
      .clk       (clk),
      .rst_n     (rst_n),
      .access    (local_access),
      .write     (pwrite),
      .offset    (paddr[LocalOffsetW-1:0]),
      .wdata     (pwdata),
      .wstrb     (pstrb),
      .rdata     (local_rdata),
      .err       (local_err),
      .epoch_set (epoch_set),
      .snap_set  (snap_set),
      .acq_set   (acq_set),
      .time_set  (time_set),
      .err_set   (err_set),
      .chan_set  (chan_set),
      .wr_tick   (wr_tick),
      .time_valid(time_valid),
      .time_lost (time_lost),
      .irq       (irq)
  );

  assign irq_epoch    = irq[IRQ_EPOCH];
  assign irq_snapshot = irq[IRQ_SNAPSHOT];
  assign irq_acq      = irq[IRQ_ACQ];
  assign irq_channel  = irq[IRQ_CHANNEL];
  assign irq_time     = irq[IRQ_TIME];
  assign irq_error    = irq[IRQ_ERROR];

endmodule
