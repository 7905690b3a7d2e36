// Random traffic and reference array for one lfg_ram_sp
module lfg_common_ram_sp_agent #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter bit WRITE_MASK = 1'b0,
    parameter int OPERATIONS = 3000,
    localparam int AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] wmask;
  logic [    WIDTH-1:0] rdata;
  logic                 ready;

  lfg_ram_sp #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .WRITE_MASK(WRITE_MASK)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .wmask(wmask),
      .rdata(rdata),
      .ready(ready)
  );

  logic [WIDTH-1:0] model          [DEPTH];
  logic [WIDTH-1:0] expected;
  logic             read_pending;
  int               reads;
  int               partial_writes;
  int               busy_cycles;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Masks are all ones, all zeros, a random pattern or a single bit
  function automatic logic [WIDTH-1:0] random_mask();
    case ($urandom_range(
        0, 3
    ))
      0: return '1;
      1: return '0;
      2: return random_word();
      default: return WIDTH'(1) << $urandom_range(0, WIDTH - 1);
    endcase
  endfunction

  task automatic check_read();
    if (read_pending) begin
      reads++;
      if (rdata !== expected) begin
        errors++;
        $error("ram_sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
    read_pending = 1'b0;
  endtask

  // Drive on the falling edge, so the rising edge samples settled inputs
  initial begin
    done = 1'b0;
    errors = 0;
    reads = 0;
    partial_writes = 0;
    busy_cycles = 0;
    read_pending = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wmask = '0;
    wait (rst_n === 1'b1);

    // Fill
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge clk);
      req = 1'b1;
      we = 1'b1;
      addr = AddrWidth'(index);
      wdata = random_word();
      wmask = '1;
      model[index] = wdata;
    end

    // Random traffic
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk);
      check_read();
      req = 1'b0;
      if (!ready) begin
        busy_cycles++;
        continue;
      end
      if ($urandom_range(0, 9) == 0) begin
        continue;
      end
      req  = 1'b1;
      we   = $urandom_range(0, 1) == 1;
      addr = AddrWidth'($urandom_range(0, DEPTH - 1));
      if ($urandom_range(0, 7) == 0) begin
        addr = AddrWidth'(DEPTH - 1);
      end
      wdata = random_word();
      wmask = random_mask();
      if (we) begin
        if (WRITE_MASK) begin
          model[addr] = (model[addr] & ~wmask) | (wdata & wmask);
          partial_writes += (wmask != '1);
        end else begin
          model[addr] = wdata;
        end
      end else begin
        expected = model[addr];
        read_pending = 1'b1;
      end
    end

    @(negedge clk);
    check_read();
    req = 1'b0;
    $display("ram_sp %0dx%0d mask %0d: %0d reads checked, %0d partial writes, %0d busy cycles",
             DEPTH, WIDTH, WRITE_MASK, reads, partial_writes, busy_cycles);
    if (reads < OPERATIONS / 4) begin
      errors++;
      $error("ram_sp %0dx%0d: only %0d reads", DEPTH, WIDTH, reads);
    end
    done = 1'b1;
  end

endmodule
