// Gain loop fields and modes
package lfg_sample_gain_pkg;

  localparam int unsigned GainW = 8;
  localparam int unsigned IntegW = 16;
  localparam int unsigned TargetW = 16;
  localparam int unsigned WindowLogW = 4;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned WindowLogMax = 9;
  localparam int unsigned MagCountW = 8;
  localparam int unsigned WindowCountW = 17;
  localparam int unsigned WindowPosW = 9;
  localparam int unsigned ErrorW = 17;
  localparam int unsigned UpdateW = 18;
  localparam int unsigned WindowSeqW = 8;

  localparam logic [GainW-1:0] GainReset = 8'd128;

  typedef enum logic [1:0] {
    MODE_MANUAL = 2'd0,
    MODE_AUTO   = 2'd1,
    MODE_FROZEN = 2'd2,
    MODE_BAD    = 2'd3
  } gain_mode_e;

  typedef struct packed {
    gain_mode_e            mode;
    logic [WindowLogW-1:0] window;
    logic [ShiftW-1:0]     shift;
    logic [TargetW-1:0]    target;
    logic [GainW-1:0]      minimum;
    logic [GainW-1:0]      maximum;
    logic [GainW-1:0]      manual;
  } gain_cfg_t;

  localparam gain_cfg_t GainCfgReset = '{
      mode: MODE_MANUAL,
      window: 4'd6,
      shift: 4'd5,
      target: 16'h5555,
      minimum: 8'd0,
      maximum: 8'd255,
      manual: GainReset
  };

endpackage
