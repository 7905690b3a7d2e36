// Record stream from one producer into one DMA ring
interface lfg_rec_if;
  import lfg_pkg::*;

  logic                  unit_valid;
  logic [UnitBeatsW-1:0] unit_beats;
  logic                  unit_ready;
  logic                  unit_accept;
  logic                  beat_valid;
  logic                  beat_ready;
  logic [  AxiDataW-1:0] beat_data;
  logic                  beat_last;

  modport producer(
      output unit_valid,
      output unit_beats,
      input unit_ready,
      input unit_accept,
      output beat_valid,
      input beat_ready,
      output beat_data,
      output beat_last
  );
  modport dma(
      input unit_valid,
      input unit_beats,
      output unit_ready,
      output unit_accept,
      input beat_valid,
      output beat_ready,
      input beat_data,
      input beat_last
  );
endinterface
