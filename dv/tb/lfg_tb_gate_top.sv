// Routed netlist of the top level under its RTL name, for gate-level runs

// The netlist's own module is renamed lfg_top_netlist when the gate-level
// file list is made. It has no parameters left and starts its tick counter at
// zero, so any other start is refused here. It keeps no name for the
// synchronized core reset either, so we follow the raw reset through two
// flops of our own, as the synchronizer does, for the bench's reset checks.
module lfg_top #(
    parameter logic [lfg_pkg::TickW-1:0] TickStart = '0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           smp_clk,
    input  logic                           smp_rst_n,
    input  logic                           l1_i,
    input  logic                           l1_q,
    input  logic                           l5_i,
    input  logic                           l5_q,
    input  logic                           l1_i_mag,
    input  logic                           l1_q_mag,
    input  logic                           l5_i_mag,
    input  logic                           l5_q_mag,
    output logic [                    7:0] l1_gain,
    output logic [                    7:0] l5_gain,
    input  logic                           pps_in,
    output logic                           pps_out,
    input  logic [  lfg_pkg::ApbAddrW-1:0] paddr,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic [      lfg_pkg::RegW-1:0] pwdata,
    input  logic [    lfg_pkg::RegW/8-1:0] pstrb,
    input  logic [                    2:0] pprot,
    output logic [      lfg_pkg::RegW-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    output logic [    lfg_pkg::AxiIdW-1:0] awid,
    output logic [  lfg_pkg::AxiAddrW-1:0] awaddr,
    output logic [   lfg_pkg::AxiLenW-1:0] awlen,
    output logic [                    2:0] awsize,
    output logic [                    1:0] awburst,
    output logic [                    3:0] awcache,
    output logic [                    2:0] awprot,
    output logic                           awvalid,
    input  logic                           awready,
    output logic [  lfg_pkg::AxiDataW-1:0] wdata,
    output logic [lfg_pkg::AxiDataW/8-1:0] wstrb,
    output logic                           wlast,
    output logic                           wvalid,
    input  logic                           wready,
    input  logic [    lfg_pkg::AxiIdW-1:0] bid,
    input  logic [                    1:0] bresp,
    input  logic                           bvalid,
    output logic                           bready,
    output logic                           irq_epoch,
    output logic                           irq_snapshot,
    output logic                           irq_acq,
    output logic                           irq_channel,
    output logic                           irq_time,
    output logic                           irq_error
);

  logic [1:0] core_rst_pipe;
  logic core_rst_n;

  initial begin
    if (TickStart != '0) $fatal(1, "the netlist starts its tick counter at zero");
  end

  always_ff @(posedge clk) core_rst_pipe <= {core_rst_pipe[0], rst_n};
  assign core_rst_n = core_rst_pipe[1];

  lfg_top_netlist u_netlist (.*);

  // Control outputs known once each domain has been through reset. The
  // checks run on the falling edge to avoid racing the registers that the
  // reset has just set.
  logic core_reset_done = 1'b0;
  logic sample_reset_done = 1'b0;
  int unsigned sample_reset_edges = 0;

  always @(posedge clk) begin
    if (core_rst_n === 1'b0) core_reset_done <= 1'b1;
  end

  always @(negedge clk) begin
    if (core_reset_done && $isunknown(
            {pready, pslverr, awvalid, wvalid, bready, irq_epoch, irq_snapshot, irq_acq, irq_channel,
             irq_time, irq_error}
        )) begin
      $error("a control output is unknown after the core reset");
    end
  end

  // The sample reset takes effect behind its two synchronizer flops
  always @(posedge smp_clk) begin
    sample_reset_edges = smp_rst_n === 1'b0 ? sample_reset_edges + 1 : 0;
    if (sample_reset_edges > 2) sample_reset_done = 1'b1;
  end

  always @(negedge smp_clk) begin
    if (core_reset_done && sample_reset_done && $isunknown({pps_out, l1_gain, l5_gain})) begin
      $error("pps_out or a gain port is unknown after both resets");
    end
  end

endmodule
