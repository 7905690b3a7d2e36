// Compares record units from a ring with the units the transaction model expects
module lfg_tb_rec_check;
  import lfg_pkg::*;

  typedef logic [AxiDataW-1:0] beat_t;

  beat_t expected_beats[$];
  int unsigned expected_first[$];
  int unsigned expected_length[$];
  bit header_only[$];

  // Records checked inside a header-only unit: position k in the unit and the first of its two beats
  int unsigned unit_checks_first[$];
  int unsigned unit_checks_count[$];
  int unsigned record_position[$];
  int unsigned record_beat[$];
  int unsigned checked = 0;
  int unsigned mismatches = 0;
  int unsigned report_limit = 20;

  // Every unit received is also written here when a file is open
  int record_file = 0;

  task automatic load(input string path);
    int file;
    string line;
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "records: cannot open %s", path);
    end
    while ($fgets(
        line, file
    )) begin
      int unsigned length;
      if (line.len() < 2 || line[0] == "#") continue;
      if (line[0] == "U" || line[0] == "H") begin
        void'($sscanf(line.substr(2, line.len() - 1), "%d", length));
        expected_first.push_back(expected_beats.size());
        expected_length.push_back(length);
        header_only.push_back(line[0] == "H");
        unit_checks_first.push_back(record_position.size());
        unit_checks_count.push_back(0);
      end else if (line[0] == "C") begin
        int unsigned position;
        void'($sscanf(line.substr(2, line.len() - 1), "%d", position));
        record_position.push_back(position);
        record_beat.push_back(expected_beats.size());
        unit_checks_count[unit_checks_count.size()-1]++;
      end else begin
        beat_t beat;
        void'($sscanf(line, "%h", beat));
        expected_beats.push_back(beat);
      end
    end
    $fclose(file);
    $display("records: %0d expected units from %s", expected_first.size(), path);
  endtask

  function automatic int unsigned expected_units();
    return expected_first.size();
  endfunction

  function automatic string field(input string name, input longint got, input longint want);
    if (got == want) return "";
    return $sformatf(" %s=0x%0h(exp 0x%0h)", name, got, want);
  endfunction

  // Field-level difference of two beats of the same record position
  function automatic string describe(input beat_t got[2], input beat_t want[2], input bit header);
    string text;
    text = "";
    if (header) begin
      text = {text, field("count", got[0][11:4], want[0][11:4])};
      text = {text, field("tick", got[0][63:16], want[0][63:16])};
      text = {text, field("epoch", got[0][95:64], want[0][95:64])};
      text = {text, field("drops", got[0][127:96], want[0][127:96])};
      text = {text, field("mask_lo", got[1][63:0], want[1][63:0])};
      text = {text, field("mask_hi", got[1][127:64], want[1][127:64])};
    end else begin
      text = {text, field("lock", got[0][7:4], want[0][7:4])};
      text = {text, field("chan", got[0][14:8], want[0][14:8])};
      text = {text, field("chip", got[0][29:16], want[0][29:16])};
      text = {text, field("pscale", got[0][31:30], want[0][31:30])};
      text = {text, field("code_frac", got[0][63:32], want[0][63:32])};
      text = {text, field("car_phase", got[0][95:64], want[0][95:64])};
      text = {text, field("car_cycles", got[0][127:96], want[0][127:96])};
      text = {text, field("period", got[1][15:0], want[1][15:0])};
      text = {text, field("slips", got[1][31:16], want[1][31:16])};
      text = {text, field("car_fw", got[1][63:32], want[1][63:32])};
      text = {text, field("prompt_i", got[1][87:64], want[1][87:64])};
      text = {text, field("prompt_q", got[1][111:88], want[1][111:88])};
      text = {text, field("cn0", got[1][127:112], want[1][127:112])};
    end
    return text;
  endfunction

  function automatic void mismatch(input string message);
    mismatches++;
    if (mismatches <= report_limit) begin
      $error("records: %s", message);
    end
  endfunction

  // Unit number `index` of the ring against the expected unit with the same number
  function automatic void check_unit(input beat_t unit[$]);
    int unsigned index;
    int unsigned first;
    int unsigned length;
    if (record_file != 0) begin
      $fwrite(record_file, "U %0d\n", unit.size());
      foreach (unit[k]) $fwrite(record_file, "%032h\n", unit[k]);
      $fflush(record_file);
    end
    index = checked;
    checked++;
    if (index >= expected_first.size()) begin
      return;
    end
    first  = expected_first[index];
    length = expected_length[index];
    if (unit.size() != length) begin
      mismatch($sformatf(
               "unit %0d has %0d beats, expected %0d (header %h, expected %h)",
               index,
               unit.size(),
               length,
               unit[0],
               expected_beats[first]
               ));
      return;
    end
    // A header-only unit compares its header here and the records it lists below
    for (int k = 0; k < (header_only[index] ? 2 : length); k += 2) begin
      beat_t got [2];
      beat_t want[2];
      got[0]  = unit[k];
      got[1]  = (k + 1 < length) ? unit[k+1] : '0;
      want[0] = expected_beats[first+k];
      want[1] = (k + 1 < length) ? expected_beats[first+k+1] : '0;
      if (got[0] !== want[0] || got[1] !== want[1]) begin
        mismatch($sformatf(
                 "unit %0d (epoch %0d) %s:%s",
                 index,
                 expected_beats[first][95:64],
                 (k == 0) ? "header" : $sformatf(
                     "record of channel %0d", want[0][14:8]
                 ),
                 describe(
                     got, want, k == 0
                 )
                 ));
      end
    end
    if (header_only[index]) check_records(index, unit);
  endfunction

  // The records of a header-only unit that the model predicts
  function automatic void check_records(input int unsigned index, input beat_t unit[$]);
    for (int j = 0; j < unit_checks_count[index]; j++) begin
      int unsigned position;
      int unsigned first;
      beat_t got[2];
      beat_t want[2];
      position = record_position[unit_checks_first[index]+j];
      first = record_beat[unit_checks_first[index]+j];
      want[0] = expected_beats[first];
      want[1] = expected_beats[first+1];
      if (3 + 2 * position > unit.size()) begin
        mismatch($sformatf("unit %0d has no record %0d", index, position));
        continue;
      end
      got[0] = unit[2+2*position];
      got[1] = unit[3+2*position];
      if (got[0] !== want[0] || got[1] !== want[1]) begin
        mismatch($sformatf(
                 "unit %0d (epoch %0d) record of channel %0d:%s",
                 index,
                 expected_beats[expected_first[index]][95:64],
                 want[0][14:8],
                 describe(
                     got, want, 1'b0
                 )
                 ));
      end
    end
  endfunction

  function automatic bit all_checked();
    return checked >= expected_first.size();
  endfunction

endmodule
