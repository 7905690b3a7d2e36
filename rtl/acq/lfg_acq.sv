// Acquisition unit: snapshot capture, parallel code search and result records
//
// A capture copies both bands from one block boundary into the snapshot RAMs.
// A search wipes one Doppler bin at a time, correlates it in the lane array
// and keeps the three strongest cells and the noise floor for the result
// record. A handover passes a start image from a peak to the sequencer.
module lfg_acq
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                                tap_valid,
    input logic                  [NumBands-1:0][SignWordW-1:0] tap_words,
          lfg_ring_status_if.dst                               status,
          lfg_fill_if.acq                                      fill,
          lfg_rec_if.producer                                  rec,
          lfg_reg_if.unit                                      reg_bus,
          lfg_handover_if.acq                                  handover,

    output logic [31:0] irq_set
);

  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqHandover = 3;
  localparam int unsigned IrqCaptured = 4;
  localparam int unsigned IrqAborted = 5;
  localparam int unsigned IrqFailed = 6;

  // Registers and commands
  logic                                       capture_cmd;
  logic                                       search_cmd;
  logic                                       handover_cmd;
  logic         [      ChanW-1:0]             handover_chan;
  logic         [            1:0]             handover_peak;
  search_cfg_t                                cfg;
  logic         [      FreqW-1:0]             aid_car_ratio;
  logic         [       RegW-1:0]             aid_code_ratio;
  logic         [           15:0]             aid_code_offset;
  logic                                       aid_centre;
  logic                                       aid_phase;
  logic         [      FreqW-1:0]             ho_code_nom;
  logic         [           15:0]             ho_ratio;
  logic         [            4:0]             ho_shift;
  logic         [    PeriodW-1:0]             ho_period;

  // Snapshot
  logic                                       capturing;
  logic                                       snap_valid;
  logic                                       snap_stale;
  logic         [   SnapNumW-1:0]             snap_num;
  logic         [      TickW-1:0]             snap_tick;
  logic                                       captured;
  logic                                       aborted;
  logic                                       snap_rd_en;
  logic         [  SnapAddrW-1:0]             snap_rd_addr;
  logic         [ SnapEntryW-1:0]             snap_rd_data;

  // Search: the wipe into the decimated buffer, the lane array against the
  // replica from the code buffer, the squares into the noncoherent store, and
  // the peaks
  logic                                       searching;
  logic                                       fill_flag;
  logic         [     CauseW-1:0]             cause;
  logic                                       done_set;
  logic                                       fail_set;
  logic         [ 2*AxiDataW-1:0]             result;
  logic         [   NumBands-1:0]             band_result;
  logic         [CycleCountW-1:0]             cycles;
  logic                                       fill_start;
  logic                                       fill_done;
  logic                                       fill_err;
  logic         [      ChipW-1:0]             code_length;
  logic                                       run_start;
  search_cfg_t                                run_cfg;
  search_plan_t                               plan;

  logic                                       wipe_busy;
  logic                                       wipe_valid;
  logic         [   2*QuantW-1:0]             wipe_data;
  logic                                       wipe_last;
  logic                                       wipe_ready;
  logic                                       sample_valid;
  logic         [   2*QuantW-1:0]             sample;
  logic                                       sample_pop;
  logic                                       code_valid;
  logic                                       code_neg;
  logic                                       code_pop;
  lane_op_t                                   op;
  logic                                       issue_busy;
  logic                                       drain_valid;
  logic                                       drain_first;
  logic                                       drain_final;
  lane_acc_t                                  drain_i         [RowLanes];
  lane_acc_t                                  drain_q         [RowLanes];
  logic                                       word_valid;
  logic         [   RowLanes-1:0][PowerW-1:0] word_power;
  logic                                       select_done;
  peak_t                                      peaks           [NumPeaks];
  logic         [            1:0]             peak_count;
  logic         [     PowerW-1:0]             noise;
  logic                                       unused_settings;

  // Handover
  logic                                       result_valid;
  logic         [  HalfChipW-1:0]             held_phase      [NumPeaks];
  logic         [      FreqW-1:0]             held_word       [NumPeaks];
  logic                                       handover_busy;
  logic         [     CauseW-1:0]             handover_cause;
  logic                                       handover_done;
  logic                                       handover_fail;

  lfg_acq_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_bus        (reg_bus),
      .time_valid     (status.time_valid),
      .capturing      (capturing),
      .snap_valid     (snap_valid),
      .snap_stale     (snap_stale),
      .snap_num       (snap_num),
      .snap_tick      (snap_tick),
      .searching      (searching),
      .fill_done      (fill_flag),
      .search_cause   (cause),
      .band_result    (band_result),
      .handover_busy  (handover_busy),
      .result_valid   (result_valid),
      .handover_cause (handover_cause),
      .result         (result),
      .used_centre    (run_cfg.centre),
      .used_first     (run_cfg.first),
      .cycles         (cycles),
      .capture_cmd    (capture_cmd),
      .search_cmd     (search_cmd),
      .handover_cmd   (handover_cmd),
      .handover_chan  (handover_chan),
      .handover_peak  (handover_peak),
      .cfg            (cfg),
      .aid_car_ratio  (aid_car_ratio),
      .aid_code_ratio (aid_code_ratio),
      .aid_code_offset(aid_code_offset),
      .aid_centre     (aid_centre),
      .aid_phase      (aid_phase),
      .ho_code_nom    (ho_code_nom),
      .ho_ratio       (ho_ratio),
      .ho_shift       (ho_shift),
      .ho_period      (ho_period)
  );

  // Search settings that only the code fill and the record use
  assign unused_settings = ^{run_cfg.mode, run_cfg.chan, run_cfg.active, run_cfg.coh, run_cfg.tag,
                             wipe_busy, issue_busy};

  lfg_acq_handover u_handover (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd       (handover_cmd),
      .cmd_chan  (handover_chan),
      .cmd_peak  (handover_peak),
      .peak_phase(held_phase),
      .peak_word (held_word),
      .snap_tick (snap_tick),
      .code_nom  (ho_code_nom),
      .ratio     (ho_ratio),
      .shift     (ho_shift),
      .period    (ho_period),
      .handover  (handover),
      .busy      (handover_busy),
      .cause     (handover_cause),
      .done_set  (handover_done),
      .fail_set  (handover_fail)
  );

  lfg_acq_snapshot u_snapshot (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (capture_cmd),
      .tap_valid (tap_valid),
      .tap_words (tap_words),
      .status    (status),
      .capturing (capturing),
      .snap_valid(snap_valid),
      .snap_stale(snap_stale),
      .snap_num  (snap_num),
      .snap_tick (snap_tick),
      .captured  (captured),
      .aborted   (aborted),
      .rd_en     (snap_rd_en),
      .rd_band   (run_cfg.band),
      .rd_addr   (snap_rd_addr),
      .rd_data   (snap_rd_data)
  );

  lfg_acq_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .search_cmd     (search_cmd),
      .cfg            (cfg),
      .snap_num       (snap_num),
      .capture_cmd    (capture_cmd),
      .aid_centre     (aid_centre),
      .aid_phase      (aid_phase),
      .aid_car_ratio  (aid_car_ratio),
      .aid_code_ratio (aid_code_ratio),
      .aid_code_offset(aid_code_offset),
      .fill_start     (fill_start),
      .fill_done      (fill_done),
      .fill_err       (fill_err),
      .code_length    (code_length),
      .run_start      (run_start),
      .run_cfg        (run_cfg),
      .plan           (plan),
      .select_done    (select_done),
      .peaks          (peaks),
      .peak_count     (peak_count),
      .noise          (noise),
      .rec            (rec),
      .searching      (searching),
      .fill_flag      (fill_flag),
      .cause          (cause),
      .done_set       (done_set),
      .fail_set       (fail_set),
      .result         (result),
      .band_result    (band_result),
      .cycles         (cycles),
      .result_valid   (result_valid),
      .held_phase     (held_phase),
      .held_word      (held_word)
  );

  lfg_acq_code u_code (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_start (fill_start),
      .fill_chan  (cfg.chan),
      .fill_active(cfg.active),
      .fill_done  (fill_done),
      .fill_err   (fill_err),
      .code_length(code_length),
      .fill       (fill),
      .start      (run_start),
      .boc        (plan.boc),
      .two_len    (plan.two_len),
      .first      (run_cfg.first),
      .bin_count  (run_cfg.bin_count),
      .passes     (plan.passes),
      .samples    (plan.samples),
      .pop        (code_pop),
      .bit_valid  (code_valid),
      .bit_neg    (code_neg)
  );

  lfg_acq_wipe u_wipe (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (run_start),
      .fast      (plan.fast),
      .first_word(plan.first_word),
      .step      (run_cfg.step),
      .bin_count (run_cfg.bin_count),
      .groups    (plan.groups),
      .busy      (wipe_busy),
      .rd_en     (snap_rd_en),
      .rd_addr   (snap_rd_addr),
      .rd_data   (snap_rd_data),
      .out_valid (wipe_valid),
      .out_data  (wipe_data),
      .out_last  (wipe_last),
      .out_ready (wipe_ready)
  );

  lfg_acq_decbuf u_decbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (run_start),
      .fast     (plan.fast),
      .bin_count(run_cfg.bin_count),
      .passes   (plan.passes),
      .samples  (plan.samples),
      .in_valid (wipe_valid),
      .in_data  (wipe_data),
      .in_last  (wipe_last),
      .in_ready (wipe_ready),
      .out_pop  (sample_pop),
      .out_valid(sample_valid),
      .out_data (sample)
  );

  lfg_acq_issue u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (run_start),
      .bin_count   (run_cfg.bin_count),
      .passes      (plan.passes),
      .noncoh      (run_cfg.noncoh),
      .interval    (plan.interval),
      .sample_valid(sample_valid),
      .sample      (sample),
      .sample_pop  (sample_pop),
      .code_valid  (code_valid),
      .code_neg    (code_neg),
      .code_pop    (code_pop),
      .op          (op),
      .busy        (issue_busy)
  );

  lfg_acq_array u_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .op         (op),
      .drain_valid(drain_valid),
      .drain_first(drain_first),
      .drain_final(drain_final),
      .drain_i    (drain_i),
      .drain_q    (drain_q)
  );

  lfg_acq_drain u_drain (
      .clk        (clk),
      .rst_n      (rst_n),
      .shift      (run_cfg.shift),
      .drain_valid(drain_valid),
      .drain_first(drain_first),
      .drain_final(drain_final),
      .drain_i    (drain_i),
      .drain_q    (drain_q),
      .word_valid (word_valid),
      .word_power (word_power)
  );

  lfg_acq_select u_select (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (run_start),
      .bin_count (run_cfg.bin_count),
      .passes    (plan.passes),
      .count     (run_cfg.count),
      .first     (run_cfg.first),
      .two_len   (plan.two_len),
      .first_word(plan.first_word),
      .step      (run_cfg.step),
      .word_valid(word_valid),
      .word_power(word_power),
      .done      (select_done),
      .peaks     (peaks),
      .peak_count(peak_count),
      .noise     (noise)
  );

  // Interrupt set pulses of the ACQ class
  always_comb begin
    irq_set              = '0;
    irq_set[IrqDone]     = done_set;
    irq_set[IrqHandover] = handover_done;
    irq_set[IrqCaptured] = captured;
    irq_set[IrqAborted]  = aborted;
    irq_set[IrqFailed]   = fail_set || handover_fail;
  end

endmodule
