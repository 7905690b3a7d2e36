// Beat contents and register offsets shared by the DMA testbench parts
package lfg_tb_dma_pkg;

  localparam int unsigned DmaRegBase = 'h300;
  localparam int unsigned DmaRingStride = 'h40;
  localparam int unsigned RegBaseLo = 'h00;
  localparam int unsigned RegBaseHi = 'h04;
  localparam int unsigned RegSize = 'h08;
  localparam int unsigned RegWrPtr = 'h0c;
  localparam int unsigned RegRdPtr = 'h10;
  localparam int unsigned RegCtrl = 'h14;
  localparam int unsigned RegStatus = 'h18;
  localparam int unsigned RegThreshold = 'h1c;
  localparam int unsigned RegDrops = 'h20;
  localparam int unsigned RegFill = 'h24;

  function automatic int unsigned ring_reg(input int unsigned ring, input int unsigned offset);
    return DmaRegBase + DmaRingStride * ring + offset;
  endfunction

  // Every beat names its ring, unit, position and unit length, and the rest is
  // a hash of those, so a reader can check any beat on its own.
  function automatic logic [127:0] beat_word(input int unsigned ring, input int unsigned seq,
                                             input int unsigned beat, input int unsigned beats);
    logic [127:0] word;
    logic [ 31:0] mix;
    word = '0;
    word[1:0] = ring[1:0];
    word[11:2] = beat[9:0];
    word[21:12] = beats[9:0];
    word[53:22] = seq;
    mix = seq * 32'h9e37_79b1 ^ beat * 32'h85eb_ca6b ^ ring * 32'hc2b2_ae35 ^ beats;
    for (int part = 0; part < 3; part++) begin
      mix = (mix ^ (mix >> 15)) * 32'h2c1b_3c6d;
      word[54+part*24+:24] = mix[23:0];
    end
    word[127:126] = 2'b10;
    return word;
  endfunction

  function automatic int unsigned word_ring(input logic [127:0] word);
    return int'(word[1:0]);
  endfunction

  function automatic int unsigned word_beat(input logic [127:0] word);
    return int'(word[11:2]);
  endfunction

  function automatic int unsigned word_beats(input logic [127:0] word);
    return int'(word[21:12]);
  endfunction

  function automatic int unsigned word_seq(input logic [127:0] word);
    return int'(word[53:22]);
  endfunction

endpackage
