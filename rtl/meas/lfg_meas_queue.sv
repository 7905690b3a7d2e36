// Request queue of the snapshot and restore sequencer
//
// Starts, restores, handovers and snapshots wait in one FIFO in the order they
// were taken, and rollbacks wait in a queue of their own that is always served
// first. A cancel marks a waiting guard snapshot dead, and a dead entry is
// dropped when it reaches the head.
module lfg_meas_queue
  import lfg_pkg::*;
  import lfg_meas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SEQ_CMD pulse
    input logic             cmd_valid,
    input logic [ChanW-1:0] cmd_chan,
    input logic             cmd_restore,

    // Reconfiguration requests
    input  logic                        rcfg_req,
    input  rseq_kind_e                  rcfg_kind,
    input  logic       [     ChanW-1:0] rcfg_chan,
    input  logic       [GuardSlotW-1:0] rcfg_slot,
    input  logic                        rcfg_to_ring,
    input  logic       [    BlockW-1:0] rcfg_block,
    input  logic                        rcfg_bank,
    output logic                        rcfg_ack,
    input  logic                        cancel,
    input  logic       [     ChanW-1:0] cancel_chan,

    // Handover starts
    input  logic                        ho_req,
    input  logic            [ChanW-1:0] ho_chan,
    input  handover_image_t             ho_image_in,
    output logic                        ho_ack,
    output handover_image_t             ho_image,
    input  logic                        ho_finish,

    // Head towards the sequencer
    output logic     head_valid,
    output seq_req_t head,
    input  logic     take,

    // A SEQ_CMD request is waiting or in service
    input  logic cmd_finish,
    output logic cmd_busy
);

  seq_req_t [QueueDepth-1:0] entry_q;
  logic [QueueDepth-1:0] live_q;
  logic [QueueIdxW-1:0] rd_ptr_q;
  logic [QueueIdxW-1:0] wr_ptr_q;
  logic [QueueCountW-1:0] count_q;
  seq_req_t [RollbackDepth-1:0] rb_entry_q;
  logic [RollbackIdxW-1:0] rb_rd_ptr_q;
  logic [RollbackIdxW-1:0] rb_wr_ptr_q;
  logic [RollbackCountW-1:0] rb_count_q;
  logic ho_held_q;
  handover_image_t ho_image_q;
  logic cmd_busy_q;

  logic rb_take;
  logic other_room;
  logic rcfg_main_take;
  logic ho_take;
  logic first_push;
  seq_req_t rcfg_entry;
  seq_req_t ho_entry;
  seq_req_t first_entry;
  logic cmd_push;
  seq_req_t cmd_entry;
  logic [QueueDepth-1:0] cancel_hit;
  logic head_is_rb;
  logic main_head_live;
  logic main_pop;
  logic dead_pop;
  logic [QueueIdxW-1:0] second_ptr;
  logic [1:0] push_count;
  logic [QueueIdxW-1:0] wr_next;

  // Acceptance
  assign rb_take = rcfg_req && rcfg_kind == RSEQ_ROLLBACK &&
      rb_count_q != RollbackCountW'(RollbackDepth);
  assign other_room = count_q <= QueueCountW'(QueueDepth - 2);
  assign rcfg_main_take = rcfg_req && rcfg_kind != RSEQ_ROLLBACK && other_room;
  assign ho_take = ho_req && !(rcfg_req && rcfg_kind != RSEQ_ROLLBACK) && !ho_held_q && other_room;
  assign rcfg_ack = rb_take || rcfg_main_take;
  assign ho_ack = ho_take;

  assign rcfg_entry = '{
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
          to_ring: rcfg_to_ring || rcfg_kind == RSEQ_SOFT_SNAP,
          block: rcfg_block,
          bank: rcfg_bank
      };
  assign ho_entry = '{
          kind: REQ_HANDOVER,
          chan: ho_chan,
          slot: '0,
          to_ring: 1'b1,
          block: '0,
          bank: 1'b0
      };
  assign first_entry = rcfg_main_take ? rcfg_entry : ho_entry;

  assign first_push = rcfg_main_take || ho_take;
  assign cmd_push = cmd_valid;
  assign cmd_entry = '{
          kind: cmd_restore ? REQ_RESTORE : REQ_START,
          chan: cmd_chan,
          slot: '0,
          to_ring: 1'b0,
          block: '0,
          bank: 1'b0
      };

  // Cancel of waiting guard snapshots
  always_comb begin
    for (int index = 0; index < QueueDepth; index++) begin
      cancel_hit[index] = cancel && entry_q[index].kind == REQ_GUARD_SNAP &&
          entry_q[index].chan == cancel_chan;
    end
  end

  // Head
  assign head_is_rb = (rb_count_q != '0);
  assign main_head_live = (count_q != '0) && live_q[rd_ptr_q] && !cancel_hit[rd_ptr_q];
  assign head_valid = head_is_rb || main_head_live;
  assign head = head_is_rb ? rb_entry_q[rb_rd_ptr_q] : entry_q[rd_ptr_q];
  assign dead_pop = !head_is_rb && (count_q != '0) && !main_head_live;
  assign main_pop = dead_pop || (take && !head_is_rb);

  assign push_count = 2'(first_push) + 2'(cmd_push);
  assign second_ptr = first_push ? wr_ptr_q + 1'b1 : wr_ptr_q;
  assign wr_next = wr_ptr_q + QueueIdxW'(push_count);

  // Main FIFO. Up to two entries enter in a cycle, a request from the
  // reconfiguration or acquisition unit first and then the SEQ_CMD pulse,
  // which always finds room.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q   <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      live_q <= live_q & ~cancel_hit;
      if (first_push) begin
        live_q[wr_ptr_q] <= !(cancel && rcfg_main_take && rcfg_kind == RSEQ_GUARD_SNAP &&
            rcfg_chan == cancel_chan);
      end
      if (cmd_push) begin
        live_q[second_ptr] <= 1'b1;
      end
      if (main_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      wr_ptr_q <= wr_next;
      count_q  <= count_q + QueueCountW'(push_count) - QueueCountW'(main_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (first_push) begin
      entry_q[wr_ptr_q] <= first_entry;
    end
    if (cmd_push) begin
      entry_q[second_ptr] <= cmd_entry;
    end
  end

  // Rollback queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb_rd_ptr_q <= '0;
      rb_wr_ptr_q <= '0;
      rb_count_q  <= '0;
    end else begin
      if (rb_take) begin
        rb_wr_ptr_q <= rb_wr_ptr_q + 1'b1;
      end
      if (take && head_is_rb) begin
        rb_rd_ptr_q <= rb_rd_ptr_q + 1'b1;
      end
      rb_count_q <= rb_count_q + RollbackCountW'(rb_take) - RollbackCountW'(take && head_is_rb);
    end
  end

  always_ff @(posedge clk) begin
    if (rb_take) begin
      rb_entry_q[rb_wr_ptr_q] <= rcfg_entry;
    end
  end

  // Handover image, held until its request is finished
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ho_held_q <= 1'b0;
    end else if (ho_take) begin
      ho_held_q <= 1'b1;
    end else if (ho_finish) begin
      ho_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ho_take) begin
      ho_image_q <= ho_image_in;
    end
  end

  assign ho_image = ho_image_q;

  // Register lock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_busy_q <= 1'b0;
    end else if (cmd_valid) begin
      cmd_busy_q <= 1'b1;
    end else if (cmd_finish) begin
      cmd_busy_q <= 1'b0;
    end
  end

  assign cmd_busy = cmd_busy_q;

endmodule
