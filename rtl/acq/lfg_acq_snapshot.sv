// Two-band snapshot capture into the acquisition snapshot RAMs
//
// A capture arms on the start command and begins with the word pair that
// follows the first block completion at or after the command, so both bands
// start on the same block boundary. A time-lost pulse aborts a running capture
// and marks a finished snapshot stale.
module lfg_acq_snapshot
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                                start,
    input logic                                                tap_valid,
    input logic                  [NumBands-1:0][SignWordW-1:0] tap_words,
          lfg_ring_status_if.dst                               status,

    output logic                capturing,
    output logic                snap_valid,
    output logic                snap_stale,
    output logic [SnapNumW-1:0] snap_num,
    output logic [   TickW-1:0] snap_tick,
    output logic                captured,
    output logic                aborted,

    input  logic                  rd_en,
    input  logic                  rd_band,
    input  logic [ SnapAddrW-1:0] rd_addr,
    output logic [SnapEntryW-1:0] rd_data
);

  localparam logic [SnapWordsW-1:0] LastWord = SnapWordsW'(2 * SnapEntries - 1);

  typedef enum logic [1:0] {
    CAP_IDLE,
    CAP_ARMED,
    CAP_RUN
  } cap_state_e;

  cap_state_e                                  state_q;
  logic       [SnapWordsW-1:0]                 word_q;
  logic       [  NumBands-1:0][ SignWordW-1:0] even_q;
  logic                                        valid_q;
  logic                                        stale_q;
  logic       [  SnapNumW-1:0]                 num_q;
  logic       [     TickW-1:0]                 tick_q;
  logic                                        captured_q;
  logic                                        aborted_q;
  logic                                        write;
  logic                                        rd_band_q;
  logic       [  NumBands-1:0]                 write_q;
  logic       [ SnapAddrW-1:0]                 write_addr_q;
  logic       [  NumBands-1:0][SnapEntryW-1:0] write_data_q;
  logic       [  NumBands-1:0][SnapEntryW-1:0] ram_rdata;
  logic       [  NumBands-1:0]                 ram_ready;
  logic                                        unused_ready;

  // Capture sequencing. T_snap is the writer's tick at the first word pair.
  assign write = (state_q == CAP_RUN) && tap_valid && word_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q    <= CAP_IDLE;
      word_q     <= '0;
      valid_q    <= 1'b0;
      stale_q    <= 1'b0;
      num_q      <= '0;
      tick_q     <= '0;
      captured_q <= 1'b0;
      aborted_q  <= 1'b0;
    end else begin
      captured_q <= 1'b0;
      aborted_q  <= 1'b0;
      unique case (state_q)
        CAP_IDLE: begin
          if (start) begin
            valid_q <= 1'b0;
            stale_q <= 1'b0;
            word_q  <= '0;
            if (status.blk_done) begin
              state_q <= CAP_RUN;
              tick_q  <= status.wr_tick;
            end else begin
              state_q <= CAP_ARMED;
            end
          end else if (status.time_lost && valid_q) begin
            stale_q <= 1'b1;
          end
        end
        CAP_ARMED: begin
          if (status.time_lost) begin
            state_q   <= CAP_IDLE;
            aborted_q <= 1'b1;
          end else if (status.blk_done) begin
            state_q <= CAP_RUN;
            tick_q  <= status.wr_tick;
          end
        end
        CAP_RUN: begin
          if (status.time_lost) begin
            state_q   <= CAP_IDLE;
            aborted_q <= 1'b1;
          end else if (tap_valid) begin
            word_q <= word_q + 1'b1;
            if (word_q == LastWord) begin
              state_q    <= CAP_IDLE;
              valid_q    <= 1'b1;
              num_q      <= num_q + 1'b1;
              captured_q <= 1'b1;
            end
          end
        end
        default: state_q <= CAP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (tap_valid && !word_q[0]) begin
      even_q <= tap_words;
    end
  end

  // The write goes to the RAMs a cycle later, from flops, because its select
  // fans out to every tile of both RAMs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '0;
    end else begin
      write_q <= {NumBands{write}};
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      write_addr_q <= SnapAddrW'(word_q >> 1);
      for (int band = 0; band < NumBands; band++) begin
        write_data_q[band] <= {tap_words[band], even_q[band]};
      end
    end
  end

  assign capturing  = state_q != CAP_IDLE;
  assign snap_valid = valid_q;
  assign snap_stale = stale_q;
  assign snap_num   = num_q;
  assign snap_tick  = tick_q;
  assign captured   = captured_q;
  assign aborted    = aborted_q;

  // Snapshot RAMs, one per band, with two words to a 256-bit entry
  for (genvar band = 0; band < NumBands; band++) begin : g_ram
    lfg_ram_sp #(
        .DEPTH(SnapEntries),
        .WIDTH(SnapEntryW)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (write_q[band] || (rd_en && (rd_band == band[0]))),
        .we   (write_q[band]),
        .addr (write_q[band] ? write_addr_q : rd_addr),
        .wdata(write_data_q[band]),
        .wmask('1),
        .rdata(ram_rdata[band]),
        .ready(ram_ready[band])
    );
  end

  assign unused_ready = ^ram_ready;

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_band_q <= rd_band;
    end
  end

  assign rd_data = ram_rdata[rd_band_q];

endmodule
