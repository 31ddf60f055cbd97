# ============================================================================
# M18.eqy : loop bound of the metric accumulator reset
# ============================================================================
# @GOLD@ and @GATE@ stand for the design and the mutant copy. The mutant adds
# one pass to the reset loop of the hypothesis accumulators, and that pass
# writes an index past the end of the arrays. bol_gi_metric_corr has no
# submodule and is compared alone, port by port and register by register.

[gold]
read_slang -I @GOLD@/rtl/include --top bol_gi_metric_corr @GOLD@/rtl/gi/bol_gi_metric_corr.v
prep -top bol_gi_metric_corr
async2sync

[gate]
read_slang -I @GATE@/rtl/include --top bol_gi_metric_corr @GATE@/rtl/gi/bol_gi_metric_corr.v
prep -top bol_gi_metric_corr
async2sync

[strategy simple]
use sat
depth 3
