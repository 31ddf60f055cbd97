# ============================================================================
# tools/synth.mk : synthesis, timing and layout targets
# ============================================================================
# The Makefile includes this file. Targets:
#   synth-unit UNIT=adc   one unit at full size, slow corner
#   synth-units           every unit whose file list exists
#   synth                 the full-size top level
#   pnr                   synthesis and layout of the release build
#   pnr-unit UNIT=adc     the same for one unit

SYN_DIR        := build/syn
SYN_SDC        := syn/bol_demod.sdc
SYN_THREADS    ?= 3
SYN_UNITS      := adc rsmp p1 gi fft trk chest eq cell ctl csr
ASAP7_LIB      := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# slow corner, regular threshold cells, and the two RAM macros
SYN_LIBS       := $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACRO_LIBS := $(ASAP7_LIB)/fakeram7_2048x39.lib \
                  $(ASAP7_LIB)/fakeram7_256x32.lib
SYN_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# build parameters, passed to a unit only where its top module declares them
SYN_PARAMS     := NCH=2 MAX_FFT_LOG2=15 ADC_W=12
PNR_PARAMS     := NCH=1 MAX_FFT_LOG2=13 ADC_W=12
unit_params     = $(foreach p,$(2),$(if $(shell grep -qE '^\s*parameter\s+$(firstword $(subst =, ,$(p)))\b' \
                    rtl/$(1)/bol_$(1).v && echo y),$(p)))

# A unit's file list, with the other units' folders for modules they share
unit_files      = printf -- '%s\n' '+incdir+rtl/include' '-f rtl/common/common.f' '-f rtl/$(1)/$(1).f' \
                  $(foreach u,$(filter-out $(1),$(SYN_UNITS)),'-y rtl/$(u)')

# Options of synthesize for one unit, used by both unit targets. The
# equivalence check of bol_eq ran out of time on the squarer of the noise
# factor (base_q * base_q) until synthesis left out the rewrites that are
# hardest to prove. tools/README.rst gives the runs.
SYN_OPTIONS_eq := -provable

SYN_ENV         = TMPDIR=/tmp LIB_FILES="$(SYN_LIBS)" MACRO_LIB_FILES="$(SYN_MACRO_LIBS)" \
                  DONT_USE_CELLS="$(SYN_DONT_USE)" SYNTH_THREADS=$(SYN_THREADS) \
                  SYNTH_OPTIONS="$(SYN_OPTIONS_$(UNIT))"

# one synthesis: $(1) top, $(2) folder, $(3) file list, $(4) parameters
SYN_RUN         = mkdir -p $(2) && \
                  $(SYN_ENV) gatesyn tools/synth.tcl $(1) $(2) $(3) $(SYN_SDC) $(4) \
                    > $(2)/synth.log 2>&1 || { tail -30 $(2)/synth.log; exit 1; }; \
                  python3 tools/synth_report.py $(2) | tee $(2)/summary.txt; \
                  exit $${PIPESTATUS[0]}

.PHONY: synth synth-unit synth-units pnr pnr-unit

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT, one of $(SYN_UNITS)"; exit 2; }
	@test -f rtl/$(UNIT)/$(UNIT).f || { echo "synth-unit: rtl/$(UNIT)/$(UNIT).f is missing"; exit 2; }
	@mkdir -p $(SYN_DIR)/$(UNIT)
	@$(call unit_files,$(UNIT)) > $(SYN_DIR)/$(UNIT)/files.f
	@$(call SYN_RUN,bol_$(UNIT),$(SYN_DIR)/$(UNIT),$(SYN_DIR)/$(UNIT)/files.f,$(call unit_params,$(UNIT),$(SYN_PARAMS)))

# Every unit runs, and the target fails if any unit misses timing or is absent.
synth-units:
	@status=0; for unit in $(SYN_UNITS); do \
	  echo "synth-units: $$unit"; \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-unit UNIT=$$unit || status=1; \
	done; exit $$status

synth:
	@for list in $$(sed -n 's/^-f //p' rtl/bol_demod.f); do \
	  test -f $$list || { echo "synth: $$list is missing, so the top level cannot be read"; exit 2; }; \
	done
	@$(call SYN_RUN,bol_demod,$(SYN_DIR)/bol_demod,rtl/bol_demod.f,$(SYN_PARAMS))

# ============================================================================
# Layout
# ============================================================================
PNR_DIR        := build/pnr
PNR_UNITS      ?= ctl cell adc csr rsmp gi eq fft p1 trk chest
PNR_THREADS    ?= 3
PNR_CORNER_LIBS = $(subst _SS_,_$(1)_,$(SYN_LIBS)) $(SYN_MACRO_LIBS)
PNR_WORK        = $(CURDIR)/$(PNR_DIR)/$(UNIT)
PNR_RESULTS     = $(PNR_WORK)/results/asap7/bol_$(UNIT)/base
PNR_FLOW        = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                  DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT) WORK_HOME=$(PNR_WORK) \
                  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_THREADS) \
                  SYNTH_NETLIST_FILES=$(PNR_WORK)/syn/bol_$(UNIT).v

# The RTL is copied first, so that synthesis and the equivalence reference
# read the same text while the sources change.
# Synthesis slack is reported but does not stop the layout, which is judged
# by its own checks at both corners. The equivalence check runs whatever the
# timing, and the target fails if either fails.
pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: set UNIT, one of $(SYN_UNITS)"; exit 2; }
	@test -f rtl/$(UNIT)/$(UNIT).f || { echo "pnr-unit: rtl/$(UNIT)/$(UNIT).f is missing"; exit 2; }
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)/syn $(PNR_WORK)/eq
	@cp -r rtl $(PNR_WORK)/rtl
	@$(call unit_files,$(UNIT)) > $(PNR_WORK)/files.f
	@cd $(PNR_WORK) && $(SYN_ENV) SYNTH_THREADS=$(PNR_THREADS) gatesyn $(CURDIR)/tools/synth.tcl bol_$(UNIT) \
	  syn files.f $(CURDIR)/$(SYN_SDC) $(call unit_params,$(UNIT),$(PNR_PARAMS)) \
	  > syn/synth.log 2>&1 || { tail -30 syn/synth.log; exit 1; }
	@python3 tools/synth_report.py $(PNR_WORK)/syn > $(PNR_WORK)/syn/summary.txt || true
	@echo "pnr-unit: $(UNIT) layout"
	@TMPDIR=/tmp $(PNR_FLOW) > $(PNR_WORK)/flow.log 2>&1 || { tail -30 $(PNR_WORK)/flow.log; exit 1; }
	@cd $(PNR_WORK) && RESULTS_DIR=$(PNR_RESULTS) REPORTS_DIR=$(PNR_WORK)/reports/asap7/bol_$(UNIT)/base \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 CORNERS="WC BC" \
	  WC_LIB_FILES="$(call PNR_CORNER_LIBS,SS)" BC_LIB_FILES="$(call PNR_CORNER_LIBS,FF)" \
	  laypnr -exit $(CURDIR)/syn/signoff.tcl > signoff.log 2>&1; echo $$? > signoff.status; \
	  grep '^signoff ' signoff.log | tee signoff.txt; \
	  test -s signoff.txt || { tail -20 signoff.log; exit 2; }
	@echo "pnr-unit: $(UNIT) equivalence"
	@cd $(PNR_WORK) && gatesyn ref --top bol_$(UNIT) $(foreach l,$(SYN_LIBS) $(SYN_MACRO_LIBS),--lib $(l)) \
	  --ignore-assertions $(foreach p,$(call unit_params,$(UNIT),$(PNR_PARAMS)),-G $(p)) \
	  -o eq/ref.v --findings eq/ref.findings -f files.f > eq/ref.log 2>&1 || { tail -20 eq/ref.log; exit 1; }
	@cp $(PNR_RESULTS)/6_final.v $(PNR_WORK)/eq/net.v && cp -r $(PNR_WORK)/syn/stages $(PNR_WORK)/eq/stages
	@{ echo "input_paths:"; \
	  echo "  - ['eq/ref.v', 'eq/ref.v.boxes']"; \
	  echo "  - ['eq/net.v', 'eq/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'bol_$(UNIT)'"; \
	  echo "verilog_design2_top: 'bol_$(UNIT)'"; \
	  echo "liberty_files: [$(subst $(syn_space),$(syn_comma) ,$(strip $(foreach l,$(SYN_LIBS) $(SYN_MACRO_LIBS),'$(l)')))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  if grep -q 'adc_clk' $(PNR_WORK)/eq/ref.v; then \
	    echo "clock: ['clk', 'adc_clk']"; echo "control_rule: off"; \
	  else echo "clock: ['clk']"; fi; \
	  echo "hints: ['eq/stages']"; \
	  echo "report_json: 'eq/report.json'"; \
	  echo "log_file: 'eq/eqcheck.log'"; \
	  echo "budget_wall_s: 1800"; \
	  echo "threads: $(PNR_THREADS)"; } > $(PNR_WORK)/job.yaml
	@cd $(PNR_WORK) && eqcheck --config job.yaml > eq/run.log 2>&1; echo $$? > eq/status; \
	  grep -h 'Verdict' eq/run.log || tail -5 eq/run.log
	@cd $(PNR_WORK) && test "$$(cat signoff.status)" = 0 && test "$$(cat eq/status)" = 0 || \
	  { echo "pnr-unit: $(UNIT) failed (layout checks exit $$(cat signoff.status), equivalence exit $$(cat eq/status))"; exit 1; }
	@echo "pnr-unit: $(UNIT) passed"

pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit"; \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-unit UNIT=$$unit || status=1; \
	done; exit $$status

syn_comma := ,
syn_space := $(subst ,, )
