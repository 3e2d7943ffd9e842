# ============================================================================
# miter.sby : unmutated unit against its mutated copy from reset
# ============================================================================
# mutants.mk fills in the unit, its files, parameters and the wrapper.

[options]
mode prove

[engines]
abc pdr

# Both copies leave reset together and then see the same inputs, so the
# proof covers every reachable state, not every register state
[script]
read_verilog -I@GOLD@/include @GOLD_FILES@
chparam @PARAMS@ @TOP@
hierarchy -top @TOP@
proc
flatten
rename @TOP@ gold
design -stash gold
read_verilog -I@GATE@/include @GATE_FILES@
chparam @PARAMS@ @TOP@
hierarchy -top @TOP@
proc
flatten
rename @TOP@ gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
miter -equiv -flatten -ignore_gold_x gold gate miter
read_verilog -sv -formal @WRAPPER@
prep -top @TOP@_miter

[files]
@WRAPPER_PATH@
