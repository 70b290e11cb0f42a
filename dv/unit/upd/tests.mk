# Update engine unit testbench

UPD_TB_SEEDS ?= 1 2 3 4 5 6
UPD_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/pkg/sbp_hash_pkg.sv rtl/prim/sbp_clock_gate.sv rtl/core/sbp_upd_pkg.sv \
                rtl/core/sbp_upd_wbb.sv rtl/core/sbp_upd_decode.sv rtl/core/sbp_upd_queue.sv \
                rtl/core/sbp_upd.sv rtl/sva/sbp_upd_props.sv rtl/sva/sbp_upd_queue_props.sv \
                rtl/sva/sbp_upd_drain_props.sv dv/unit/upd/tb_sbp_upd.sv

# Small sizes on fewer seeds. A size is the queue depth, the buffer rows and
# the TAGE lanes, joined by x: queues of 4 and 2, the proofs' size and the
# layout size. Coverage counts the sizes with four rows and every lane alone,
# because the reduced engines build generate branches that the shipped design
# does not have.
UPD_TB_SMALL_SIZES ?= 4x4x8 2x4x8 2x2x8 4x2x4
UPD_TB_SMALL_SEEDS ?= 1 2
UPD_TB_SMALL_DIR   := $(call unit_tb_dir,unit_upd_depths)

TESTS += unit_upd unit_upd_depths

.PHONY: test-unit_upd test-unit_upd_depths
test-unit_upd:
	$(call unit_tb,unit_upd,tb_sbp_upd,$(UPD_TB_SRCS),$(UPD_TB_SEEDS),--timescale 1ns/1ps -Wno-fatal,+verilator+seed+$$seed +seed=$$seed)

test-unit_upd_depths:
	@for size in $(UPD_TB_SMALL_SIZES); do \
	  IFS=x read -r depth rows lanes <<< "$$size"; \
	  dir=$(UPD_TB_SMALL_DIR)/size$$size; \
	  params="-GQueueDepth=$$depth -GBufferRows=$$rows -GTageLanes=$$lanes"; \
	  counted=no; \
	  if [ $$rows -eq 4 ] && [ $$lanes -eq 8 ]; then params="$$params $(COV_FLAGS)"; counted=yes; fi; \
	  echo "unit_upd_depths: building with a queue of $$depth, $$rows buffer rows and $$lanes TAGE lanes in $$dir"; \
	  mkdir -p $$dir; \
	  $(call unit_tb_build,$$dir,tb_sbp_upd,$(UPD_TB_SRCS),--timescale 1ns/1ps -Wno-fatal $$params); \
	  for seed in $(UPD_TB_SMALL_SEEDS); do \
	    echo "unit_upd_depths: size $$size, seed $$seed"; \
	    coverage=; \
	    if [ $$counted = yes ]; then coverage="$(call cov_file,unit_upd_depths.size$${size}.seed$${seed})"; fi; \
	    $$dir/Vtb_sbp_upd +verilator+rand+reset+2 $$coverage +verilator+seed+$$seed +seed=$$seed || exit 1; \
	  done; \
	done
