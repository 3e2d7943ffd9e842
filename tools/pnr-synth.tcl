# ============================================================================
# pnr-synth.tcl : gatesyn settings for the layout netlist
# ============================================================================

# Registers store the value of the RTL register, never its complement, so
# that eqcheck pairs them and follows the stages
set_design_rules -same_polarity
