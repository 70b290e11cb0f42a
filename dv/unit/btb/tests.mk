# BTB unit testbench

BTB_TB_DIR   := build/tbl/unit_btb$(COV_SUFFIX)
BTB_TB_SEEDS := 1 2 3
BTB_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/pkg/sbp_hash_pkg.sv rtl/prim/sbp_sram_sp.sv \
                rtl/core/sbp_bank_port.sv rtl/core/sbp_btb.sv dv/unit/btb/tb_sbp_btb.sv

TESTS += unit_btb

.PHONY: test-unit_btb
test-unit_btb:
	@echo "unit_btb: building in $(BTB_TB_DIR)"
	@mkdir -p $(BTB_TB_DIR)
	$(VERILATOR) --binary --timing --assert +define+SBP_ASSERT_ON $(COV_FLAGS) \
	  --x-initial unique --x-assign unique $(TB_BUILD) -Wno-fatal \
	  -Irtl/include lint/sbp.vlt $(BTB_TB_SRCS) --top-module tb_sbp_btb \
	  --Mdir $(BTB_TB_DIR) -o Vtb_sbp_btb > $(BTB_TB_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(BTB_TB_DIR)/build.log; exit 1; }
	@for seed in $(BTB_TB_SEEDS); do \
	  echo "unit_btb: seed $$seed"; \
	  $(BTB_TB_DIR)/Vtb_sbp_btb +verilator+rand+reset+2 $(call cov_file,unit_btb.seed$${seed}) +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
