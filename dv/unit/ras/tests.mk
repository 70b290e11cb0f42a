# Return stack unit testbench

RAS_TB_SEEDS := 1 2 3 4
RAS_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/core/sbp_ras.sv dv/unit/ras/tb_sbp_ras.sv

TESTS += unit_ras

.PHONY: test-unit_ras
test-unit_ras:
	$(call unit_tb,unit_ras,tb_sbp_ras,$(RAS_TB_SRCS),$(RAS_TB_SEEDS),--timescale 1ns/1ps,+verilator+seed+$$seed +seed=$$seed)
