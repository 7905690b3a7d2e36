// Four-phase request and acknowledge crossing for one data word
//
// The source holds the word and raises req, and the destination captures it
// when the synchronized req rises, pulses dst_valid and answers with ack. Each
// reset, and each interval between two resets of one side, must last at least
// 16 cycles of the slower clock.
module lfg_hs_sync #(
    parameter int WIDTH = 32
) (
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             src_valid,
    output logic             src_ready,
    input  logic [WIDTH-1:0] src_data,

    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic             dst_valid,
    output logic [WIDTH-1:0] dst_data
);

  // Source side
  logic             src_up_q;
  logic             req_q;
  logic [WIDTH-1:0] src_data_q;
  logic             ack_at_src;
  logic             armed_at_src;

  // Destination side
  logic             ack_q;
  logic             armed_q;
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;
  logic             req_at_dst;
  logic             src_up_at_dst;

  // Crossings
  lfg_sync2 #(
      .WIDTH(2)
  ) u_sync_to_src (
      .clk(src_clk),
      .d  ({ack_q, armed_q}),
      .q  ({ack_at_src, armed_at_src})
  );

  lfg_sync2 #(
      .WIDTH(2)
  ) u_sync_to_dst (
      .clk(dst_clk),
      .d  ({req_q, src_up_q}),
      .q  ({req_at_dst, src_up_at_dst})
  );

  // Source. The next word is taken once ack has fallen again, and a word is
  // sent only while the destination is seen armed.
  assign src_ready = src_rst_n && src_up_q && armed_at_src && !req_q && !ack_at_src;

  always_ff @(posedge src_clk) begin
    if (!src_rst_n) begin
      src_up_q <= 1'b0;
      req_q    <= 1'b0;
    end else begin
      src_up_q <= 1'b1;
      if (!armed_at_src) begin
        req_q <= 1'b0;
      end else if (src_valid && src_ready) begin
        req_q <= 1'b1;
      end else if (ack_at_src) begin
        req_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_valid && src_ready) begin
      src_data_q <= src_data;
    end
  end

  // Destination. It arms only after it sees the source up and req low, so a
  // reset drops a word in flight and never delivers it twice.
  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n || !src_up_at_dst) begin
      armed_q     <= 1'b0;
      ack_q       <= 1'b0;
      dst_valid_q <= 1'b0;
    end else begin
      dst_valid_q <= 1'b0;
      if (!armed_q) begin
        armed_q <= !req_at_dst;
      end else if (req_at_dst && !ack_q) begin
        ack_q       <= 1'b1;
        dst_valid_q <= 1'b1;
      end else if (!req_at_dst) begin
        ack_q <= 1'b0;
      end
    end
  end

  // The word has been stable for the whole synchronizer delay of req.
  always_ff @(posedge dst_clk) begin
    if (armed_q && req_at_dst && !ack_q) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid = dst_rst_n && dst_valid_q;
  assign dst_data  = dst_data_q;

endmodule
