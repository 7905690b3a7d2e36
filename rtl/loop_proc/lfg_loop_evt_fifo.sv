// Event FIFO of one engine, payload in a RAM and the channel tags in flops
module lfg_loop_evt_fifo
  import lfg_pkg::*;
  import lfg_loop_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           push,
    input  evt_t                           push_evt,
    output logic                           head_valid,
    output evt_kind_e                      head_kind,
    output logic         [      ChanW-1:0] head_chan,
    output logic                           head_bank,
    input  logic                           pop,
    output evt_payload_u                   pop_payload,
    output logic         [NumChannels-1:0] queued,
    output logic         [            3:0] count
);

  localparam int unsigned PtrW = $clog2(EvtFifoDepth);

  typedef struct packed {
    evt_kind_e        kind;
    logic [ChanW-1:0] chan;
    logic             bank;
  } tag_t;

  tag_t                    tag_q    [EvtFifoDepth];
  logic [EvtFifoDepth-1:0] used_q;
  logic [        PtrW-1:0] wr_ptr_q;
  logic [        PtrW-1:0] rd_ptr_q;
  logic [             3:0] count_q;
  logic                    full;
  logic                    do_push;

  assign full = (count_q == 4'(EvtFifoDepth));
  assign do_push = push && !full;

  // Pointers and tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      used_q   <= '0;
    end else begin
      if (do_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
        used_q[wr_ptr_q] <= 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
        used_q[rd_ptr_q] <= 1'b0;
      end
      count_q <= count_q + 4'(do_push) - 4'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) begin
      tag_q[wr_ptr_q] <= '{kind: push_evt.kind, chan: push_evt.chan, bank: push_evt.bank};
    end
  end

  assign head_valid = (count_q != '0);
  assign head_kind = tag_q[rd_ptr_q].kind;
  assign head_chan = tag_q[rd_ptr_q].chan;
  assign head_bank = tag_q[rd_ptr_q].bank;
  assign count = count_q;

  // Channels with a queued event
  always_comb begin
    queued = '0;
    for (int i = 0; i < EvtFifoDepth; i++) begin
      if (used_q[i] && (32'(tag_q[i].chan) < NumChannels)) begin
        queued[ChanIdxW'(tag_q[i].chan)] = 1'b1;
      end
    end
  end

  // Payload
  lfg_ram_2p #(
      .DEPTH(EvtFifoDepth),
      .WIDTH($bits(evt_payload_u))
  ) u_payload (
      .clk    (clk),
      .rd_en  (pop),
      .rd_addr(rd_ptr_q),
      .rd_data(pop_payload),
      .wr_en  (do_push),
      .wr_addr(wr_ptr_q),
      .wr_data(push_evt.p)
  );

endmodule
