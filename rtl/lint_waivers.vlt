`verilator_config

// The macro table is read only where a wrapper is built from macros
lint_off -rule UNUSEDPARAM -file "*rtl/common/lfg_ram_pkg.sv"

// The flop form of the single-port wrapper has no state to reset, and its
// mask input is ignored unless WRITE_MASK is set
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lfg_ram_sp.sv" -match "*rst_n*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lfg_ram_sp.sv" -match "*wmask*"

// Tiles are padded to whole macro words, and the pad bits are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lfg_ram_sp.sv" -match "*macro_rdata*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lfg_ram_2p.sv" -match "*macro_rd_data*"

// The package holds the parameters of every unit, and a unit linted on its
// own, like some builds, uses only a part of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/lfg_pkg.sv"

// Interface records carry fields that only some consumers read (the block
// number and window state reach the engine's checker but not its datapath,
// and the snapshot read path is not used until snapshots are built)
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"

// The engine's setup constants are one struct whose later fields are derived
// from earlier ones; Verilator cannot order the fields separately, but there
// is no combinational loop (the synthesis elaboration finds none)
lint_off -rule UNOPTFLAT -file "*rtl/corr_engine/lfg_corr_engine.sv" -match "*setup_const*"

// The loop image functions take only their own fields from the image and the
// state records
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop_proc/lfg_loop_pkg.sv" -match "*function variable*"

// The measurement unit's loop image port has the name of the signal it
// carries, as the top level connects it by that name
lint_off -rule VARHIDDEN -file "*rtl/if/lfg_loop_image_if.sv" -match "*image*"
