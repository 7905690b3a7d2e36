// Random traffic and reference array for one lfg_ram_2p
module lfg_common_ram_2p_agent #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int OPERATIONS = 3000,
    localparam int AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic                 rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic [    WIDTH-1:0] rd_data;
  logic                 wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [    WIDTH-1:0] wr_data;

  lfg_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  logic [WIDTH-1:0] model        [DEPTH];
  logic [WIDTH-1:0] expected;
  logic             read_pending;
  int               reads;
  int               collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic check_read();
    if (read_pending) begin
      reads++;
      if (rd_data !== expected) begin
        errors++;
        $error("ram_2p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
      end
    end
    read_pending = 1'b0;
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    reads = 0;
    collisions = 0;
    read_pending = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    repeat (4) @(negedge clk);

    // Fill
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge clk);
      wr_en = 1'b1;
      wr_addr = AddrWidth'(index);
      wr_data = random_word();
      model[index] = wr_data;
    end

    // Random traffic, with reads and writes of one word in the same cycle
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk);
      check_read();
      rd_en   = $urandom_range(0, 3) != 0;
      wr_en   = $urandom_range(0, 2) != 0;
      rd_addr = AddrWidth'($urandom_range(0, DEPTH - 1));
      wr_addr = AddrWidth'($urandom_range(0, DEPTH - 1));
      if ($urandom_range(0, 3) == 0) begin
        wr_addr = rd_addr;
      end
      wr_data = random_word();
      if (rd_en) begin
        expected = model[rd_addr];
        read_pending = 1'b1;
        collisions += wr_en && (wr_addr == rd_addr);
      end
      if (wr_en) begin
        model[wr_addr] = wr_data;
      end
    end

    @(negedge clk);
    check_read();
    rd_en = 1'b0;
    wr_en = 1'b0;
    $display("ram_2p %0dx%0d: %0d reads checked, %0d same-word collisions", DEPTH, WIDTH, reads,
             collisions);
    if (reads < OPERATIONS / 2 || collisions == 0) begin
      errors++;
      $error("ram_2p %0dx%0d: too little traffic", DEPTH, WIDTH);
    end
    done = 1'b1;
  end

endmodule
