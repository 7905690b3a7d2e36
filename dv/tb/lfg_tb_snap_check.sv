// Snapshot ring records against the model's expected records. Each request
// the script makes has a list of candidate records, one for every block its
// stamp may take, and is expected either to arrive or to be dropped.
module lfg_tb_snap_check;
  import lfg_pkg::*;

  localparam int unsigned RecordBeats = 9;

  typedef logic [AxiDataW-1:0] beat_t;

  beat_t candidate_beats[$];
  int unsigned request_first[$];
  int unsigned request_count[$];
  bit request_arrives[$];
  int request_matched[$];
  int unsigned request_block[$];
  int unsigned checked = 0;
  int unsigned matched = 0;
  int unsigned mismatches = 0;
  int unsigned report_limit = 10;

  task automatic load(input string path);
    int file;
    string line;
    file = $fopen(path, "r");
    if (file == 0) return;
    while ($fgets(
        line, file
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if (line[0] == "Q") begin
        int unsigned count;
        int unsigned arrives;
        void'($sscanf(line.substr(2, line.len() - 1), "%d %d", count, arrives));
        request_first.push_back(candidate_beats.size());
        request_count.push_back(count);
        request_arrives.push_back(arrives != 0);
        request_matched.push_back(-1);
        request_block.push_back(0);
      end else begin
        beat_t beat;
        void'($sscanf(line, "%h", beat));
        candidate_beats.push_back(beat);
      end
    end
    $fclose(file);
    $display("snapshot records: %0d requests from %s", request_first.size(), path);
  endtask

  // Each mismatch counts as a failure of the test
  function automatic void mismatch(input string message);
    mismatches++;
    if (mismatches <= report_limit) board.fail({"snapshot records: ", message});
    else board.failures++;
  endfunction

  function automatic string header_text(input beat_t header);
    return $sformatf(
        "channel %0d source %0d state %0d bank %0d B_eff %0d",
        header[14:8],
        header[17:16],
        header[6:4],
        header[7],
        header[62:24]
    );
  endfunction

  // Words of the state image that differ from a candidate
  function automatic string image_difference(input beat_t got[$], input int unsigned first);
    string text;
    text = "";
    for (int k = 1; k < RecordBeats; k++) begin
      for (int j = 0; j < 4; j++) begin
        logic [31:0] seen;
        logic [31:0] want;
        seen = got[k][32*j+:32];
        want = candidate_beats[first+k][32*j+:32];
        if (seen !== want)
          text = {text, $sformatf(" w%0d=%08h(exp %08h)", 4 * (k - 1) + j, seen, want)};
      end
    end
    return text;
  endfunction

  // A record must equal a candidate of a request not yet matched, its header first
  function automatic void check_record(input beat_t unit[$]);
    int closest_request;
    int closest_first;
    checked++;
    if (unit.size() != RecordBeats) begin
      mismatch($sformatf("record of %0d beats: %s", unit.size(), header_text(unit[0])));
      return;
    end
    closest_request = -1;
    closest_first   = -1;
    for (int r = 0; r < request_first.size(); r++) begin
      if (request_matched[r] >= 0) continue;
      for (int c = 0; c < int'(request_count[r]); c++) begin
        int unsigned first;
        bit same;
        first = request_first[r] + RecordBeats * c;
        if (unit[0] !== candidate_beats[first]) continue;
        same = 1'b1;
        for (int k = 1; k < RecordBeats; k++) same &= unit[k] === candidate_beats[first+k];
        if (same) begin
          request_matched[r] = c;
          request_block[r]   = unit[0][62:24];
          matched++;
          if (!request_arrives[r]) begin
            mismatch($sformatf(
                     "record of request %0d arrived, the model has it dropped: %s",
                     r,
                     header_text(
                         unit[0]
                     )
                     ));
          end
          return;
        end
        if (closest_request < 0) begin
          closest_request = r;
          closest_first   = first;
        end
      end
    end
    if (closest_request >= 0) begin
      mismatch($sformatf(
               "%s differs from request %0d:%s",
               header_text(
                   unit[0]
               ),
               closest_request,
               image_difference(
                   unit, closest_first
               )
               ));
    end else begin
      mismatch($sformatf("no request expects %s", header_text(unit[0])));
    end
  endfunction

  // Requests that arrived, and the block each took
  function automatic int unsigned arrived();
    return matched;
  endfunction

  function automatic int block_of(input int unsigned request);
    if (request >= request_first.size() || request_matched[request] < 0) return -1;
    return request_block[request];
  endfunction

  // Every request expected to arrive has arrived, and the others are the drops
  function automatic int unsigned missing();
    int unsigned count = 0;
    for (int r = 0; r < request_first.size(); r++) begin
      if (request_arrives[r] && request_matched[r] < 0) count++;
    end
    return count;
  endfunction

  function automatic int unsigned expected_drops();
    int unsigned count = 0;
    for (int r = 0; r < request_first.size(); r++) count += !request_arrives[r];
    return count;
  endfunction

endmodule
