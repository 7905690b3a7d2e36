// Behavioral RF front end replaying sample files into the sample ports
module lfg_tb_front_end (
    input  logic       smp_clk,
    input  logic       smp_rst_n,
    input  logic [7:0] l1_gain,
    input  logic [7:0] l5_gain,
    output logic       l1_i,
    output logic       l1_q,
    output logic       l5_i,
    output logic       l5_q,
    output logic       l1_i_mag,
    output logic       l1_q_mag,
    output logic       l5_i_mag,
    output logic       l5_q_mag
);
  import lfg_pkg::*;

  localparam int unsigned SignHexChars = SignWordW / 4;
  localparam int unsigned GainWords = 256;
  localparam logic [7:0] GainNominal = 8'd128;
  localparam longint unsigned IntervalSamples = 32768;

  // Sign words of both bands, word w holding samples 64w to 64w + 63
  logic [SignWordW-1:0] band_words[NumBands][$];

  // Values before quantization, I in bits 31:16 and Q in 15:0, and the
  // threshold for each gain word. Without level files the magnitudes stay low.
  logic [31:0] band0_levels[];
  logic [31:0] band1_levels[];
  logic [31:0] thresholds[GainWords];
  bit levels_loaded = 1'b0;

  // Sample 0 is presented for the edge this many edges after the first edge
  // that sees the raw reset released. The specification does not state this
  // latency. Two edges is what the design takes, found by comparing the
  // correlator sums of a run with the model. +SMP_LEAD overrides it.
  int unsigned lead = 2;
  longint unsigned edges_since_reset = 0;
  longint unsigned sample_index = 0;
  bit running = 1'b0;
  bit exhausted = 1'b0;

  // Gain port changes, logged with the tick of the first sample they govern
  logic [7:0] last_gain[NumBands];
  int log_file = 0;
  int fraction_file = 0;
  longint unsigned magnitudes_set[NumBands];
  longint unsigned gain_changes = 0;
  longint unsigned unknown_gain_samples = 0;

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
        if (line.len() < SignHexChars) continue;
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
    load_levels(dir);
  endtask

  // Level files are optional, but a test that has one band's file must have
  // both and the threshold table
  task automatic load_levels(input string dir);
    int file;
    longint unsigned samples;
    file = $fopen({dir, "/band0_levels.hex"}, "r");
    if (file == 0) return;
    $fclose(file);
    samples = samples_loaded();
    band0_levels = new[samples];
    band1_levels = new[samples];
    // Read line by line, because Verilator's $readmemh does not fill a
    // dynamic array
    for (int band = 0; band < NumBands; band++) begin
      string path;
      string line;
      longint unsigned count;
      path = $sformatf("%s/band%0d_levels.hex", dir, band);
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "front end: cannot open %s", path);
      count = 0;
      while (count < samples && $fgets(
          line, file
      )) begin
        logic [31:0] level;
        if (line.len() < 8) continue;
        void'($sscanf(line, "%h", level));
        if (band == 0) band0_levels[count] = level;
        else band1_levels[count] = level;
        count++;
      end
      $fclose(file);
    end
    file = $fopen({dir, "/gain_threshold.hex"}, "r");
    if (file == 0) $fatal(1, "front end: cannot open %s/gain_threshold.hex", dir);
    $fclose(file);
    $readmemh({dir, "/gain_threshold.hex"}, thresholds);
    if ($isunknown(
            band0_levels[samples-1]
        ) || $isunknown(
            band1_levels[samples-1]
        ) || $isunknown(
            thresholds[GainWords-1]
        )) begin
      $fatal(1, "front end: level files or threshold table shorter than the sign files");
    end
    levels_loaded = 1'b1;
    $display("front end: two-bit samples from level files, THR[128] = %0d",
             thresholds[GainNominal]);
  endtask

  // Port changes go to gain_log.txt, and with level files the set magnitude
  // bits of each interval of 512 words to fractions.txt
  task automatic open_logs(input string dir);
    log_file = $fopen({dir, "/gain_log.txt"}, "w");
    if (log_file == 0) $fatal(1, "front end: cannot write %s/gain_log.txt", dir);
    if (levels_loaded) begin
      fraction_file = $fopen({dir, "/fractions.txt"}, "w");
      if (fraction_file == 0) $fatal(1, "front end: cannot write %s/fractions.txt", dir);
    end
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

  // Sign and magnitude of one component, {sign, magnitude}
  function automatic logic [1:0] quantize(input logic signed [15:0] value, input logic [7:0] gain);
    logic [16:0] magnitude;
    magnitude = (value < 0) ? 17'(-value) : 17'(value);
    return {value < 0, 32'(magnitude) >= thresholds[gain]};
  endfunction

  // Bits {q_mag, i_mag, q, i} of sample n of a band at a gain word
  function automatic logic [3:0] two_bit_sample(input int band, input longint unsigned n,
                                                input logic [7:0] gain);
    logic [31:0] value;
    logic [ 1:0] in_phase;
    logic [ 1:0] quadrature;
    if (n >= samples_loaded()) return 4'b0000;
    value = (band == 0) ? band0_levels[n] : band1_levels[n];
    in_phase = quantize(value[31:16], gain);
    quadrature = quantize(value[15:0], gain);
    return {quadrature[0], in_phase[0], quadrature[1], in_phase[1]};
  endfunction

  // The word a sample is quantized with is the one the port holds in the
  // sample period before the edge that captures it. An unknown word is
  // counted and the nominal one used, so the test fails but runs on.
  function automatic logic [7:0] gain_in_use(input logic [7:0] port);
    if ($isunknown(port)) begin
      unknown_gain_samples++;
      return GainNominal;
    end
    return port;
  endfunction

  // Inputs change half a period away from the sampling edge
  always @(negedge smp_clk) begin
    logic [3:0] band0;
    logic [3:0] band1;
    logic [7:0] gain  [NumBands];
    if (!smp_rst_n) begin
      edges_since_reset = 0;
      sample_index = 0;
      running = 1'b0;
      magnitudes_set[0] = 0;
      magnitudes_set[1] = 0;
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

    // Gain port log, the tick being the sample formed now
    gain[0] = l1_gain;
    gain[1] = l5_gain;
    for (int band = 0; band < NumBands; band++) begin
      if (gain[band] !== last_gain[band]) begin
        gain_changes++;
        if (log_file != 0) begin
          $fwrite(log_file, "%0d %0d %0d %0d\n", band, running, sample_index, gain[band]);
        end
        last_gain[band] = gain[band];
      end
    end

    if (levels_loaded) begin
      band0 = running ? two_bit_sample(0, sample_index, gain_in_use(gain[0])) : 4'b0000;
      band1 = running ? two_bit_sample(1, sample_index, gain_in_use(gain[1])) : 4'b0000;
    end else begin
      band0 = running ? {2'b00, sample_bits(0, sample_index)} : 4'b0000;
      band1 = running ? {2'b00, sample_bits(1, sample_index)} : 4'b0000;
    end
    if (running && sample_index != 0 && sample_index % IntervalSamples == 0) begin
      for (int band = 0; band < NumBands; band++) begin
        if (fraction_file != 0) begin
          $fwrite(fraction_file, "%0d %0d %0d\n", band, sample_index - IntervalSamples,
                  magnitudes_set[band]);
        end
        magnitudes_set[band] = 0;
      end
    end
    magnitudes_set[0] += band0[2] + band0[3];
    magnitudes_set[1] += band1[2] + band1[3];
    l1_i <= band0[0];
    l1_q <= band0[1];
    l1_i_mag <= band0[2];
    l1_q_mag <= band0[3];
    l5_i <= band1[0];
    l5_q <= band1[1];
    l5_i_mag <= band1[2];
    l5_q_mag <= band1[3];
  end

  initial begin
    l1_i = 1'b0;
    l1_q = 1'b0;
    l5_i = 1'b0;
    l5_q = 1'b0;
    l1_i_mag = 1'b0;
    l1_q_mag = 1'b0;
    l5_i_mag = 1'b0;
    l5_q_mag = 1'b0;
    last_gain[0] = 8'bx;
    last_gain[1] = 8'bx;
    magnitudes_set[0] = 0;
    magnitudes_set[1] = 0;
  end

endmodule
