// Code generator: per-channel code configuration, the code RAM, one chip window
// generator per engine, the seek generator and the acquisition fill
//
// The configuration banks sit in one two-port RAM and the codes in a one-port
// code RAM. Each is shared in fixed priority by the generators, the fill path
// and the register window.
module lfg_code_gen
  import lfg_pkg::*;
  import lfg_code_gen_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
          lfg_chip_if.generator       chip0,
          lfg_chip_if.generator       chip1,
          lfg_seek_if.generator       seek,
          lfg_fill_if.generator       fill,
          lfg_bank_if.unit            bank,
          lfg_reg_if.unit             reg_bus,
          lfg_code_query_if.generator query
);

  typedef enum logic [2:0] {
    CFG_WINDOW0     = 3'd0,
    CFG_WINDOW1     = 3'd1,
    CFG_SEEK        = 3'd2,
    CFG_FILL_WINDOW = 3'd3,
    CFG_FILL        = 3'd4,
    CFG_REGS        = 3'd5,
    CFG_QUERY       = 3'd6
  } cfg_reader_e;

  typedef enum logic [1:0] {
    CODE_WINDOW0     = 2'd0,
    CODE_WINDOW1     = 2'd1,
    CODE_FILL_WINDOW = 2'd2,
    CODE_REGS        = 2'd3
  } code_user_e;

  localparam int unsigned CfgReaders = 7;
  localparam int unsigned CodeUsers = 4;

  // Configuration RAM read port
  logic      [  CfgReaders-1:0]               cfg_req;
  logic      [  CfgReaders-1:0][CfgAddrW-1:0] cfg_addr;
  logic      [  CfgReaders-1:0]               cfg_gnt;
  logic      [    CfgAddrW-1:0]               cfg_rd_addr;
  logic                                       cfg_rd_en;
  logic      [        CfgW-1:0]               cfg_ram_rdata;
  code_cfg_t                                  cfg_rd_data;
  logic      [  CfgEntries-1:0]               cfg_written_q;
  logic                                       cfg_rd_written_q;

  // Configuration RAM write port
  logic                                       cfg_wr_en;
  logic      [    CfgAddrW-1:0]               cfg_wr_addr;
  code_cfg_t                                  cfg_wr_data;

  // Code RAM
  logic      [   CodeUsers-1:0]               code_req;
  logic      [   CodeUsers-1:0]               code_gnt;
  logic      [CodeRamAddrW-1:0]               code_window_addr0;
  logic      [CodeRamAddrW-1:0]               code_window_addr1;
  logic      [CodeRamAddrW-1:0]               code_fill_addr;
  logic                                       code_regs_we;
  logic      [CodeRamAddrW-1:0]               code_regs_addr;
  logic      [    CodeRamW-1:0]               code_regs_wdata;
  logic      [    CodeRamW-1:0]               code_regs_wmask;
  logic                                       code_ram_req;
  logic                                       code_ram_we;
  logic      [CodeRamAddrW-1:0]               code_ram_addr;
  logic      [    CodeRamW-1:0]               code_ram_rdata;
  logic                                       code_ram_ready;

  // Configuration read arbitration, in fixed priority: the window generators,
  // the seek generator, the fill path, the register window and the code length
  // query
  always_comb begin
    cfg_gnt = '0;
    for (int reader = CfgReaders - 1; reader >= 0; reader--) begin
      if (cfg_req[reader]) begin
        cfg_gnt = CfgReaders'(1) << reader;
      end
    end
    cfg_rd_en   = |cfg_req;
    cfg_rd_addr = '0;
    for (int reader = 0; reader < CfgReaders; reader++) begin
      if (cfg_gnt[reader]) begin
        cfg_rd_addr = cfg_addr[reader];
      end
    end
  end

  lfg_ram_2p #(
      .DEPTH(CfgEntries),
      .WIDTH(CfgW)
  ) u_cfg_ram (
      .clk    (clk),
      .rd_en  (cfg_rd_en),
      .rd_addr(cfg_rd_addr),
      .rd_data(cfg_ram_rdata),
      .wr_en  (cfg_wr_en),
      .wr_addr(cfg_wr_addr),
      .wr_data(cfg_wr_data)
  );

  // Written entries. An entry that software has never written reads as the
  // register reset values, which one flop per entry tracks instead of a sweep
  // of the RAM after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_written_q <= '0;
    end else if (cfg_wr_en) begin
      cfg_written_q[cfg_wr_addr] <= 1'b1;
    end
  end

  // Addresses past the last entry only come from a channel number out of range
  if (CfgEntries < (1 << CfgAddrW)) begin : g_cfg_addr_check
    always_ff @(posedge clk) begin
      if (cfg_rd_en) begin
        cfg_rd_written_q <= (cfg_rd_addr < CfgAddrW'(CfgEntries)) && cfg_written_q[cfg_rd_addr];
      end
    end
  end else begin : g_cfg_addr_full
    always_ff @(posedge clk) begin
      if (cfg_rd_en) begin
        cfg_rd_written_q <= cfg_written_q[cfg_rd_addr];
      end
    end
  end

  assign cfg_rd_data = cfg_rd_written_q ? code_cfg_t'(cfg_ram_rdata) : cfg_default();

  // Code RAM arbitration, in fixed priority (the window generators, the fill
  // path's window, the register window) and only while the wrapper is ready
  always_comb begin
    code_gnt = '0;
    if (code_ram_ready) begin
      for (int user = CodeUsers - 1; user >= 0; user--) begin
        if (code_req[user]) begin
          code_gnt = CodeUsers'(1) << user;
        end
      end
    end
    code_ram_req = |code_gnt;
    code_ram_we = code_gnt[CODE_REGS] && code_regs_we;
    code_ram_addr = code_gnt[CODE_WINDOW0] ? code_window_addr0 :
        code_gnt[CODE_WINDOW1] ? code_window_addr1 :
        code_gnt[CODE_FILL_WINDOW] ? code_fill_addr : code_regs_addr;
  end

  lfg_ram_sp #(
      .DEPTH     (CodeRamWords),
      .WIDTH     (CodeRamW),
      .WRITE_MASK(1'b1)
  ) u_code_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (code_ram_req),
      .we   (code_ram_we),
      .addr (code_ram_addr),
      .wdata(code_regs_wdata),
      .wmask(code_regs_wmask),
      .rdata(code_ram_rdata),
      .ready(code_ram_ready)
  );

  // Window generators
  lfg_code_gen_window u_window0 (
      .clk         (clk),
      .rst_n       (rst_n),
      .chip        (chip0),
      .cfg_rd_req  (cfg_req[CFG_WINDOW0]),
      .cfg_rd_addr (cfg_addr[CFG_WINDOW0]),
      .cfg_rd_gnt  (cfg_gnt[CFG_WINDOW0]),
      .cfg_rd_data (cfg_rd_data),
      .code_rd_req (code_req[CODE_WINDOW0]),
      .code_rd_addr(code_window_addr0),
      .code_rd_gnt (code_gnt[CODE_WINDOW0]),
      .code_rd_data(code_ram_rdata)
  );

  lfg_code_gen_window u_window1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .chip        (chip1),
      .cfg_rd_req  (cfg_req[CFG_WINDOW1]),
      .cfg_rd_addr (cfg_addr[CFG_WINDOW1]),
      .cfg_rd_gnt  (cfg_gnt[CFG_WINDOW1]),
      .cfg_rd_data (cfg_rd_data),
      .code_rd_req (code_req[CODE_WINDOW1]),
      .code_rd_addr(code_window_addr1),
      .code_rd_gnt (code_gnt[CODE_WINDOW1]),
      .code_rd_data(code_ram_rdata)
  );

  // Seek generator
  lfg_code_gen_seek u_seek (
      .clk        (clk),
      .rst_n      (rst_n),
      .seek       (seek),
      .cfg_rd_req (cfg_req[CFG_SEEK]),
      .cfg_rd_addr(cfg_addr[CFG_SEEK]),
      .cfg_rd_gnt (cfg_gnt[CFG_SEEK]),
      .cfg_rd_data(cfg_rd_data)
  );

  // Acquisition fill and its own window generator
  lfg_chip_if fill_chip ();

  lfg_code_gen_fill u_fill (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill       (fill),
      .bank_active(bank.active),
      .cfg_rd_req (cfg_req[CFG_FILL]),
      .cfg_rd_addr(cfg_addr[CFG_FILL]),
      .cfg_rd_gnt (cfg_gnt[CFG_FILL]),
      .cfg_rd_data(cfg_rd_data),
      .chip       (fill_chip)
  );

  lfg_code_gen_window #(
      .Secondary(1'b0),
      .Switch   (1'b0)
  ) u_fill_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .chip        (fill_chip),
      .cfg_rd_req  (cfg_req[CFG_FILL_WINDOW]),
      .cfg_rd_addr (cfg_addr[CFG_FILL_WINDOW]),
      .cfg_rd_gnt  (cfg_gnt[CFG_FILL_WINDOW]),
      .cfg_rd_data (cfg_rd_data),
      .code_rd_req (code_req[CODE_FILL_WINDOW]),
      .code_rd_addr(code_fill_addr),
      .code_rd_gnt (code_gnt[CODE_FILL_WINDOW]),
      .code_rd_data(code_ram_rdata)
  );

  // Code length query. The request holds until ack, so we read once and answer
  // the cycle after the data.
  logic query_busy_q;
  logic query_data_q;
  logic query_ack_q;

  assign cfg_req[CFG_QUERY]  = query.req && !query_busy_q && !query_ack_q;
  assign cfg_addr[CFG_QUERY] = {query.chan[ChanIdxW-1:0], query.bank};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_busy_q <= 1'b0;
      query_data_q <= 1'b0;
      query_ack_q  <= 1'b0;
    end else begin
      query_data_q <= cfg_req[CFG_QUERY] && cfg_gnt[CFG_QUERY];
      query_ack_q  <= query_data_q;
      if (cfg_req[CFG_QUERY] && cfg_gnt[CFG_QUERY]) begin
        query_busy_q <= 1'b1;
      end else if (query_ack_q) begin
        query_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (query_data_q) begin
      query.code_len <= cfg_rd_data.code_len;
      query.sec_len  <= cfg_rd_data.sec_len;
    end
  end

  assign query.ack = query_ack_q;

  // Register window
  lfg_code_gen_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_bus     (reg_bus),
      .bank        (bank),
      .cfg_rd_req  (cfg_req[CFG_REGS]),
      .cfg_rd_addr (cfg_addr[CFG_REGS]),
      .cfg_rd_gnt  (cfg_gnt[CFG_REGS]),
      .cfg_rd_data (cfg_rd_data),
      .cfg_wr_en   (cfg_wr_en),
      .cfg_wr_addr (cfg_wr_addr),
      .cfg_wr_data (cfg_wr_data),
      .code_req    (code_req[CODE_REGS]),
      .code_we     (code_regs_we),
      .code_addr   (code_regs_addr),
      .code_wdata  (code_regs_wdata),
      .code_wmask  (code_regs_wmask),
      .code_gnt    (code_gnt[CODE_REGS]),
      .code_rd_data(code_ram_rdata)
  );

endmodule
