# ============================================================================
# tools/flow.mk : tool commands behind the project's make targets
# ============================================================================
# The Makefile includes this file and names only the variables below, so the
# project can change a tool by editing this file alone.

SIM_SCRIPT   := tools/sim

# elaboration check: no latch, loop, undriven or multiply driven net, and no
# read past an array end (SV-276) that $(ELAB_READS) does not list
ELAB_CMD      = set -o pipefail; gatesyn lint --top bol_demod --rules chip --no-latches \
                $(foreach m,$(MACRO_MODELS),--ours $(m)) \
                $(foreach g,$(1),-G $(g)) -f rtl/bol_demod.f 2>&1 \
                | python3 tools/elab_reads.py $(ELAB_READS)

# lint on the simulation-independent open tools
LINT_VERILATOR = verilator --lint-only -Wall -Irtl/include --top-module bol_demod \
                 rtl/lint.vlt $(foreach g,$(1),-G$(g)) -f rtl/bol_demod.f $(MACRO_MODELS)
LINT_SLANG     = slang -q -Irtl/include --top bol_demod $(foreach g,$(1),-G $(g)) \
                 -f rtl/bol_demod.f $(MACRO_MODELS)

TOOLS_NEEDED := verilator slang gatesyn poppy yosys sby yices-smt2 bitwuzla

tool-check:
	@missing=0; for tool in $(TOOLS_NEEDED); do \
	  command -v $$tool >/dev/null || { echo "required tool $$tool is not installed"; missing=1; }; \
	done; exit $$missing

tool-versions:
	@gatesyn --version | head -1
	@poppy --version | head -1
	@laypnr -version 2>&1 | head -1
	@eqcheck --version | head -1
	@verilator --version
	@slang --version
