# Flop array extraction

# Read the elaborated design before technology mapping
yosys read_rtlil $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil
yosys hierarchy -top $::env(DESIGN_NAME)
yosys proc
yosys memory_collect

# Write registers and memories for the size check
yosys write_json $::env(OBJECTS_DIR)/sbp_registers.json
