// Assertions on the APB slave, the unit buses and the interrupt block
module lfg_regs_checker
  import lfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,

    input logic [         8:0] bus_req,
    input logic [         8:0] bus_ack,
    input logic [ApbAddrW-1:0] bus_addr,
    input logic                bus_write,
    input logic [    RegW-1:0] bus_wdata,
    input logic [  RegW/8-1:0] bus_wstrb,

    input logic [NumIrqClasses-1:0][RegW-1:0] status,
    input logic [NumIrqClasses-1:0][RegW-1:0] enable,
    input logic [NumIrqClasses-1:0][RegW-1:0] set_bits,
    input logic [NumIrqClasses-1:0]           irq
);

  localparam int unsigned AckLimit = 64;

  // Set after a whole reset cycle. The initial value is for simulation only.
  logic was_in_reset_q = 1'b0;

  always_ff @(posedge clk) was_in_reset_q <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1);

  // APB
  a_reset_not_ready :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && was_in_reset_q |-> !pready);
  a_error_with_ready :
  assert property (pslverr |-> pready);
  a_ready_in_access :
  assert property (pready |-> psel);
  a_ready_pulse :
  assert property (pready && penable |=> !pready);

  // Unit buses
  a_one_request :
  assert property ($onehot0(bus_req));
  for (genvar bus = 0; bus < 9; bus++) begin : g_bus
    a_req_held :
    assert property (bus_req[bus] && !bus_ack[bus] |=> bus_req[bus] && $stable(
        bus_addr
    ) && $stable(
        bus_write
    ) && $stable(
        bus_wdata
    ) && $stable(
        bus_wstrb
    ));
    a_ack_with_req :
    assert property (bus_ack[bus] |-> bus_req[bus]);
    a_ack_in_time :
    assert property ($rose(bus_req[bus]) |-> ##[0:AckLimit] bus_ack[bus]);
    a_req_drops :
    assert property (bus_ack[bus] |=> !bus_req[bus]);
  end

  // Interrupts
  for (genvar class_id = 0; class_id < NumIrqClasses; class_id++) begin : g_class
    if (class_id != int'(IRQ_CHANNEL)) begin : g_status
      a_set_wins :
      assert property (set_bits[class_id] != '0 |=> (status[class_id] & $past(
          set_bits[class_id]
      )) == $past(
          set_bits[class_id]
      ));
      a_level :
      assert property (##1 irq[class_id] == $past(|(status[class_id] & enable[class_id])));
    end
  end

  // Cover points
  c_pslverr :
  cover property (psel && penable && pready && pslverr);
  c_irq_epoch :
  cover property ($rose(irq[IRQ_EPOCH]));
  c_irq_snapshot :
  cover property ($rose(irq[IRQ_SNAPSHOT]));
  c_irq_acq :
  cover property ($rose(irq[IRQ_ACQ]));
  c_irq_channel :
  cover property ($rose(irq[IRQ_CHANNEL]));
  c_irq_time :
  cover property ($rose(irq[IRQ_TIME]));
  c_irq_error :
  cover property ($rose(irq[IRQ_ERROR]));

endmodule
