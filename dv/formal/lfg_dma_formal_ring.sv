// No-loss properties of one ring for the formal harness, immediate asserts only
module lfg_dma_formal_ring
  import lfg_pkg::*;
  import lfg_dma_pkg::*;
#(
    parameter int unsigned Ring = 0,
    parameter int unsigned TagW = 4,
    parameter int unsigned TrackDepth = 4
) (
    input logic clk,
    input logic live,

    input logic                  accept,
    input logic [      TagW-1:0] accept_tag,
    input logic [UnitBeatsW-1:0] accept_beats,

    input logic                 pub_event,
    input logic                 err_event,
    input logic [InflightW-1:0] inflight,
    input logic [ RingPtrW-1:0] wr_ptr,
    input logic [ RingPtrW-1:0] pub_end,
    input logic [RingSizeW-1:0] size,

    input logic            w_beat,
    input logic [TagW-1:0] w_tag,

    input logic            chosen,
    input logic [TagW-1:0] chosen_tag
);

  localparam int unsigned CountW = 8;
  localparam int unsigned TrackPtrW = $clog2(TrackDepth) + 1;

  // Units in flight, oldest first
  logic [UnitBeatsW-1:0] track_beats[TrackDepth];
  logic [TagW-1:0] track_tag[TrackDepth];
  logic [TrackPtrW-1:0] track_wr = '0;
  logic [TrackPtrW-1:0] track_rd = '0;

  logic [CountW-1:0] accepted = '0;
  logic [CountW-1:0] published = '0;
  logic [CountW-1:0] error_dropped = '0;

  // Beats of the chosen unit seen on the write data channel
  logic [UnitBeatsW-1:0] chosen_beats = '0;
  logic chosen_seen = 1'b0;
  logic [UnitBeatsW-1:0] chosen_written = '0;

  logic [TrackPtrW-1:0] head;
  logic [RingSizeW:0] advance;
  logic [RingSizeW:0] expected_end;

  assign head = track_rd;
  assign advance = (RingSizeW + 1)'(wr_ptr) +
      ((RingSizeW + 1)'(track_beats[head[TrackPtrW-2:0]]) << BeatBytesW);
  assign expected_end = (advance >= (RingSizeW + 1)'(size)) ? advance - (RingSizeW + 1)'(size)
                                                            : advance;

  always_ff @(posedge clk) begin
    if (!live) begin
      track_wr       <= '0;
      track_rd       <= '0;
      accepted       <= '0;
      published      <= '0;
      error_dropped  <= '0;
      chosen_seen    <= 1'b0;
      chosen_written <= '0;
      chosen_beats   <= '0;
    end else begin
      if (accept) begin
        track_beats[track_wr[TrackPtrW-2:0]] <= accept_beats;
        track_tag[track_wr[TrackPtrW-2:0]] <= accept_tag;
        track_wr <= track_wr + 1'b1;
        accepted <= accepted + 1'b1;
        if (chosen && accept_tag == chosen_tag) begin
          chosen_seen  <= 1'b1;
          chosen_beats <= accept_beats;
        end
      end
      if (err_event) begin
        track_rd      <= track_wr;
        error_dropped <= error_dropped + CountW'(inflight);
      end else if (pub_event) begin
        track_rd  <= track_rd + 1'b1;
        published <= published + 1'b1;
      end
      if (chosen && w_beat && w_tag == chosen_tag) begin
        chosen_written <= chosen_written + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (live) begin
      // Every accepted unit is in flight, published or dropped, once
      assert (accepted == published + error_dropped + CountW'(inflight));
      assert (TrackPtrW'(track_wr - track_rd) == TrackPtrW'(inflight));

      // A publish moves the pointer over exactly the oldest unit, after all
      // of its beats were written, and only once
      if (pub_event) begin
        assert (track_wr != track_rd);
        assert (pub_end == RingPtrW'(expected_end));
        if (chosen && track_tag[head[TrackPtrW-2:0]] == chosen_tag) begin
          assert (chosen_written == chosen_beats);
        end
      end

      // Reachability of the cases above on the enabled ring
      if (Ring == RING_OBS) begin
        cover (pub_event && chosen && track_tag[head[TrackPtrW-2:0]] == chosen_tag);
        cover (err_event && inflight >= 2);
      end

      // No beat of the chosen unit is written twice
      if (chosen_seen) begin
        assert (chosen_written <= chosen_beats);
      end else begin
        assert (chosen_written == '0);
      end
    end
  end

endmodule
