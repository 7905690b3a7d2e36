// Write data channel of the DMA
//
// Bursts are sent in address order from the flight queue. Beats are read from
// the ring's staging RAM one cycle ahead into a three-entry output buffer, so
// the channel runs at one beat per cycle while wready stays high and no
// staging read depends on wready in the same cycle.
module lfg_dma_wdata
  import lfg_pkg::*;
  import lfg_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Oldest burst whose data is not yet read
    input  logic                 burst_valid,
    input  logic [ RingSelW-1:0] burst_ring,
    input  logic [BurstLenW-1:0] burst_len,
    output logic                 burst_read,

    // Staging read ports, one per ring
    output logic [NumRings-1:0]               stage_rd_en,
    input  logic [NumRings-1:0][AxiDataW-1:0] stage_rd_data,

    // AXI write data
    output logic [  AxiDataW-1:0] wdata,
    output logic [AxiDataW/8-1:0] wstrb,
    output logic                  wlast,
    output logic                  wvalid,
    input  logic                  wready
);

  localparam int unsigned BufDepth = 3;
  localparam int unsigned SlotW = $clog2(BufDepth + 1);

  logic                 reading;
  logic [BurstLenW-1:0] read_left;
  logic [BurstLenW-1:0] left_now;
  logic                 read_go;
  logic                 read_last;

  logic                 pend;
  logic [ RingSelW-1:0] pend_ring;
  logic                 pend_last;

  logic [ BufDepth-1:0] buf_valid;
  logic [ AxiDataW-1:0] buf_data   [BufDepth];
  logic [ BufDepth-1:0] buf_last;
  logic [ BufDepth-1:0] next_valid;
  logic [ AxiDataW-1:0] next_data  [BufDepth];
  logic [ BufDepth-1:0] next_last;
  logic                 pop;
  logic [    SlotW-1:0] push_slot;
  logic [ AxiDataW-1:0] landing;
  logic                 strobe_on;

  // Staging reads, held back while the buffer and the read in flight could fill it
  assign left_now = reading ? read_left : burst_len;
  assign read_last = left_now == BurstLenW'(1);
  assign read_go = burst_valid && !buf_valid[BufDepth-1] && !(buf_valid[BufDepth-2] && pend);
  assign burst_read = read_go && read_last;

  always_comb begin
    for (int ring = 0; ring < NumRings; ring++) begin
      stage_rd_en[ring] = read_go && (burst_ring == RingSelW'(ring));
    end
  end

  always_comb begin
    landing = '0;
    for (int ring = 0; ring < NumRings; ring++) begin
      if (pend_ring == RingSelW'(ring)) begin
        landing = stage_rd_data[ring];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading   <= 1'b0;
      read_left <= '0;
      pend      <= 1'b0;
      pend_ring <= '0;
      pend_last <= 1'b0;
    end else begin
      if (read_go) begin
        reading   <= !read_last;
        read_left <= left_now - 1'b1;
      end
      pend      <= read_go;
      pend_ring <= burst_ring;
      pend_last <= read_last;
    end
  end

  // Output buffer, entry 0 drives the channel
  assign pop = buf_valid[0] && wready;

  always_comb begin
    next_valid = buf_valid;
    next_data  = buf_data;
    next_last  = buf_last;
    if (pop) begin
      for (int entry = 0; entry < BufDepth - 1; entry++) begin
        next_valid[entry] = buf_valid[entry+1];
        next_data[entry]  = buf_data[entry+1];
        next_last[entry]  = buf_last[entry+1];
      end
      next_valid[BufDepth-1] = 1'b0;
    end
    push_slot = '0;
    for (int entry = 0; entry < BufDepth; entry++) begin
      if (next_valid[entry]) begin
        push_slot = SlotW'(entry + 1);
      end
    end
    for (int entry = 0; entry < BufDepth; entry++) begin
      if (pend && (push_slot == SlotW'(entry))) begin
        next_valid[entry] = 1'b1;
        next_data[entry]  = landing;
        next_last[entry]  = pend_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_valid <= '0;
      buf_last  <= '0;
      strobe_on <= 1'b0;
    end else begin
      buf_valid <= next_valid;
      buf_last  <= next_last;
      strobe_on <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    buf_data <= next_data;
  end

  assign wvalid = buf_valid[0];
  assign wdata  = buf_data[0];
  assign wlast  = buf_last[0];
  assign wstrb  = {(AxiDataW / 8) {strobe_on}};

endmodule
