// Code generator for the model-driven benches, with readers for the model's scripts and files
module lfg_tb_code_gen_host
  import lfg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    lfg_chip_if chip0,
    lfg_chip_if chip1,
    lfg_seek_if seek,
    lfg_bank_if bank,
    lfg_reg_if reg_bus
);

  localparam int unsigned AckLimit = 64;
  localparam int unsigned CopyWait = 64;

  // Script results, added to the test's own counts before its verdict
  int errors = 0;
  int checks = 0;

  // No acquisition fill here
  lfg_fill_if fill ();
  lfg_code_query_if query ();
  assign fill.req_valid = 1'b0;
  assign fill.chan = '0;
  assign fill.active = 1'b0;

  // The window ports are passed whole. Under Verilator their generator modport, taken here from an
  // interface port, left the ready that the windows drive unseen by the bench.
  lfg_code_gen dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .chip0  (chip0),
      .chip1  (chip1),
      .seek   (seek.generator),
      .fill   (fill.generator),
      .bank   (bank.unit),
      .reg_bus(reg_bus.unit),
      .query  (query.generator)
  );

  // Idle requests, called from the test before its stimulus
  function automatic void idle();
    chip0.req_valid = 1'b0;
    chip1.req_valid = 1'b0;
    chip0.req = '0;
    chip1.req = '0;
    seek.req_valid = 1'b0;
    seek.chan = '0;
    seek.bank = 1'b0;
    seek.chip = '0;
    seek.sec = '0;
    seek.period = '0;
    seek.advance = '0;
    bank.active = '0;
    bank.flip_valid = 1'b0;
    bank.flip_chan = '0;
    bank.copy_valid = 1'b0;
    bank.copy_chan = '0;
    bank.lock = '0;
    query.req = 1'b0;
    query.chan = '0;
    query.bank = 1'b0;
    reg_bus.req = 1'b0;
    reg_bus.write = 1'b0;
    reg_bus.addr = '0;
    reg_bus.wdata = '0;
    reg_bus.wstrb = '0;
  endfunction

  // Register access
  task automatic reg_access(input logic write, input logic [ApbAddrW-1:0] addr,
                            input logic [31:0] wdata, input logic [3:0] strobe,
                            output logic [31:0] rdata, output logic err);
    int waited = 0;
    reg_bus.req   <= 1'b1;
    reg_bus.write <= write;
    reg_bus.addr  <= addr;
    reg_bus.wdata <= wdata;
    reg_bus.wstrb <= write ? strobe : 4'h0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > AckLimit) begin
        $error("register access %05h: no ack within %0d cycles", addr, AckLimit);
        errors++;
        break;
      end
    end while (!reg_bus.ack);
    rdata = reg_bus.rdata;
    err   = reg_bus.err;
    reg_bus.req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic run_setup(input string path);
    int fd;
    string kind;
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0] strobe;
    logic [31:0] rdata;
    logic err;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%s %h %h %h", kind, addr, data, strobe
    ) == 4) begin
      case (kind)
        "W", "E": begin
          reg_access(1'b1, addr[ApbAddrW-1:0], data, strobe, rdata, err);
          checks++;
          if (err != (kind == "E")) begin
            $error("setup write %05h = %08h strobe %h: err %0b, expected %0b", addr, data, strobe,
                   err, kind == "E");
            errors++;
          end
        end
        "R": begin
          reg_access(1'b0, addr[ApbAddrW-1:0], 32'h0, 4'h0, rdata, err);
          checks++;
          if (err || rdata !== data) begin
            $error("setup read %05h: expected %08h, seen %08h err %0b", addr, data, rdata, err);
            errors++;
          end
        end
        "F": begin
          bank.active[addr[ChanIdxW-1:0]] <= ~bank.active[addr[ChanIdxW-1:0]];
          bank.flip_valid <= 1'b1;
          bank.flip_chan <= addr[ChanW-1:0];
          bank.copy_valid <= 1'b1;
          bank.copy_chan <= addr[ChanW-1:0];
          @(posedge clk);
          bank.flip_valid <= 1'b0;
          bank.copy_valid <= 1'b0;
          repeat (CopyWait) @(posedge clk);
        end
        default: $fatal(1, "setup: unknown command %s", kind);
      endcase
    end
    $fclose(fd);
  endtask

  // Model files, read one hex token at a time into plain variables
  function automatic logic [255:0] next_hex(int fd, string what);
    logic [255:0] value;
    if ($fscanf(fd, "%h", value) != 1) $fatal(1, "short line in %s", what);
    return value;
  endfunction

  function automatic code_state_t next_code_state(int fd, string what);
    code_state_t state;
    state.period = next_hex(fd, what);
    state.chip = next_hex(fd, what);
    state.sec = next_hex(fd, what);
    state.lfsr_a = next_hex(fd, what);
    state.lfsr_b = next_hex(fd, what);
    state.count_a = next_hex(fd, what);
    state.count_b = next_hex(fd, what);
    return state;
  endfunction

endmodule
