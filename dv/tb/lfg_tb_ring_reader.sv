// Reader of one DMA ring: programs the ring, follows the published write
// pointer in the AXI memory model, splits the stream into units and checks
// the record framing that every unit must have.
module lfg_tb_ring_reader #(
    parameter int unsigned Ring = 0
) (
    input logic clk
);
  import lfg_pkg::*;

  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned RingRegBase = 'h300 + 'h40 * Ring;
  localparam int unsigned RegBaseLo = RingRegBase + 'h00;
  localparam int unsigned RegBaseHi = RingRegBase + 'h04;
  localparam int unsigned RegSize = RingRegBase + 'h08;
  localparam int unsigned RegWrPtr = RingRegBase + 'h0c;
  localparam int unsigned RegRdPtr = RingRegBase + 'h10;
  localparam int unsigned RegCtrl = RingRegBase + 'h14;
  localparam int unsigned SnapImageBeats = 8;

  longint unsigned base = 0;
  int unsigned size = 0;
  int unsigned rd_ptr = 0;
  int unsigned failures = 0;

  // Units in arrival order, as slices of one beat list
  logic [AxiDataW-1:0] beats[$];
  int unsigned unit_first[$];
  int unsigned unit_beats[$];
  int unsigned unit_next = 0;

  function automatic void fail(input string message);
    failures++;
    $error("ring %0d: %s", Ring, message);
  endfunction

  task automatic setup(input longint unsigned ring_base, input int unsigned ring_size);
    base   = ring_base;
    size   = ring_size;
    rd_ptr = 0;
    apb.write(RegBaseLo, ring_base[31:0]);
    apb.write(RegBaseHi, 32'(ring_base >> 32));
    apb.write(RegSize, ring_size);
    apb.write(RegCtrl, 32'd1);
  endtask

  // After a core reset the ring registers are back at reset and the ring restarts empty
  task automatic restart();
    beats.delete();
    unit_first.delete();
    unit_beats.delete();
    unit_next = 0;
    setup(base, size);
  endtask

  function automatic int unsigned popcount96(input logic [95:0] mask);
    int unsigned count = 0;
    for (int i = 0; i < 96; i++) count += mask[i];
    return count;
  endfunction

  // Length of the unit that starts with this beat, or 0 when the type is unknown
  function automatic int unsigned unit_length(input logic [AxiDataW-1:0] first);
    case (first[3:0])
      REC_HEADER: return 2 + 2 * int'(first[11:4]);
      REC_SNAP:   return 1 + SnapImageBeats;
      REC_ACQ:    return 2;
      default:    return 0;
    endcase
  endfunction

  // Framing of an epoch unit that does not depend on the model
  function automatic void check_epoch_framing(input int unsigned first);
    logic [AxiDataW-1:0] header0;
    logic [AxiDataW-1:0] header1;
    int unsigned count;
    int last_chan;
    header0 = beats[first];
    header1 = beats[first+1];
    count   = header0[11:4];
    if (header0[15:12] != 0 || header1[127:96] != 0) begin
      fail($sformatf("epoch header with reserved bits set: %h %h", header0, header1));
    end
    if (popcount96(header1[95:0]) != count) begin
      fail($sformatf(
           "epoch %0d header counts %0d records, mask %h", header0[95:64], count, header1[95:0]));
    end
    last_chan = -1;
    for (int k = 0; k < count; k++) begin
      logic [AxiDataW-1:0] record0;
      int chan;
      record0 = beats[first+2+2*k];
      chan = record0[14:8];
      if (record0[3:0] != REC_OBS) begin
        fail($sformatf("epoch %0d record %0d has type %0h", header0[95:64], k, record0[3:0]));
      end
      if (record0[15]) begin
        fail($sformatf("epoch %0d record %0d has reserved bits set", header0[95:64], k));
      end
      if (chan <= last_chan || !header1[chan]) begin
        fail($sformatf(
             "epoch %0d record %0d is channel %0d (previous %0d, mask bit %0b)",
             header0[95:64],
             k,
             chan,
             last_chan,
             header1[chan]
             ));
      end
      last_chan = chan;
    end
  endfunction

  // Takes every published beat, splits it into units and moves RD_PTR on
  task automatic poll(output int unsigned new_units);
    bit [31:0] wr_ptr;
    int unsigned first_new;
    int unsigned position;
    new_units = 0;
    apb.read(RegWrPtr, wr_ptr);
    if (wr_ptr % BeatBytes != 0 || wr_ptr >= size) begin
      fail($sformatf("WR_PTR 0x%08h is not a beat offset inside the ring", wr_ptr));
      return;
    end
    if (wr_ptr == rd_ptr) return;
    first_new = beats.size();
    while (rd_ptr != wr_ptr) begin
      longint unsigned address;
      address = base + rd_ptr;
      if (!axi_mem.is_written(address)) begin
        fail($sformatf("published beat at 0x%010h was never written", address));
      end
      beats.push_back(axi_mem.read_beat(address));
      rd_ptr = (rd_ptr + BeatBytes == size) ? 0 : rd_ptr + BeatBytes;
    end
    apb.write(RegRdPtr, rd_ptr);

    // Units never straddle the published pointer
    position = first_new;
    while (position < beats.size()) begin
      int unsigned length;
      length = unit_length(beats[position]);
      if (length == 0) begin
        fail($sformatf("unit with unknown type 0x%0h: %h", beats[position][3:0], beats[position]));
        return;
      end
      if (position + length > beats.size()) begin
        fail($sformatf("unit of %0d beats cut by WR_PTR after %0d", length, beats.size() - position
             ));
        return;
      end
      unit_first.push_back(position);
      unit_beats.push_back(length);
      if (beats[position][3:0] == REC_HEADER) check_epoch_framing(position);
      position += length;
      new_units++;
    end
  endtask

  function automatic int unsigned units_pending();
    return unit_first.size() - unit_next;
  endfunction

  // Hands out the next unit not yet taken
  function automatic void take(output logic [AxiDataW-1:0] unit[$]);
    unit.delete();
    for (int k = 0; k < unit_beats[unit_next]; k++) begin
      unit.push_back(beats[unit_first[unit_next]+k]);
    end
    unit_next++;
  endfunction

endmodule
