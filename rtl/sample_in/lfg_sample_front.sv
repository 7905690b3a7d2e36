// Sample-domain front end: input registers, tick counter and 64-sample packers
module lfg_sample_front
  import lfg_pkg::*;
#(
    parameter logic [TickW-1:0] TickStart = '0
) (
    input  logic                                 smp_clk,
    input  logic                                 smp_rst_n,
    input  logic [NumBands-1:0]                  sign_i,
    input  logic [NumBands-1:0]                  sign_q,
    input  logic [NumBands-1:0]                  mag_i,
    input  logic [NumBands-1:0]                  mag_q,
    output logic [NumBands-1:0]                  push,
    output logic [NumBands-1:0][SampleFifoW-1:0] push_data,
    output logic [   TickW-1:0]                  tick
);

  localparam int unsigned SampleInWordW = $clog2(SamplesPerWord);
  localparam logic [SampleInWordW-1:0] LastSample = SampleInWordW'(SamplesPerWord - 1);

  if (TickStart[SampleInWordW-1:0] != '0) begin : g_bad_start
    $error("TickStart must be a whole word");
  end

  logic [NumBands-1:0]                sign_i_q;
  logic [NumBands-1:0]                sign_q_q;
  logic [NumBands-1:0]                mag_i_q;
  logic [NumBands-1:0]                mag_q_q;
  logic [   TickW-1:0]                tick_q;
  logic [NumBands-1:0][SignWordW-1:0] sign_shift_q;
  logic [NumBands-1:0][SignWordW-1:0] mag_shift_q;
  logic [NumBands-1:0]                push_q;
  logic [NumBands-1:0][    WordW-1:0] word_q;
  logic [   TickW-1:0]                tag_q;
  logic                               word_end;

  // Input capture
  always_ff @(posedge smp_clk) begin
    sign_i_q <= sign_i;
    sign_q_q <= sign_q;
    mag_i_q  <= mag_i;
    mag_q_q  <= mag_q;
  end

  // Receiver time
  assign word_end = tick_q[SampleInWordW-1:0] == LastSample;

  always_ff @(posedge smp_clk) begin
    if (!smp_rst_n) begin
      tick_q <= TickStart;
      push_q <= '0;
    end else begin
      tick_q <= tick_q + 1'b1;
      push_q <= {NumBands{word_end}};
    end
  end

  // Packers
  // Sample k of a word ends at bits 2k and 2k+1 of each half once 64 samples
  // have shifted in from the top. A reset needs no flush because a word is
  // only pushed at tick 63 of a word, after 64 fresh samples.
  for (genvar band = 0; band < NumBands; band++) begin : g_band
    always_ff @(posedge smp_clk) begin
      sign_shift_q[band] <= {sign_q_q[band], sign_i_q[band], sign_shift_q[band][SignWordW-1:2]};
      mag_shift_q[band]  <= {mag_q_q[band], mag_i_q[band], mag_shift_q[band][SignWordW-1:2]};
      if (word_end) begin
        word_q[band] <= {
          mag_q_q[band],
          mag_i_q[band],
          mag_shift_q[band][SignWordW-1:2],
          sign_q_q[band],
          sign_i_q[band],
          sign_shift_q[band][SignWordW-1:2]
        };
      end
    end

    assign push_data[band] = {tag_q, word_q[band]};
  end

  always_ff @(posedge smp_clk) begin
    if (word_end) begin
      tag_q <= {tick_q[TickW-1:SampleInWordW], {SampleInWordW{1'b0}}};
    end
  end

  assign push = push_q;
  assign tick = tick_q;

endmodule
