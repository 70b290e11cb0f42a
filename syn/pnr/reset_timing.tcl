# Time the reset tree from CTS onwards

# Remove the reset false path of the constraints
# Placement has buffered the reset nets by now, so CTS repairs recovery and
# removal through the real reset tree, and every later step reports them.
unset_path_exceptions -to [all_registers -async_pins]
