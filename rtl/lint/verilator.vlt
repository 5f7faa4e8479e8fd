`verilator_config

// The SRAM macro model is testbench code, read by lint only so that the macro instance resolves
lint_off -file "*dv/sram/*"

// Both ports of the macro model write its array from their own clocks, as the macro does
lint_off -rule MULTIDRIVEN -file "*dv/sram/*"

// Package constants also serve the testbenches and the register header, so not every one is read by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gdf_pkg.sv"

// Every unit takes the whole configuration and mode vector and reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/gdf_tx.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/gdf_tx.sv" -match "*'i_mode'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rxfe/gdf_rxfe.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rxfe/gdf_rxfe.sv" -match "*'i_mode'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/agc/gdf_agc.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/agc/gdf_agc.sv" -match "*'i_mode'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/agc/gdf_agc_level.sv" -match "*'i_cfg'*"

// The equalizer takes the whole configuration and mode vector and reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/dfe/gdf_dfe.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dfe/gdf_dfe.sv" -match "*'i_mode'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dfe/gdf_dfe_ctrl.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dfe/gdf_dfe_ctrl.sv" -match "*'i_mode'*"

// The echo canceller takes the whole configuration and mode vector and reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/ec/gdf_ec.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ec/gdf_ec.sv" -match "*'i_mode'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ec/gdf_ec_pass.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ec/gdf_ec_pass.sv" -match "*'i_mode'*"

// The AGC drops low bits on purpose: the residual power squares the residual over 16, and the attenuation and shift divide by powers of two
lint_off -rule UNUSEDSIGNAL -file "*rtl/agc/gdf_agc_norm.sv" -match "*'i_residual'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/agc/gdf_agc_norm.sv" -match "*'shift_diff'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/agc/gdf_agc.sv" -match "*'atten_sum'*"

// The timing units and the sequencer take the whole configuration and mode vector and read only their own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/ted/gdf_ted.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ted/gdf_ted.sv" -match "*'i_mode'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tloop/gdf_tloop.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tloop/gdf_tloop.sv" -match "*'i_mode'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/gdf_seq.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/gdf_seq_ready.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/gdf_seq_stages.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/gdf_seq_timers.sv" -match "*'i_cfg'*"

// The sequencer reads the in-band patterns from the 2-PAM bit only, bit 0 of each beat
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/gdf_seq.sv" -match "*'i_rx_bits'*"
