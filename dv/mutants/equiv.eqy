# ============================================================================
# equiv.eqy : unmutated unit against its mutated copy
# ============================================================================
# mutants.mk fills in the unit, its lane count and both source folders.

[gold]
read_slang -I@GOLD@/include -G LANES=@LANES@ --top @TOP@ @GOLD_FILES@
prep -top @TOP@

[gate]
read_slang -I@GATE@/include -G LANES=@LANES@ --top @TOP@ @GATE_FILES@
prep -top @TOP@

# Partitions are cut at the matched registers, so each proof holds for every
# register state
[strategy sat]
use sat
depth 1
