// Behavioral RF front end replaying one-bit sample files into the sample ports
module lfg_tb_front_end (
    input  logic smp_clk,
    input  logic smp_rst_n,
    output logic l1_i,
    output logic l1_q,
    output logic l5_i,
    output logic l5_q
);
  import lfg_pkg::*;

  localparam int unsigned WordHexChars = SignWordW / 4;

  // Words of both bands, word w holding samples 64w to 64w + 63
  logic [SignWordW-1:0] band_words[NumBands][$];

  // Sample 0 is presented for the edge this many edges after the first edge
  // that sees the raw reset released. The specification does not state this
  // latency. Two edges is what the design takes, found by comparing the
  // correlator sums of a run with the model. +SMP_LEAD overrides it.
  int unsigned lead = 2;
  longint unsigned edges_since_reset = 0;
  longint unsigned sample_index = 0;
  bit running = 1'b0;
  bit exhausted = 1'b0;

  task automatic load(input string dir);
    for (int band = 0; band < NumBands; band++) begin
      string path;
      int file;
      string line;
      path = $sformatf("%s/band%0d.hex", dir, band);
      file = $fopen(path, "r");
      if (file == 0) begin
        $fatal(1, "front end: cannot open %s", path);
      end
      band_words[band].delete();
      while ($fgets(
          line, file
      )) begin
        logic [SignWordW-1:0] word;
        if (line.len() < WordHexChars) continue;
        void'($sscanf(line, "%h", word));
        band_words[band].push_back(word);
      end
      $fclose(file);
    end
    if (band_words[0].size() != band_words[1].size() || band_words[0].size() == 0) begin
      $fatal(1, "front end: band files hold %0d and %0d words", band_words[0].size(),
             band_words[1].size());
    end
    $display("front end: %0d words per band from %s", band_words[0].size(), dir);
  endtask

  function automatic longint unsigned samples_loaded();
    return longint'(band_words[0].size()) * SamplesPerWord;
  endfunction

  // Sign bits of sample n of a band, zero past the end of the file
  function automatic logic [1:0] sample_bits(input int band, input longint unsigned n);
    longint unsigned word;
    int unsigned bit_index;
    word = n / SamplesPerWord;
    if (word >= band_words[band].size()) begin
      return 2'b00;
    end
    bit_index = 2 * int'(n % SamplesPerWord);
    return {band_words[band][word][bit_index+1], band_words[band][word][bit_index]};
  endfunction

  // Inputs change half a period away from the sampling edge
  always @(negedge smp_clk) begin
    logic [1:0] band0;
    logic [1:0] band1;
    if (!smp_rst_n) begin
      edges_since_reset = 0;
      sample_index = 0;
      running = 1'b0;
    end else begin
      running = edges_since_reset + 1 >= lead;
      if (running) begin
        sample_index = edges_since_reset + 1 - lead;
      end
      edges_since_reset++;
    end
    if (running && sample_index >= samples_loaded() && !exhausted) begin
      exhausted = 1'b1;
      $display("front end: sample file ended at sample %0d", sample_index);
    end
    band0 = running ? sample_bits(0, sample_index) : 2'b00;
    band1 = running ? sample_bits(1, sample_index) : 2'b00;
    l1_i <= band0[0];
    l1_q <= band0[1];
    l5_i <= band1[0];
    l5_q <= band1[1];
  end

  initial begin
    l1_i = 1'b0;
    l1_q = 1'b0;
    l5_i = 1'b0;
    l5_q = 1'b0;
  end

endmodule
