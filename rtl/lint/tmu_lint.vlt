// ============================================================================
// tmu_lint.vlt : Verilator lint waivers with their reasons
// ============================================================================

`verilator_config

// The package holds constants for every unit, and each unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*tmu_pkg.sv"

// Package helper functions take whole descriptor fields and read only some bits.
lint_off -rule UNUSEDSIGNAL -file "*tmu_pkg.sv"

// The last stage of the reset synchronizer is the domain's asynchronous reset,
// and the chain shifts it as data, so the linter sees one vector used both ways.
lint_off -rule SYNCASYNCNET -file "*tmu_rst_sync.sv" -match "*.stage_q'*"

// The timing generator package serves every unit of that block in the same way.
lint_off -rule UNUSEDPARAM -file "*tmu_tg_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*tmu_tg_pkg.sv"

// The timing generator's register file decodes a write enable for every
// target, and the read-only targets never use theirs.
lint_off -rule UNUSEDSIGNAL -file "*tmu_tg_regs.sv" -match "*'write_sel'*"

// The pattern sequencer package serves every unit of that block in the same way.
lint_off -rule UNUSEDPARAM -file "*tmu_ps_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*tmu_ps_pkg.sv"

// The sequencer ignores the compared mask of a result, and the tracker keeps
// the valid bit of each stored entry only because the entry type carries it.
lint_off -rule UNUSEDSIGNAL -file "*tmu_ps_track.sv" -match "*'res_data_i'*"
lint_off -rule UNUSEDSIGNAL -file "*tmu_ps_track.sv" -match "*'head'*"

// The capture unit clears on START only, a flush leaves its counts for software.
lint_off -rule UNUSEDSIGNAL -file "*tmu_ps_capture.sv" -match "*'ctrl_i'*"
