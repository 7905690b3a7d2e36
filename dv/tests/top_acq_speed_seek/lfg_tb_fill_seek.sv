// Seek and code fill timing at the code generator, bound into the top-level bench
module lfg_tb_fill_seek (
    input logic clk,
    input logic rst_n,
    input logic seek_req_valid,
    input logic seek_req_ready,
    input logic seek_rsp_valid,
    input logic fill_req_valid,
    input logic fill_req_ready,
    input logic fill_data_valid,
    input logic fill_data_last
);

  longint unsigned cycle = 0;
  longint unsigned seek_start = 0;
  longint unsigned fill_start = 0;
  bit seek_running = 1'b0;
  bit seek_at_fill = 1'b0;
  int unsigned fills = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      seek_running <= 1'b0;
    end else begin
      if (seek_req_valid && seek_req_ready) begin
        seek_running <= 1'b1;
        seek_start   <= cycle;
      end
      if (seek_running && seek_rsp_valid) begin
        seek_running <= 1'b0;
        $display("fill and seek: seek from cycle %0d to %0d", seek_start, cycle);
      end

      // The fill taken here must find the seek path busy
      if (fill_req_valid && fill_req_ready) begin
        fill_start   <= cycle;
        seek_at_fill <= seek_running;
      end
      if (fill_data_valid && fill_data_last) begin
        fills <= fills + 1;
        $display(
            "fill and seek: fill from cycle %0d to %0d, %0d cycles, seek in progress at its start %0b",
            fill_start, cycle, cycle - fill_start, seek_at_fill);
        if (!seek_at_fill) $error("TEST FAILED: the code fill began with no seek in progress");
      end
    end
  end

  final begin
    if (fills == 0) $error("TEST FAILED: no code fill seen");
  end

endmodule

bind lfg_code_gen lfg_tb_fill_seek u_fill_seek (
    .clk            (clk),
    .rst_n          (rst_n),
    .seek_req_valid (seek.req_valid),
    .seek_req_ready (seek.req_ready),
    .seek_rsp_valid (seek.rsp_valid),
    .fill_req_valid (fill.req_valid),
    .fill_req_ready (fill.req_ready),
    .fill_data_valid(fill.data_valid),
    .fill_data_last (fill.data_last)
);
