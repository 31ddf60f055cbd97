# ============================================================================
# Makefile : lint, elaboration and tests
# ============================================================================
# Tool commands live in tools/flow.mk; see tools/README.rst.

SHELL        := /bin/bash
MACRO_MODELS := rtl/macros/fakeram7_2048x39.v rtl/macros/fakeram7_256x32.v

# shipped builds: default, one channel at 8K, four channels, ADC widths
BUILDS       := default \
                NCH=1,MAX_FFT_LOG2=13 \
                NCH=4,MAX_FFT_LOG2=15 \
                ADC_W=10 \
                ADC_W=14

# array reads that elaboration cannot bound, each with its reason
ELAB_READS   := rtl/elab_reads.txt

TEST  ?=
FFT   ?=
SEED  ?=
SUITE ?= ci

include tools/flow.mk
include tools/synth.mk

params = $(if $(filter default,$(1)),,$(subst $(comma), ,$(1)))
comma := ,

.PHONY: all lint elab test results tables formal coverage mutants mutants-draw clean

all: lint elab test

lint:
	@set -e; for build in $(BUILDS); do \
	  echo "lint: $$build"; \
	  $(MAKE) --no-print-directory lint-one BUILD=$$build; \
	done
	@echo "lint: every build clean"

lint-one:
	$(call LINT_VERILATOR,$(call params,$(BUILD)))
	$(call LINT_SLANG,$(call params,$(BUILD)))

elab:
	@set -e; for build in $(BUILDS); do \
	  echo "elab: $$build"; \
	  $(MAKE) --no-print-directory elab-one BUILD=$$build; \
	done
	@echo "elab: every build clean"

elab-one:
	$(call ELAB_CMD,$(call params,$(BUILD)))

tables:
	python3 dv/model/bol_tables.py --hex build/tables

test: tables
ifneq ($(FFT)$(SEED),)
	python3 dv/top/run_top.py --test $(or $(TEST),t2_awgn) --fft $(or $(FFT),1K) --seed $(or $(SEED),1) \
	  $(if $(BUILD),--build $(BUILD))
else
	python3 dv/run_tests.py --test '$(or $(TEST),*)' --suite $(SUITE)
endif

results:
	python3 dv/results.py

formal:
	python3 dv/formal/run.py

coverage: tables
	python3 dv/coverage.py $(if $(JOBS),--jobs $(JOBS))

mutants-draw:
	python3 dv/mutants/draw.py

mutants: tables
	python3 dv/mutants/run.py $(if $(UNITS),--units $(UNITS))

clean:
	rm -rf build
