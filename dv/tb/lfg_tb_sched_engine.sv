// Correlator engine stand-in: 64 busy cycles per burst, events, write-back.
// A period ends at each dump. Under a bank switch the dump into the target
// period is the switch dump, and sometimes the window base stays one burst
// behind it (acc[1] bit 0 of the state carries that).
module lfg_tb_sched_engine
  import lfg_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
           lfg_burst_if.engine             burst,
    output logic                           evt_valid,
    output logic               [ChanW-1:0] evt_chan,
    output logic                           evt_dump
);

  localparam int WbDelay = 4;

  int unsigned max_gap = 3;
  int unsigned dump_pct = 50;
  int unsigned late_base_pct = 50;
  bit stall = 1'b0;

  burst_desc_t pend;
  bit pend_valid;
  burst_desc_t run;
  bit run_active;
  int run_cycle;
  int gap_left;
  int dump_at;
  int latch_at;
  bit latch_late;
  int wb_timer;
  bit wb_armed;
  burst_wb_t wb_next;

  // Engine state after the burst, as the testbench expects it
  function automatic eng_state_t advance_state(input burst_desc_t desc, input bit dumped,
                                               input bit late, output bit sw_dump);
    eng_state_t state;
    bit into_target;
    state = desc.st;
    state.car_cycles = state.car_cycles + 1;
    state.code_frac = state.code_frac + 32'h1234_5679;
    into_target = desc.sw.valid && (desc.st.code.period + 1 == desc.sw.period);
    sw_dump = 1'b0;
    if (desc.st.acc[1][0]) begin
      state.code.period = state.code.period + 1;
      state.acc[1][0]   = 1'b0;
    end else if (dumped) begin
      sw_dump = into_target;
      if (into_target && late) begin
        state.acc[1][0] = 1'b1;
      end else begin
        state.code.period = state.code.period + 1;
      end
    end
    state.acc[0] = desc.block[AccW-1:0];
    state.next_epoch = state.next_epoch + EpochW'(desc.latch);
    state.partial = 1'b0;
    return state;
  endfunction

  assign burst.desc_ready = !pend_valid && !stall && rst_n;
  assign burst.busy = run_active;

  always_ff @(posedge clk) begin
    evt_valid <= 1'b0;
    evt_dump <= 1'b0;
    burst.wb_valid <= 1'b0;
    if (!rst_n) begin
      pend_valid <= 1'b0;
      run_active <= 1'b0;
      gap_left   <= 0;
      wb_armed   <= 1'b0;
      burst.wb   <= '0;
      latch_late <= 1'b0;
    end else begin
      if (burst.desc_valid && burst.desc_ready) begin
        pend <= burst.desc;
        pend_valid <= 1'b1;
      end

      if (run_active) begin
        if (run_cycle == dump_at) begin
          evt_valid  <= 1'b1;
          evt_dump   <= 1'b1;
          evt_chan   <= run.chan;
          latch_late <= (run_cycle == latch_at);
        end else if ((run_cycle == latch_at) || latch_late) begin
          evt_valid  <= 1'b1;
          evt_chan   <= run.chan;
          latch_late <= 1'b0;
        end
        if (run_cycle == GroupsPerBurst - 1) begin
          run_active <= 1'b0;
          gap_left   <= $urandom_range(max_gap);
          wb_armed   <= 1'b1;
          wb_timer   <= WbDelay;
          begin
            bit sw_dump;
            wb_next.chan <= run.chan;
            wb_next.st <= advance_state(
                run, dump_at >= 0, $urandom_range(99) < late_base_pct, sw_dump
            );
            wb_next.sw_dump <= sw_dump;
          end
          wb_next.events <= 2'((dump_at >= 0) + run.latch);
        end
        run_cycle <= run_cycle + 1;
      end else begin
        if (latch_late) begin
          evt_valid  <= 1'b1;
          evt_chan   <= run.chan;
          latch_late <= 1'b0;
        end
        if (gap_left > 0) begin
          gap_left <= gap_left - 1;
        end else if (pend_valid && !(burst.desc_valid && burst.desc_ready)) begin
          run <= pend;
          pend_valid <= 1'b0;
          run_active <= 1'b1;
          run_cycle <= 0;
          dump_at <= ($urandom_range(
              99
          ) < dump_pct) ? int'($urandom_range(
              GroupsPerBurst - 1
          )) : -1;
          latch_at <= pend.latch ? int'(pend.latch_off / SamplesPerCycle) : -1;
        end
      end

      if (wb_armed) begin
        if (wb_timer == 0) begin
          burst.wb_valid <= 1'b1;
          burst.wb <= wb_next;
          wb_armed <= 1'b0;
        end else begin
          wb_timer <= wb_timer - 1;
        end
      end
    end
  end

endmodule
