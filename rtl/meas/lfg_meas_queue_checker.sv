// Assertions on the sequencer's request queue and snapshot records
//
// The checker keeps its own queues from the requests taken at the unit's ports
// and checks every request that enters service against them: none lost, none
// served twice, rollbacks ahead of everything waiting, one in service at a time.
module lfg_meas_queue_checker
  import lfg_pkg::*;
  import lfg_meas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        cmd_valid,
    input logic       [     ChanW-1:0] cmd_chan,
    input logic                        cmd_restore,
    input logic                        rcfg_req,
    input rseq_kind_e                  rcfg_kind,
    input logic       [     ChanW-1:0] rcfg_chan,
    input logic       [GuardSlotW-1:0] rcfg_slot,
    input logic       [    BlockW-1:0] rcfg_block,
    input logic                        rcfg_bank,
    input logic                        rcfg_ack,
    input logic                        rcfg_done,
    input logic                        cancel,
    input logic       [     ChanW-1:0] cancel_chan,
    input logic                        ho_req,
    input logic       [     ChanW-1:0] ho_chan,
    input logic                        ho_ack,
    input logic                        ho_done,
    input logic                        cmd_finish,

    input logic     take,
    input seq_req_t head,

    input logic                  unit_valid,
    input logic [UnitBeatsW-1:0] unit_beats,
    input logic                  unit_ready,
    input logic                  unit_accept,
    input logic                  beat_valid,
    input logic                  beat_ready,
    input logic                  beat_last
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst_n !== 1'b1);

  typedef struct {
    req_kind_e             kind;
    logic [ChanW-1:0]      chan;
    logic [GuardSlotW-1:0] slot;
    logic [BlockW-1:0]     block;
    logic                  bank;
    bit                    live;
  } waiting_t;

  waiting_t    main_model    [$];
  waiting_t    rollback_model[$];
  logic        in_service_q;
  logic        lost_q;
  logic        wrong_q;
  logic        overtaken_q;
  logic        in_unit_q;
  int unsigned beats_q;

  logic        finish;
  logic        beat_take;

  assign finish    = cmd_finish || ho_done || rcfg_done;
  assign beat_take = beat_valid && beat_ready;

  function automatic void cancel_waiting(input logic [ChanW-1:0] chan);
    foreach (main_model[index]) begin
      if (main_model[index].kind == REQ_GUARD_SNAP && main_model[index].chan == chan) begin
        main_model[index].live = 1'b0;
      end
    end
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      main_model.delete();
      rollback_model.delete();
      in_service_q <= 1'b0;
      lost_q       <= 1'b0;
      wrong_q      <= 1'b0;
      overtaken_q  <= 1'b0;
    end else begin
      waiting_t expected;
      lost_q      <= 1'b0;
      wrong_q     <= 1'b0;
      overtaken_q <= 1'b0;
      if (cancel) cancel_waiting(cancel_chan);

      // Service order
      if (take) begin
        in_service_q <= 1'b1;
        while (main_model.size() != 0 && !main_model[0].live) void'(main_model.pop_front());
        if (rollback_model.size() != 0) begin
          expected = rollback_model.pop_front();
          overtaken_q <= (head.kind != REQ_ROLLBACK);
          wrong_q <= head.chan != expected.chan || head.slot != expected.slot ||
              head.block != expected.block || head.bank != expected.bank;
        end else if (main_model.size() != 0) begin
          expected = main_model.pop_front();
          wrong_q  <= head.kind != expected.kind || head.chan != expected.chan ||
              ((expected.kind == REQ_GUARD_SNAP) &&
               (head.slot != expected.slot || head.block != expected.block));
        end else begin
          lost_q <= 1'b1;
        end
      end else if (finish) begin
        in_service_q <= 1'b0;
      end

      // Requests taken, in the queue's order within a cycle
      if (rcfg_req && rcfg_ack) begin
        expected = '{
            kind:
            (
            rcfg_kind == RSEQ_ROLLBACK
            ) ?
            REQ_ROLLBACK
            : (
            rcfg_kind == RSEQ_GUARD_SNAP
            ) ?
            REQ_GUARD_SNAP
            :
            REQ_SOFT_SNAP,
            chan: rcfg_chan,
            slot: rcfg_slot,
            block: rcfg_block,
            bank: rcfg_bank,
            live: 1'b1
        };
        if (rcfg_kind == RSEQ_ROLLBACK) begin
          rollback_model.push_back(expected);
        end else begin
          main_model.push_back(expected);
        end
      end
      if (ho_req && ho_ack) begin
        main_model.push_back('{REQ_HANDOVER, ho_chan, '0, '0, 1'b0, 1'b1});
      end
      if (cmd_valid) begin
        main_model.push_back('{cmd_restore ? REQ_RESTORE : REQ_START, cmd_chan, '0, '0, 1'b0, 1'b1
                             });
      end
      if (cancel) cancel_waiting(cancel_chan);
    end
  end

  // Record units, each snapshot record one unit of nine beats
  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      in_unit_q <= 1'b0;
      beats_q   <= 0;
    end else begin
      if (unit_valid && unit_ready && unit_accept) begin
        in_unit_q <= 1'b1;
        beats_q   <= 0;
      end
      if (beat_take) begin
        beats_q <= beats_q + 1;
        if (beat_last) in_unit_q <= 1'b0;
      end
    end
  end

  assert property (!lost_q)
  else $error("meas queue: a request entered service with nothing waiting");

  assert property (!wrong_q)
  else $error("meas queue: request served out of order, or changed while waiting");

  assert property (!overtaken_q)
  else $error("meas queue: a request was served while a rollback waited");

  // The report of a request trails its last step by a cycle, so the next
  // request can be taken in the cycle of that report
  assert property (take |-> !in_service_q || finish)
  else $error("meas queue: two requests in service");

  assert property (finish |-> in_service_q)
  else $error("meas queue: a request finished that was not in service");

  assert property (cmd_finish + ho_done + rcfg_done <= 1)
  else $error("meas queue: two requests finished in one cycle");

  assert property (rcfg_ack |-> rcfg_req)
  else $error("meas queue: ack without a request");

  assert property (ho_ack |-> ho_req)
  else $error("meas queue: handover ack without a request");

  assert property (unit_valid |-> unit_beats == UnitBeatsW'(SnapBeats))
  else $error("meas: snapshot unit of %0d beats", $sampled(unit_beats));

  assert property (unit_valid && !unit_ready |=> unit_valid)
  else $error("meas: snapshot offer withdrawn before the answer");

  assert property (unit_valid |-> !in_unit_q)
  else $error("meas: snapshot offer while a record streams");

  assert property (beat_valid |-> in_unit_q)
  else $error("meas: snapshot beat outside an accepted unit");

  assert property (beat_take |-> beat_last == (beats_q == SnapBeats - 1))
  else $error("meas: snapshot beat_last on beat %0d", $sampled(beats_q));

endmodule
