# FORMAL PROOFS
# One SymbiYosys file a proof in dv/formal/, each run from that folder with its
# harness. The verdict is read from the solver's status file.

FORMAL_PROOFS  := stream_fifo stream_rx stream_rx_cover stream_tx seq seq_cover seq_cover_master seq_cover_slave seq_cover_missed seq_pair tloop tloop_cover regs_apb
FORMAL_DIR      = $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
# The slave's cover of data mode took 512 s on a loaded machine.
FORMAL_TIMEOUT_seq_cover_slave ?= 1800

# The two-end check is bounded and deep, so it gets more time than the inductive proofs.
FORMAL_TIMEOUT_seq_pair ?= 2400

.PHONY: formal

formal:
	@rm -rf $(FORMAL_DIR)/results
	@mkdir -p $(FORMAL_DIR)/results $(CHECKS)
	@$(MAKE) --no-print-directory -k $(addprefix formal-,$(FORMAL_PROOFS)) || true
	@sh dv/common/summary.sh $(FORMAL_DIR)/results $(FORMAL_PROOFS)

formal-%:
	@mkdir -p $(CHECKS)
	@sh dv/common/timed.sh $(CHECKS)/formal-$*.time sh dv/formal/run_proof.sh $* $(abspath $(FORMAL_DIR)) $(or $(FORMAL_TIMEOUT_$*),$(FORMAL_TIMEOUT)); \
	  code=$$?; cp $(FORMAL_DIR)/results/$* $(CHECKS)/formal-$*; exit $$code
