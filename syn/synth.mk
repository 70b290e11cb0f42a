# Synthesis and timing on ASAP7

SYNTH_UNITS := pipe ubtb hist ras ftq btb tage ittage upd vp vpv pwr pwr_filter

.PHONY: synth $(addprefix synth-,$(SYNTH_UNITS))

# Synthesize the whole design and time it after floorplan
synth:
	syn/orfs/run.sh sbp_top

# Synthesize one unit as its own top from the same config and constraints
$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	syn/orfs/run.sh sbp_$*
