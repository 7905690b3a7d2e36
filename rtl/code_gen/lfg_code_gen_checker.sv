// Assertions on the code generator's ports and its two shared RAM ports
module lfg_code_gen_checker
  import lfg_pkg::*;
  import lfg_code_gen_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     chip0_req_valid,
    input logic                     chip0_req_ready,
    input chip_req_t                chip0_req,
    input logic                     chip0_rsp_valid,
    input logic                     chip1_req_valid,
    input logic                     chip1_req_ready,
    input chip_req_t                chip1_req,
    input logic                     chip1_rsp_valid,
    input logic                     seek_req_valid,
    input logic                     seek_req_ready,
    input logic                     seek_rsp_valid,
    input logic                     reg_req,
    input logic                     reg_ack,
    input logic      [         3:0] cfg_req,
    input logic      [         3:0] cfg_gnt,
    input logic                     cfg_wr_en,
    input logic      [CfgAddrW-1:0] cfg_wr_addr,
    input logic      [         2:0] code_req,
    input logic      [         2:0] code_gnt,
    input logic                     code_ram_ready
);

  localparam int unsigned ResponseLimit = 32;
  localparam int unsigned AckLimit = 64;
  localparam int unsigned SeekLimit = 2400;
  localparam int unsigned CountW = 32;

  logic [CountW-1:0] accepted0_q;
  logic [CountW-1:0] answered0_q;
  logic [CountW-1:0] accepted1_q;
  logic [CountW-1:0] answered1_q;
  logic [CountW-1:0] seek_age_q;
  logic              seek_open_q;
  logic [CountW-1:0] reg_age_q;

  // Request and response counts
  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      accepted0_q <= '0;
      answered0_q <= '0;
      accepted1_q <= '0;
      answered1_q <= '0;
      seek_open_q <= 1'b0;
      seek_age_q  <= '0;
      reg_age_q   <= '0;
    end else begin
      accepted0_q <= accepted0_q + CountW'(chip0_req_valid && chip0_req_ready);
      answered0_q <= answered0_q + CountW'(chip0_rsp_valid);
      accepted1_q <= accepted1_q + CountW'(chip1_req_valid && chip1_req_ready);
      answered1_q <= answered1_q + CountW'(chip1_rsp_valid);
      if (seek_req_valid && seek_req_ready) begin
        seek_open_q <= 1'b1;
        seek_age_q  <= '0;
      end else if (seek_rsp_valid) begin
        seek_open_q <= 1'b0;
      end else if (seek_open_q) begin
        seek_age_q <= seek_age_q + 1'b1;
      end
      reg_age_q <= (reg_req && !reg_ack) ? reg_age_q + 1'b1 : '0;
    end
  end

  // Engine ports
  a_chip0_response_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip0_req_valid && chip0_req_ready |-> ##[1:ResponseLimit] chip0_rsp_valid);
  a_chip1_response_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip1_req_valid && chip1_req_ready |-> ##[1:ResponseLimit] chip1_rsp_valid);
  a_chip0_one_response :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip0_rsp_valid |-> (accepted0_q != answered0_q));
  a_chip1_one_response :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip1_rsp_valid |-> (accepted1_q != answered1_q));
  a_chip0_one_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (accepted0_q - answered0_q) <= 1);
  a_chip1_one_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (accepted1_q - answered1_q) <= 1);
  a_chip0_advance :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip0_req_valid && chip0_req_ready |-> (chip0_req.advance < WinOffW'(WindowChips)) &&
      (chip0_req.chan < ChanW'(NumChannels)));
  a_chip1_advance :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip1_req_valid && chip1_req_ready |-> (chip1_req.advance < WinOffW'(WindowChips)) &&
      (chip1_req.chan < ChanW'(NumChannels)));
  a_chip0_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip0_req_valid && !chip0_req_ready |=> chip0_req_valid && $stable(
      chip0_req
  ));
  a_chip1_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip1_req_valid && !chip1_req_ready |=> chip1_req_valid && $stable(
      chip1_req
  ));
  a_ready_in_reset :
  assert property (@(posedge clk) $past(
      !rst_n
  ) && !rst_n |-> !chip0_req_ready && !chip1_req_ready && !seek_req_ready && !reg_ack);

  // Seek and register bus
  a_seek_response :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) seek_rsp_valid |-> seek_open_q);
  a_seek_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) seek_age_q < SeekLimit);
  a_reg_ack_with_req :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) reg_ack |-> reg_req);
  a_reg_ack_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) reg_ack |=> !reg_ack);
  a_reg_ack_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) reg_age_q < AckLimit);

  // Shared RAM ports
  a_cfg_one_reader :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(cfg_gnt));
  a_cfg_grant_asked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (cfg_gnt & ~cfg_req) == '0);
  a_cfg_grant_given :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (cfg_req != '0) |-> (cfg_gnt != '0));
  a_cfg_write_in_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      cfg_wr_en |-> ((CfgAddrW + 1)'(cfg_wr_addr) < (CfgAddrW + 1)'(CfgEntries)));
  a_code_one_user :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(code_gnt));
  a_code_grant_asked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (code_gnt & ~code_req) == '0);
  a_code_grant_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (code_gnt != '0) |-> code_ram_ready);

endmodule
