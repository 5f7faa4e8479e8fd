# TEST REGISTRY
# Each test is one line here, TESTS += NAME, and a target test-NAME in its
# owner's dv/<area>/<area>.mk, included below. A test exits nonzero on any
# failure, prints "PASS: N checks" (N above zero) when it succeeds,
# runs with assertions on, and is ended by its cycle watchdog
# (dv/common/gdf_tb_watchdog.sv, budget +max_cycles=N). Design files are read
# from $(RTL_DIR) so that mutants can point a test at a changed copy.
#
# A SystemVerilog testbench needs only its variables and the template:
#   NAME_TOP   := gdf_xxx_tb
#   NAME_FILES := dv/xxx/gdf_xxx_tb.sv
#   $(eval $(call sv_test,NAME))
# A C++ harness is the same with NAME_TOP the design top, NAME_FILES its
# .cpp files and $(eval $(call cpp_test,NAME)). Its binary reads
# +max_cycles=N for its watchdog and prints the same PASS line.
# Optional: NAME_RTL (default the whole shipped list), NAME_FLAGS (simulator
# options such as -GDEPTH=16 or -CFLAGS), NAME_CYCLES, NAME_SEED,
# NAME_TIMEOUT (wall-clock seconds) and NAME_ARGS (plusargs).

TESTS += ram_2p
include dv/ram/ram.mk

TESTS += link_cold_start
TESTS += link_reset_hard_master
TESTS += link_reset_hard_slave
TESTS += link_reset_soft_master
TESTS += link_reset_soft_slave
TESTS += link_rx_backpressure
TESTS += link_rate_change
TESTS += link_crossed_pair
TESTS += link_impulse_burst
TESTS += link_ppm_plus
TESTS += link_ppm_minus
TESTS += link_pam4
TESTS += link_agc_step_master
TESTS += link_agc_step_slave
TESTS += link_margin
TESTS += link_silent_reset_hard_master
TESTS += link_silent_reset_hard_slave
TESTS += link_silent_reset_soft_master
TESTS += link_silent_reset_soft_slave
TESTS += link_silent_cut_master
TESTS += link_silent_cut_slave
TESTS += link_silent_marker_burst
TESTS += link_agc_step_small
TESTS += link_impulse_long
TESTS += link_beta_ramp
TESTS += link_beta_ramp_burst
TESTS += link_rate2_pam8
TESTS += link_rate3_pam16
TESTS += link_rate4_pam4
TESTS += link_rate5_pam4
include dv/link/link.mk

TESTS += ec_rates
TESTS += ec_spacing
TESTS += ec_converge
TESTS += ec_realign
TESTS += ec_error_source
TESTS += ec_impulse
TESTS += ec_controls
TESTS += ec_reset
TESTS += ec_random
TESTS += ec_bounds
TESTS += ec_step_taps
TESTS += ec_data_mode
TESTS += ec_step_truth
TESTS += ec_step_burst
TESTS += ec_step_learn_burst
include dv/ec/ec.mk

TESTS += dfe_converge
TESTS += dfe_channels
TESTS += dfe_controls
TESTS += dfe_norm
TESTS += dfe_spacing
TESTS += dfe_spacing_unit
TESTS += dfe_reset
TESTS += dfe_random
TESTS += dfe_gain_release
TESTS += dfe_gear2_outside
include dv/dfe/dfe.mk

TESTS += dfe_parts_reset
include dv/dfe/dfe_parts.mk

TESTS += tlm_ted
TESTS += tlm_ted_bounds
TESTS += tlm_tloop
TESTS += tlm_rxfe
TESTS += tlm_rxfe_bounds
TESTS += tlm_tx
TESTS += tlm_tx_guard
TESTS += tlm_tx_known
TESTS += tlm_agc
TESTS += tlm_mon
TESTS += tlm_stream
TESTS += tlm_stream_session
TESTS += tlm_seq
TESTS += tlm_seq_ready
TESTS += tlm_seq_apply
TESTS += tlm_seq_missed
TESTS += seq_pair
include dv/tlm/tlm.mk

TESTS += replay_master
TESTS += replay_slave
TESTS += replay_retrain
TESTS += replay_reset
TESTS += replay_master_loop5
TESTS += replay_impulse_long
TESTS += replay_agc_step_slave
TESTS += replay_slave_loop5
TESTS += replay_master_crossed_pam8
TESTS += replay_slave_crossed_pam8
TESTS += replay_slave_rate2_third
TESTS += replay_master_rate2_third
include dv/replay/replay.mk

TESTS += regs_reset
TESTS += regs_access
TESTS += regs_irq
TESTS += regs_apply
TESTS += regs_sat
TESTS += regs_soft_reset
include dv/regs/regs.mk

# SCHEDULING
# A shared harness is built once by the make that runs the tests, before any of its tests takes a job slot, so
# that no slot waits on another test's build lock. The test's own build step then finds it up to date. Make
# starts a goal that waited on a prerequisite only after it has started every goal that did not wait, so the
# link tests, which are the longest chain, have no such prerequisite and wait on the build lock instead.
$(addprefix result-,$(filter $(EC_TESTS),$(TESTS))): ec-build
$(addprefix result-,$(filter $(DFE_TESTS),$(TESTS))): dfe-build
$(addprefix result-,$(filter $(REGS_TESTS),$(TESTS))): regs-build
$(addprefix result-,$(filter $(REPLAY_TESTS),$(TESTS))): replay-build replay-model
