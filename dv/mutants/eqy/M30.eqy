# ============================================================================
# M30.eqy : loop bound of the class accumulator clear
# ============================================================================
# @GOLD@ and @GATE@ stand for the design and the mutant copy. The mutant adds
# one pass to the loop that clears the second class accumulators, and that
# pass writes an index past the end of the array. bol_p1_pass has no
# submodule and is compared alone, port by port and register by register.

[gold]
read_slang -I @GOLD@/rtl/include --top bol_p1_pass @GOLD@/rtl/p1/bol_p1_pass.v
prep -top bol_p1_pass
async2sync

[gate]
read_slang -I @GATE@/rtl/include --top bol_p1_pass @GATE@/rtl/p1/bol_p1_pass.v
prep -top bol_p1_pass
async2sync

[strategy simple]
use sat
depth 3
