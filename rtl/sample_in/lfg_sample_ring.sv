// Sample rings, one per band, with the writer and two engine read ports
//
// The writer takes both rings in its cycle and no read is granted then.
// Otherwise each ring serves one read a cycle, so reads of different bands
// are granted together and two reads of one band alternate between the
// engines. Read data leaves a register two cycles after the grant, with the
// width that the writer recorded for the word's ring slot.
module lfg_sample_ring
  import lfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            wr_en,
    input logic [RingAddrW-1:0]            wr_addr,
    input logic [ NumBands-1:0][WordW-1:0] wr_data,
    input logic [ NumBands-1:0]            wr_two_bit,

    lfg_ring_rd_if.ring rd0,
    lfg_ring_rd_if.ring rd1
);

  localparam int unsigned NumPorts = 2;
  localparam int unsigned SlotCodes = 1 << RingSlotW;

  logic [NumPorts-1:0]                 req;
  logic [NumPorts-1:0]                 band;
  logic [NumPorts-1:0][ RingAddrW-1:0] addr;
  logic [NumPorts-1:0]                 gnt;
  logic                                conflict;
  logic                                second_first_q;

  logic [NumBands-1:0]                 ram_req;
  logic [NumBands-1:0][ RingAddrW-1:0] ram_addr;
  logic [NumBands-1:0][     WordW-1:0] ram_rdata;

  logic [NumPorts-1:0]                 read_q;
  logic [NumPorts-1:0]                 read_band_q;
  logic [NumPorts-1:0]                 rvalid_q;
  logic [NumPorts-1:0][     WordW-1:0] rdata_q;

  logic [NumBands-1:0][RingBlocks-1:0] slot_two_bit_q;
  logic [NumBands-1:0][ SlotCodes-1:0] slot_two_bit_padded;
  logic [NumPorts-1:0][ RingSlotW-1:0] read_slot_q;
  logic [NumPorts-1:0]                 slot_two_bit;
  logic [NumPorts-1:0]                 two_bit_q;

  assign req = {rd1.req, rd0.req};
  assign band = {rd1.band, rd0.band};
  assign addr = {rd1.addr, rd0.addr};

  // Arbitration
  assign conflict = (&req) && (band[0] == band[1]);
  assign gnt[0] = rst_n && !wr_en && req[0] && !(conflict && second_first_q);
  assign gnt[1] = rst_n && !wr_en && req[1] && !(conflict && !second_first_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_first_q <= 1'b0;
    end else if (conflict && !wr_en) begin
      second_first_q <= gnt[0];
    end
  end

  assign rd0.gnt = gnt[0];
  assign rd1.gnt = gnt[1];

  // Rings
  for (genvar ring = 0; ring < NumBands; ring++) begin : g_ring
    always_comb begin
      ram_req[ring]  = wr_en;
      ram_addr[ring] = wr_addr;
      if (!wr_en && gnt[0] && (band[0] == ring[0])) begin
        ram_req[ring]  = 1'b1;
        ram_addr[ring] = addr[0];
      end else if (!wr_en && gnt[1] && (band[1] == ring[0])) begin
        ram_req[ring]  = 1'b1;
        ram_addr[ring] = addr[1];
      end
    end

    lfg_ram_sp #(
        .DEPTH(RingWords),
        .WIDTH(WordW)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (ram_req[ring]),
        .we   (wr_en),
        .addr (ram_addr[ring]),
        .wdata(wr_data[ring]),
        .wmask({WordW{1'b1}}),
        .rdata(ram_rdata[ring]),
        // Without a write mask the wrapper is always ready
        /* verilator lint_off PINCONNECTEMPTY */
        .ready()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // Slot widths
  // They are kept through a core reset like the words in the rings, so a slot
  // read after the reset returns the width its word was written with.
  always_ff @(posedge clk) begin
    if (wr_en) begin
      for (int ring = 0; ring < NumBands; ring++) begin
        slot_two_bit_q[ring][wr_addr[RingAddrW-1:WordInBlockW]] <= wr_two_bit[ring];
      end
    end
  end

  // The slot of a granted read is registered first and selected in the next
  // cycle, because the address comes from the scheduler's prefetch and a
  // 160-way select behind it does not fit one cycle. No slot can be written
  // in between, since a read is granted only in a cycle without a write. The
  // slots are padded with zeros to every slot code and indexed, because a
  // slot index can reach past the 160 slots, and a compare of every slot
  // number was built as a chain of 160 selects.
  for (genvar ring = 0; ring < NumBands; ring++) begin : g_padded
    assign slot_two_bit_padded[ring] = SlotCodes'(slot_two_bit_q[ring]);
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_slot_width
    assign slot_two_bit[port] = slot_two_bit_padded[read_band_q[port]][read_slot_q[port]];
  end

  // Read return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q   <= '0;
      rvalid_q <= '0;
    end else begin
      read_q   <= gnt;
      rvalid_q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    read_band_q <= band;
    for (int port = 0; port < NumPorts; port++) begin
      if (gnt[port]) begin
        read_slot_q[port] <= addr[port][RingAddrW-1:WordInBlockW];
      end
      if (read_q[port]) begin
        rdata_q[port]   <= ram_rdata[read_band_q[port]];
        two_bit_q[port] <= slot_two_bit[port];
      end
    end
  end

  assign rd0.rvalid  = rvalid_q[0];
  assign rd1.rvalid  = rvalid_q[1];
  assign rd0.rdata   = rdata_q[0];
  assign rd1.rdata   = rdata_q[1];
  assign rd0.two_bit = two_bit_q[0];
  assign rd1.two_bit = two_bit_q[1];

endmodule
