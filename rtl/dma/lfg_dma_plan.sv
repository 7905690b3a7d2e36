// Burst planner of one ring
//
// The planner cuts the unit at the head of the ring's unit queue into bursts
// of up to 16 beats that cross neither a 4 KB page nor the ring end. The
// result is held as the ring's candidate until the address arbiter grants it.
module lfg_dma_plan
  import lfg_pkg::*;
  import lfg_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic flush,

    // Ring geometry
    input logic [AxiAddrW-1:BeatBytesW] base,
    input logic [       RingBeatsW-1:0] size_beats,
    input logic [         RingPtrW-1:0] issue_ptr,

    // Unit queue head
    input  logic                  unit_valid,
    input  logic [UnitBeatsW-1:0] unit_beats,
    output logic                  unit_pop,

    // Planned burst
    output logic       cand_valid,
    output dma_burst_t cand,
    input  logic       cand_grant
);

  typedef enum logic [2:0] {
    PLAN_IDLE,
    PLAN_SPAN,
    PLAN_CLAMP,
    PLAN_LEN,
    PLAN_END,
    PLAN_READY
  } plan_state_e;

  localparam int unsigned AddrLoW = RingPtrW - BeatBytesW;
  localparam int unsigned AddrHiW = AxiAddrW - RingPtrW;
  localparam logic [BurstLenW-1:0] BurstMax = BurstLenW'(MaxBurstBeats);

  plan_state_e                  state;
  logic        [UnitBeatsW-1:0] unit_left;

  // Span stage
  logic        [RingBeatsW-1:0] beats_to_end;
  logic        [     AddrLoW:0] addr_lo;

  // Clamp stage
  logic        [   AddrHiW-1:0] addr_hi;
  logic        [ BurstLenW-1:0] clamp_end;
  logic        [ BurstLenW-1:0] clamp_unit;
  logic        [ BurstLenW-1:0] clamp_page;
  logic                         end_near;

  // Length stage
  logic        [ BurstLenW-1:0] len;
  logic                         wraps;
  logic                         last;

  // End stage
  logic        [  RingPtrW-1:0] end_ptr;

  logic        [ BurstLenW-1:0] len_min;
  logic        [  PageBeatsW:0] to_page;

  assign to_page = (PageBeatsW + 1)'(1 << PageBeatsW) - {1'b0, addr_lo[PageBeatsW-1:0]};

  function automatic logic [BurstLenW-1:0] clamp_beats(input logic [RingBeatsW-1:0] beats);
    return (beats >= RingBeatsW'(MaxBurstBeats)) ? BurstMax : beats[BurstLenW-1:0];
  endfunction

  always_comb begin
    len_min = clamp_end;
    if (clamp_unit < len_min) begin
      len_min = clamp_unit;
    end
    if (clamp_page < len_min) begin
      len_min = clamp_page;
    end
  end

  assign unit_pop = (state == PLAN_IDLE) && (unit_left == '0) && unit_valid && !flush;

  // Sequencing
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state     <= PLAN_IDLE;
      unit_left <= '0;
    end else begin
      case (state)
        PLAN_IDLE: begin
          if (unit_left != '0) begin
            state <= PLAN_SPAN;
          end else if (unit_valid) begin
            unit_left <= unit_beats;
            state     <= PLAN_SPAN;
          end
        end
        PLAN_SPAN:  state <= PLAN_CLAMP;
        PLAN_CLAMP: state <= PLAN_LEN;
        PLAN_LEN:   state <= PLAN_END;
        PLAN_END:   state <= PLAN_READY;
        PLAN_READY: begin
          if (cand_grant) begin
            unit_left <= unit_left - UnitBeatsW'(len);
            state     <= PLAN_IDLE;
          end
        end
        default:    state <= PLAN_IDLE;
      endcase
    end
  end

  // Burst arithmetic. A burst takes four register stages to plan (span, clamp,
  // length, end pointer), so no stage holds more than one 25-bit add.
  always_ff @(posedge clk) begin
    case (state)
      PLAN_SPAN: begin
        beats_to_end <= size_beats - RingBeatsW'(issue_ptr[RingPtrW-1:BeatBytesW]);
        addr_lo <= {1'b0, base[RingPtrW-1:BeatBytesW]} + {1'b0, issue_ptr[RingPtrW-1:BeatBytesW]};
      end
      PLAN_CLAMP: begin
        addr_hi    <= base[AxiAddrW-1:RingPtrW] + AddrHiW'(addr_lo[AddrLoW]);
        clamp_page <= clamp_beats(RingBeatsW'(to_page));
        clamp_end  <= clamp_beats(beats_to_end);
        clamp_unit <= clamp_beats(RingBeatsW'(unit_left));
        end_near   <= beats_to_end <= RingBeatsW'(MaxBurstBeats);
      end
      PLAN_LEN: begin
        len <= len_min;
      end
      PLAN_END: begin
        end_ptr <= issue_ptr + (RingPtrW'(len) << BeatBytesW);
        wraps   <= end_near && (len == clamp_end);
        last    <= UnitBeatsW'(len) == unit_left;
      end
      default: ;
    endcase
  end

  assign cand_valid   = (state == PLAN_READY);
  assign cand.addr    = {addr_hi, addr_lo[AddrLoW-1:0]};
  assign cand.len     = len;
  assign cand.last    = last;
  assign cand.end_ptr = wraps ? '0 : end_ptr;

endmodule
