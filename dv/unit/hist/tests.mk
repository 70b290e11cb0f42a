# History unit testbench

HIST_TB_SEEDS := 1 2 3
HIST_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/core/sbp_hist.sv dv/unit/hist/tb_sbp_hist.sv

TESTS += unit_hist

.PHONY: test-unit_hist
test-unit_hist:
	$(call unit_tb,unit_hist,tb_sbp_hist,$(HIST_TB_SRCS),$(HIST_TB_SEEDS),--timescale 1ns/1ps,+seed=$$seed)
