# Mutants and the tests added for them

MUTANT_TABLES      := dv/mutants/mutants.tsv dv/mutants/reported.tsv
MUTANT_BUILD        = $(BUILD_DIR)/mutants
MUTANT_TEST_LIMIT  := 600
MUTANT_PROOF_LIMIT := 1200
MUTANT_RUN_LIMIT   := 1300

MUTANT_IDS := $(shell awk -F'\t' '/^[0-9]/ {print $$1}' $(MUTANT_TABLES))

ifeq ($(strip $(MUTANT_IDS)),)
$(error no mutants read from $(MUTANT_TABLES))
endif

# Start the mutants of the longest tests first, in the order of MUTANT_SLOW_TESTS,
# so that none of them is left running alone at the end. A top-level mutant
# builds the whole harness in its copy, which takes the longest, and the pipeline
# testbench is the slowest unit build. The proofs and the other mutants follow
# in table order.
MUTANT_SLOW_TESTS := top_random_1 top_reset top_value_idle_resweep unit_pipe unit_vp unit_upd
MUTANT_PROOFS := $(filter $(MUTANT_IDS),$(shell awk -F'\t' '/^[0-9]/ {print $$1}' dv/mutants/equivalent.tsv))
MUTANT_SLOW   := $(filter-out $(MUTANT_PROOFS),$(foreach test,$(MUTANT_SLOW_TESTS),\
                   $(shell awk -F'\t' '/^[0-9]/ && $$9 == "$(test)" {print $$1}' $(MUTANT_TABLES))))
MUTANT_ORDER  := $(MUTANT_SLOW) $(MUTANT_PROOFS) $(filter-out $(MUTANT_PROOFS) $(MUTANT_SLOW),$(MUTANT_IDS))

# Pass only when the mutant is killed or proved equivalent
MUTANTS += $(addprefix mutant_,$(MUTANT_ORDER))

.PHONY: $(addprefix test-mutant_,$(MUTANT_IDS))
$(addprefix test-mutant_,$(MUTANT_IDS)): test-mutant_%:
	$(PYTHON) dv/mutants/run.py --work $(MUTANT_BUILD) --test-limit $(MUTANT_TEST_LIMIT) \
	  --proof-limit $(MUTANT_PROOF_LIMIT) $*

# ITTAGE testbench with the idle answer checks bound in
ITT_PORTS_DIR  := $(call unit_tb_dir,unit_ittage_ports)
ITT_PORTS_SRCS := rtl/pkg/sbp_pkg.sv rtl/pkg/sbp_hash_pkg.sv rtl/prim/sbp_sram_sp.sv \
                  rtl/core/sbp_bank_port.sv rtl/core/sbp_ittage.sv dv/mutants/sbp_ittage_ports.sv dv/unit/ittage/tb_sbp_ittage.sv

TESTS += unit_ittage_ports

.PHONY: test-unit_ittage_ports
test-unit_ittage_ports:
	@echo "unit_ittage_ports: building in $(ITT_PORTS_DIR)"
	@mkdir -p $(ITT_PORTS_DIR)
	$(call unit_tb_build,$(ITT_PORTS_DIR),tb_sbp_ittage,$(ITT_PORTS_SRCS),$(COV_FLAGS) -Wno-fatal)
	@for seed in 1 2 3; do \
	  echo "unit_ittage_ports: seed $$seed"; \
	  $(ITT_PORTS_DIR)/Vtb_sbp_ittage +verilator+rand+reset+2 $(call cov_file,unit_ittage_ports.seed$${seed}) +verilator+seed+$$seed +seed=$$seed \
	    > $(ITT_PORTS_DIR)/seed$$seed.log 2>&1; status=$$?; cat $(ITT_PORTS_DIR)/seed$$seed.log; \
	  [ $$status -eq 0 ] || exit 1; \
	  grep -Eq "sbp_ittage_ports: [1-9][0-9]* cycles without a provider checked" $(ITT_PORTS_DIR)/seed$$seed.log \
	    || { echo "unit_ittage_ports: FAIL, the idle answer checks saw no cycle"; exit 1; }; \
	  ! grep -q "%Error" $(ITT_PORTS_DIR)/seed$$seed.log \
	    || { echo "unit_ittage_ports: FAIL, an idle answer check fired"; exit 1; }; \
	done

# TAGE lookups over buffered rows
TAGE_FWD_SRCS := rtl/pkg/sbp_pkg.sv rtl/pkg/sbp_hash_pkg.sv rtl/prim/sbp_sram_sp.sv \
                 rtl/core/sbp_bank_port.sv rtl/core/sbp_tage.sv dv/mutants/tb_sbp_tage_fwd.sv

TESTS += unit_tage_fwd

.PHONY: test-unit_tage_fwd
test-unit_tage_fwd:
	$(call unit_tb,unit_tage_fwd,tb_sbp_tage_fwd,$(TAGE_FWD_SRCS),1 2,--timescale 1ns/1ps,+verilator+seed+$$seed +seed=$$seed)

# Value in-flight record against a model of its update rules
VP_RECORD_SRCS := rtl/pkg/sbp_pkg.sv rtl/pkg/sbp_vp_pkg.sv rtl/core/sbp_vp_record.sv dv/mutants/tb_sbp_vp_record.sv

TESTS += unit_vp_record

.PHONY: test-unit_vp_record
test-unit_vp_record:
	$(call unit_tb,unit_vp_record,tb_sbp_vp_record,$(VP_RECORD_SRCS),1 2,--timescale 1ns/1ps,+verilator+seed+$$seed +seed=$$seed)
