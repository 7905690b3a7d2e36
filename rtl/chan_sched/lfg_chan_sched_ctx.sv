// Channel context RAMs, split by writer
//
// The engine-owned state and the loop-owned words sit in two separate two-port
// RAMs, read together through one arbitrated read port with the data one cycle
// after the grant.
module lfg_chan_sched_ctx
  import lfg_pkg::*;
  import lfg_chan_sched_pkg::*;
#(
    parameter int unsigned Channels = NumChannels
) (
    input logic clk,
    input logic rst_n,

    // Engine write-backs
    input  logic      [NumEngines-1:0]            wb_valid,
    input  burst_wb_t [NumEngines-1:0]            wb,
    output logic      [NumEngines-1:0]            wb_land,
    output logic      [NumEngines-1:0][ChanW-1:0] wb_land_chan,

    // Loop updates
    input logic      upd_valid,
    input loop_upd_t upd,

    // Prefetch reads
    input  logic [NumEngines-1:0]            pf_req,
    input  logic [NumEngines-1:0][ChanW-1:0] pf_chan,
    output logic [NumEngines-1:0]            pf_gnt,
    output logic [NumEngines-1:0]            pf_valid,

    // Register reads
    input  logic             reg_req,
    input  logic [ChanW-1:0] reg_chan,
    output logic             reg_gnt,
    output logic             reg_valid,

    // Arming read of a commit, a request pulse
    input  logic             rcfg_req,
    input  logic [ChanW-1:0] rcfg_chan,
    output logic             rcfg_valid,

    // Read data, shared by every reader
    output eng_state_t  rd_state,
    output loop_words_t rd_words,

    // Sequencer
    input  logic                    seq_rd_req,
    input  logic        [ChanW-1:0] seq_rd_chan,
    output logic                    seq_rd_valid,
    output eng_state_t              seq_rd_state,
    output loop_words_t             seq_rd_words,
    input  logic                    seq_wr_req,
    input  logic        [ChanW-1:0] seq_wr_chan,
    input  logic                    seq_wr_start,
    input  eng_state_t              seq_wr_state,
    input  loop_words_t             seq_wr_words,
    output logic                    seq_wr_ack,

    // Channel control
    input  logic [Channels-1:0] parked,
    output logic [Channels-1:0] lock,
    output logic                start_valid,
    output logic [   ChanW-1:0] start_chan,

    // Write sources, for the one-writer check
    output logic [NumEngines-1:0] eng_wr_wb,
    output logic                  eng_wr_seq,
    output logic                  loop_wr_upd,
    output logic                  loop_wr_seq
);

  localparam int unsigned AddrW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned StateW = $bits(eng_state_t);
  localparam int unsigned WordsW = $bits(loop_words_t);

  typedef enum logic [2:0] {
    READ_PF0  = 3'd0,
    READ_PF1  = 3'd1,
    READ_SEQ  = 3'd2,
    READ_RCFG = 3'd3,
    READ_REG  = 3'd4
  } reader_e;

  // Arming read
  logic                         rcfg_pend_q;
  logic        [     ChanW-1:0] rcfg_chan_q;

  // Write-back holding
  logic        [NumEngines-1:0] wb_pend_q;
  burst_wb_t   [NumEngines-1:0] wb_q;

  // Sequencer read
  logic                         rd_active_q;
  logic                         rd_issued_q;
  logic        [     ChanW-1:0] rd_chan_q;
  logic                         rd_valid_q;
  logic                         rd_take;

  // Sequencer write
  logic                         wr_active_q;
  logic        [     ChanW-1:0] wr_chan_q;
  logic                         wr_eng_done_q;
  logic                         wr_loop_done_q;
  logic                         wr_ack_q;
  logic                         wr_take;
  logic                         wr_finish;
  logic                         start_valid_q;
  logic        [     ChanW-1:0] start_chan_q;

  // Read port
  logic                         rd_en;
  logic        [     AddrW-1:0] rd_chan;
  reader_e                      reader;
  logic                         read_valid_q;
  reader_e                      reader_q;
  logic        [    StateW-1:0] state_rd_data;
  logic        [    WordsW-1:0] words_rd_data;
  eng_state_t                   seq_state_q;
  loop_words_t                  seq_words_q;

  // Write ports
  logic                         eng_wr_en;
  logic        [     ChanW-1:0] eng_wr_chan;
  eng_state_t                   eng_wr_data;
  logic                         loop_wr_en;
  logic        [     ChanW-1:0] loop_wr_chan;
  loop_words_t                  loop_wr_data;

  function automatic logic in_range(input logic [ChanW-1:0] chan);
    return chan < ChanW'(Channels);
  endfunction

  function automatic logic parked_at(input logic [Channels-1:0] vector,
                                     input logic [ChanW-1:0] chan);
    return in_range(chan) ? vector[chan[AddrW-1:0]] : 1'b1;
  endfunction

  // Write-back holding
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_pend_q <= '0;
    end else begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (wb_valid[engine]) begin
          wb_pend_q[engine] <= 1'b1;
        end else if (eng_wr_wb[engine]) begin
          wb_pend_q[engine] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (wb_valid[engine]) begin
        wb_q[engine] <= wb[engine];
      end
    end
  end

  // Engine-state write: write-backs first, then the sequencer
  always_comb begin
    eng_wr_wb  = '0;
    eng_wr_seq = 1'b0;
    if (wb_pend_q[0]) begin
      eng_wr_wb[0] = 1'b1;
    end else if (wb_pend_q[1]) begin
      eng_wr_wb[1] = 1'b1;
    end else if (wr_active_q && !wr_eng_done_q) begin
      eng_wr_seq = 1'b1;
    end
    eng_wr_en   = (|eng_wr_wb) || eng_wr_seq;
    eng_wr_chan = eng_wr_wb[1] ? wb_q[1].chan : (eng_wr_wb[0] ? wb_q[0].chan : wr_chan_q);
    eng_wr_data = eng_wr_wb[1] ? wb_q[1].st : (eng_wr_wb[0] ? wb_q[0].st : seq_wr_state);
  end

  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      wb_land[engine]      = eng_wr_wb[engine];
      wb_land_chan[engine] = wb_q[engine].chan;
    end
  end

  // Loop-word write: updates have no backpressure, so they always go first
  always_comb begin
    loop_wr_upd  = upd_valid;
    loop_wr_seq  = !upd_valid && wr_active_q && !wr_loop_done_q;
    loop_wr_en   = loop_wr_upd || loop_wr_seq;
    loop_wr_chan = upd_valid ? upd.chan : wr_chan_q;
    loop_wr_data = upd_valid ? upd.words : seq_wr_words;
  end

  // Sequencer write, once the channel is parked
  assign wr_take = seq_wr_req && !wr_active_q && !wr_ack_q && parked_at(parked, seq_wr_chan);
  assign wr_finish = wr_active_q && (wr_eng_done_q || eng_wr_seq) &&
      (wr_loop_done_q || loop_wr_seq);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_active_q    <= 1'b0;
      wr_chan_q      <= '0;
      wr_eng_done_q  <= 1'b0;
      wr_loop_done_q <= 1'b0;
      wr_ack_q       <= 1'b0;
      start_valid_q  <= 1'b0;
      start_chan_q   <= '0;
    end else begin
      wr_ack_q      <= wr_finish;
      start_valid_q <= wr_finish && seq_wr_start;
      if (wr_finish) begin
        start_chan_q <= wr_chan_q;
      end
      if (wr_take) begin
        wr_active_q    <= 1'b1;
        wr_chan_q      <= seq_wr_chan;
        wr_eng_done_q  <= !in_range(seq_wr_chan);
        wr_loop_done_q <= !in_range(seq_wr_chan);
      end else if (wr_finish) begin
        wr_active_q <= 1'b0;
      end else begin
        if (eng_wr_seq) begin
          wr_eng_done_q <= 1'b1;
        end
        if (loop_wr_seq) begin
          wr_loop_done_q <= 1'b1;
        end
      end
    end
  end

  // Sequencer read, once the channel is parked
  assign rd_take = seq_rd_req && !rd_active_q && !rd_valid_q && parked_at(parked, seq_rd_chan);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_active_q <= 1'b0;
      rd_issued_q <= 1'b0;
      rd_chan_q   <= '0;
      rd_valid_q  <= 1'b0;
    end else begin
      rd_valid_q <= read_valid_q && (reader_q == READ_SEQ);
      if (rd_take) begin
        rd_active_q <= 1'b1;
        rd_issued_q <= 1'b0;
        rd_chan_q   <= seq_rd_chan;
      end else if (rd_en && (reader == READ_SEQ)) begin
        rd_issued_q <= 1'b1;
      end else if (read_valid_q && (reader_q == READ_SEQ)) begin
        rd_active_q <= 1'b0;
      end
    end
  end

  // Locks keep a channel from issuing while the sequencer works on it
  always_comb begin
    lock = '0;
    if (rd_active_q && in_range(rd_chan_q)) begin
      lock[rd_chan_q[AddrW-1:0]] = 1'b1;
    end
    if (wr_active_q && in_range(wr_chan_q)) begin
      lock[wr_chan_q[AddrW-1:0]] = 1'b1;
    end
  end

  // Read arbitration among the two prefetches, the sequencer's read, the
  // arming read of a commit and register reads
  always_comb begin
    rd_en   = 1'b1;
    reader  = READ_PF0;
    rd_chan = pf_chan[0][AddrW-1:0];
    pf_gnt  = '0;
    reg_gnt = 1'b0;
    if (pf_req[0]) begin
      pf_gnt[0] = 1'b1;
    end else if (pf_req[1]) begin
      pf_gnt[1] = 1'b1;
      reader    = READ_PF1;
      rd_chan   = pf_chan[1][AddrW-1:0];
    end else if (rd_active_q && !rd_issued_q) begin
      reader  = READ_SEQ;
      rd_chan = rd_chan_q[AddrW-1:0];
    end else if (rcfg_pend_q) begin
      reader  = READ_RCFG;
      rd_chan = rcfg_chan_q[AddrW-1:0];
    end else if (reg_req) begin
      reg_gnt = 1'b1;
      reader  = READ_REG;
      rd_chan = reg_chan[AddrW-1:0];
    end else begin
      rd_en = 1'b0;
    end
  end

  // Register reads are range-checked before they get here, so the channel
  // number's upper bits go unused in the reduced build
  logic unused_reg_chan;
  assign unused_reg_chan = ^{reg_chan, rcfg_chan_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      reader_q     <= READ_PF0;
    end else begin
      read_valid_q <= rd_en;
      reader_q     <= reader;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rcfg_pend_q <= 1'b0;
      rcfg_chan_q <= '0;
    end else if (rcfg_req) begin
      rcfg_pend_q <= 1'b1;
      rcfg_chan_q <= rcfg_chan;
    end else if (rd_en && (reader == READ_RCFG)) begin
      rcfg_pend_q <= 1'b0;
    end
  end

  assign rcfg_valid = read_valid_q && (reader_q == READ_RCFG);

  always_comb begin
    pf_valid[0] = read_valid_q && (reader_q == READ_PF0);
    pf_valid[1] = read_valid_q && (reader_q == READ_PF1);
    reg_valid   = read_valid_q && (reader_q == READ_REG);
  end

  // Engine-owned state
  lfg_ram_2p #(
      .DEPTH(Channels),
      .WIDTH(StateW)
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_chan),
      .rd_data(state_rd_data),
      .wr_en  (eng_wr_en && in_range(eng_wr_chan)),
      .wr_addr(eng_wr_chan[AddrW-1:0]),
      .wr_data(eng_wr_data)
  );

  // Loop-owned words
  lfg_ram_2p #(
      .DEPTH(Channels),
      .WIDTH(WordsW)
  ) u_words_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_chan),
      .rd_data(words_rd_data),
      .wr_en  (loop_wr_en && in_range(loop_wr_chan)),
      .wr_addr(loop_wr_chan[AddrW-1:0]),
      .wr_data(loop_wr_data)
  );

  // The sequencer sees the read data one cycle after the RAM output, so hold it
  always_ff @(posedge clk) begin
    if (read_valid_q && (reader_q == READ_SEQ)) begin
      seq_state_q <= state_rd_data;
      seq_words_q <= words_rd_data;
    end
  end

  assign rd_state     = state_rd_data;
  assign rd_words     = words_rd_data;
  assign seq_rd_valid = rd_valid_q;
  assign seq_rd_state = seq_state_q;
  assign seq_rd_words = seq_words_q;
  assign seq_wr_ack   = wr_ack_q;
  assign start_valid  = start_valid_q;
  assign start_chan   = start_chan_q;

endmodule
