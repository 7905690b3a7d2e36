// Sizes, register indices and burst records of the DMA
package lfg_dma_pkg;
  import lfg_pkg::*;

  // Staging and bursts
  localparam int unsigned StageDepthDefault = 64;
  localparam int unsigned UnitQueueDepth = 8;
  localparam int unsigned UnitQueuePtrW = $clog2(UnitQueueDepth) + 1;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned BurstLenW = $clog2(MaxBurstBeats) + 1;
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned FlightPtrW = $clog2(MaxOutstanding) + 1;
  localparam int unsigned BeatBytesW = 4;
  localparam int unsigned PageBeatsW = 8;

  // Ring geometry in bytes
  localparam int unsigned RingPtrW = 24;
  localparam int unsigned RingSizeW = RingPtrW + 1;
  localparam int unsigned RingCalcW = RingSizeW + 1;
  localparam int unsigned RingBeatsW = RingSizeW - BeatBytesW;
  localparam logic [RingSizeW-1:0] RingSizeMin = RingSizeW'(64);
  localparam logic [RingSizeW-1:0] RingSizeMax = RingSizeW'(1) << RingPtrW;
  localparam int unsigned InflightW = 16;
  localparam int unsigned RingSelW = $clog2(NumRings);

  // AXI constants
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSizeBeat = 3'd4;
  localparam logic [3:0] AxiCacheBufferable = 4'b0011;

  // Register word index within a ring's 0x40 window
  typedef enum logic [3:0] {
    DMA_BASE_LO   = 4'd0,
    DMA_BASE_HI   = 4'd1,
    DMA_SIZE      = 4'd2,
    DMA_WR_PTR    = 4'd3,
    DMA_RD_PTR    = 4'd4,
    DMA_CTRL      = 4'd5,
    DMA_STATUS    = 4'd6,
    DMA_THRESHOLD = 4'd7,
    DMA_DROPS     = 4'd8,
    DMA_FILL      = 4'd9
  } dma_reg_e;

  localparam int unsigned RegIndexW = 4;
  localparam int unsigned RingWindowW = 6;

  // Burst offered by a ring for the write address channel
  typedef struct packed {
    logic [AxiAddrW-1:BeatBytesW] addr;
    logic [BurstLenW-1:0]         len;
    logic                         last;
    logic [RingPtrW-1:0]          end_ptr;
  } dma_burst_t;

  // Burst between its address handshake and its response
  typedef struct packed {
    logic [RingSelW-1:0]  ring;
    logic [BurstLenW-1:0] len;
    logic                 last;
    logic [RingPtrW-1:0]  end_ptr;
    logic                 gen;
  } dma_flight_t;

endpackage
