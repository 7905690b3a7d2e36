// AXI4 write channel rules of the top level's master and the bench memory,
// including the rules across a core reset
module lfg_tb_axi_check #(
    parameter int unsigned AddrW = 40,
    parameter int unsigned DataW = 128,
    parameter int unsigned IdW   = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [  IdW-1:0] awid,
    input logic [AddrW-1:0] awaddr,
    input logic [      7:0] awlen,
    input logic             awvalid,
    input logic             awready,

    input logic [DataW-1:0] wdata,
    input logic             wlast,
    input logic             wvalid,
    input logic             wready,

    input logic [IdW-1:0] bid,
    input logic [    1:0] bresp,
    input logic           bvalid,
    input logic           bready
);

  // Burst states at a reset, as the specification lists them
  typedef enum int {
    POINT_ADDR_OFFERED,
    POINT_ADDR_ACCEPTED,
    POINT_BEATS_PART,
    POINT_RESPONSE_OUTSTANDING
  } reset_point_e;

  int unsigned failures = 0;

  // The port's reset is the core's synchronized reset. We model it from
  // rst_n with two flops, so the master's flops reset on the third edge
  // after rst_n falls, and the slave is reset directly by rst_n. Checks
  // start once the master has been reset at power-up.
  logic sync_first = 1'b1;
  logic sync_second = 1'b1;
  bit started = 1'b0;
  bit master_was_reset = 1'b0;
  bit master_reset_before = 1'b0;
  bit slave_was_reset = 1'b0;

  // Handshakes since the last reset of either side
  int unsigned aw_lens[$];
  int unsigned early_w_lens[$];
  int unsigned w_done = 0;
  int unsigned w_beat = 0;
  int unsigned b_count = 0;

  // Waits for a handshake, with what was offered
  bit aw_waiting = 1'b0;
  bit w_waiting = 1'b0;
  bit b_waiting = 1'b0;
  logic [IdW-1:0] aw_id_q;
  logic [AddrW-1:0] aw_addr_q;
  logic [7:0] aw_len_q;
  logic [DataW-1:0] w_data_q;
  logic w_last_q;
  logic [IdW-1:0] b_id_q;
  logic [1:0] b_resp_q;

  // Burst states at the first edge of each reset after power-up
  bit in_reset = 1'b1;
  int unsigned resets_seen = 0;
  bit [3:0] points_seen = '0;
  bit [3:0] last_points = '0;
  int unsigned handshakes = 0;

  function automatic void fail(input string message);
    failures++;
    $error("axi_check: %s", message);
  endfunction

  function automatic bit point_hit(input reset_point_e point);
    return points_seen[int'(point)];
  endfunction

  function automatic string point_name(input reset_point_e point);
    case (point)
      POINT_ADDR_OFFERED:  return "address offered";
      POINT_ADDR_ACCEPTED: return "address accepted, no beat sent";
      POINT_BEATS_PART:    return "some beats sent, wlast not sent";
      default:             return "every beat sent, response outstanding";
    endcase
  endfunction

  function automatic void forget();
    aw_lens.delete();
    early_w_lens.delete();
    w_done  = 0;
    w_beat  = 0;
    b_count = 0;
  endfunction

  // Bursts whose address is known and whose beats are all sent
  function automatic int unsigned complete_bursts();
    return (aw_lens.size() < w_done) ? aw_lens.size() : w_done;
  endfunction

  function automatic void take_aw(input int unsigned length);
    aw_lens.push_back(length);
    if (early_w_lens.size() != 0) begin
      int unsigned beats;
      beats = early_w_lens.pop_front();
      if (beats != length) begin
        fail($sformatf(
             "burst %0d of %0d beats had %0d beats sent ahead of its address",
             aw_lens.size() - 1,
             length,
             beats
             ));
      end
    end
  endfunction

  function automatic void take_w(input logic last);
    w_beat++;
    if (w_done < aw_lens.size()) begin
      int unsigned length;
      length = aw_lens[w_done];
      if (w_beat > length) begin
        fail($sformatf("beat %0d of burst %0d beyond its %0d beats", w_beat, w_done, length));
      end else if (last != (w_beat == length)) begin
        fail($sformatf("beat %0d of %0d of burst %0d has wlast %0b", w_beat, length, w_done, last));
      end
    end else if (last) begin
      early_w_lens.push_back(w_beat);
    end
    if (last) begin
      w_done++;
      w_beat = 0;
    end
  endfunction

  function automatic void take_b();
    if (complete_bursts() <= b_count) begin
      fail($sformatf(
           "response %0d with %0d bursts complete since the reset", b_count, complete_bursts()));
    end
    b_count++;
  endfunction

  // Values sampled at each rising edge, before the edge's updates
  always @(posedge clk) begin
    bit master_reset_edge;
    bit slave_reset_edge;
    master_reset_edge = !sync_second;
    slave_reset_edge  = rst_n !== 1'b1;

    if (started) begin
      // Valid low in reset, ready and bvalid low at the slave in reset
      if (master_was_reset && (awvalid !== 1'b0 || wvalid !== 1'b0 || bready !== 1'b0)) begin
        fail($sformatf(
             "master in reset drives awvalid %b wvalid %b bready %b", awvalid, wvalid, bready));
      end
      // The memory's reset is rst_n itself, taken on the edge. It may drop its
      // readies earlier and raise them once rst_n is high, so we judge only
      // the cycles between two edges that both sample rst_n low.
      if (slave_was_reset && slave_reset_edge &&
          (awready !== 1'b0 || wready !== 1'b0 || bvalid !== 1'b0)) begin
        fail($sformatf(
             "slave in reset drives awready %b wready %b bvalid %b", awready, wready, bvalid));
      end

      // First edge out of reset: bready rises, the valids do not
      if (master_reset_before && !master_was_reset && (awvalid !== 1'b0 || wvalid !== 1'b0)) begin
        fail($sformatf("awvalid %b wvalid %b rose on the first edge out of reset", awvalid, wvalid
             ));
      end
      if (!master_was_reset && bready !== 1'b1) fail("bready low out of reset");

      // Valid held with its payload until ready, unless that side was reset
      if (aw_waiting) begin
        if (awvalid !== 1'b1) fail("awvalid fell without a handshake");
        else if (awid !== aw_id_q || awaddr !== aw_addr_q || awlen !== aw_len_q)
          fail("AW payload changed while waiting for awready");
      end
      if (w_waiting) begin
        if (wvalid !== 1'b1) fail("wvalid fell without a handshake");
        else if (wdata !== w_data_q || wlast !== w_last_q)
          fail("W payload changed while waiting for wready");
      end
      if (b_waiting) begin
        if (bvalid !== 1'b1) fail("bvalid fell without a handshake");
        else if (bid !== b_id_q || bresp !== b_resp_q)
          fail("B payload changed while waiting for bready");
      end

      // Handshakes of this edge
      if (awvalid === 1'b1 && awready === 1'b1) begin
        if (awlen > 8'd15) fail($sformatf("burst of %0d beats", awlen + 1));
        take_aw(int'(awlen) + 1);
        handshakes++;
      end
      if (wvalid === 1'b1 && wready === 1'b1) begin
        take_w(wlast);
        handshakes++;
      end
      if (bvalid === 1'b1 && bready === 1'b1) begin
        take_b();
        handshakes++;
      end

      // The bursts' states at the first edge of a reset of either side
      if ((master_reset_edge || slave_reset_edge) && !in_reset) begin
        last_points[POINT_ADDR_OFFERED] = awvalid === 1'b1 && awready !== 1'b1;
        last_points[POINT_ADDR_ACCEPTED] = aw_lens.size() > w_done && w_beat == 0;
        last_points[POINT_BEATS_PART] = w_beat != 0;
        last_points[POINT_RESPONSE_OUTSTANDING] = complete_bursts() > b_count;
        points_seen |= last_points;
        resets_seen++;
        for (int point = 0; point < 4; point++) begin
          if (last_points[point]) begin
            $display("[%0t] axi_check: reset %0d met a burst with %s", $time, resets_seen,
                     point_name(reset_point_e'(point)));
          end
        end
        $display(
            "[%0t] axi_check: reset %0d after %0d addresses, %0d bursts of beats, %0d responses",
            $time, resets_seen, aw_lens.size(), w_done, b_count);
      end
      if (master_reset_edge || slave_reset_edge) forget();
    end
    in_reset = master_reset_edge || slave_reset_edge;

    aw_waiting = awvalid === 1'b1 && awready !== 1'b1 && !master_reset_edge;
    w_waiting = wvalid === 1'b1 && wready !== 1'b1 && !master_reset_edge;
    b_waiting = bvalid === 1'b1 && bready !== 1'b1 && !slave_reset_edge;
    aw_id_q = awid;
    aw_addr_q = awaddr;
    aw_len_q = awlen;
    w_data_q = wdata;
    w_last_q = wlast;
    b_id_q = bid;
    b_resp_q = bresp;
    master_reset_before = master_was_reset;
    master_was_reset = master_reset_edge;
    slave_was_reset = slave_reset_edge;
    if (master_reset_edge) started = 1'b1;
    sync_first  <= rst_n;
    sync_second <= sync_first;
  end

endmodule
