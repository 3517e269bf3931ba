# Durant-MAP build targets

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := all

TOP := dmp_top
RTL_LIST := rtl/dmp.f
HSR_TOP := dmp_hsr_top
HSR_LIST := rtl/hsr/dmp_hsr.f
TC_TOP := dmp_tc_top
TC_LIST := rtl/tc/dmp_tc.f
MACRO_LIST := rtl/dmp_sram_macros.f
WAIVERS := $(wildcard rtl/lint_waivers.vlt)
SRAM_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_LIBRARY = -y $(SRAM_MODELS) -v $(SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  -v $(SRAM_MODELS)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
PYTHON ?= python3

# Units whose mutants run in CI, named as in dv/mutants/mutants.tsv
MUTANT_UNITS := dmp_frame_parser dmp_parser_walker dmp_slot_scheduler dmp_table_hash dmp_match_table dmp_state_rmw dmp_supervision dmp_verdict dmp_event_queue dmp_regs dmp_regs_irq dmp_regs_pkg dmp_init_ctrl \
  dmp_hsr_parser dmp_hsr_scheduler dmp_hsr_dup_table dmp_hsr_table_decide dmp_hsr_table_control \
  dmp_hsr_head_outcome dmp_hsr_verdict dmp_hsr_verdict_hold dmp_hsr_regs \
  dmp_tc_step_detect dmp_tc_rx_stamp dmp_tc_capture_queue dmp_tc_regs dmp_tc_regs_counters dmp_tc_top \
  dmp_tc_corrector dmp_tc_walker dmp_tc_delay_line dmp_tc_correction dmp_tc_fcs_check dmp_tc_crc32

# Unit or reduced-size top taken through the layout flow, with its top
# parameters as name value pairs, its square core side in um (empty to follow
# the utilization) and the last flow stage
PNR_TOP ?= dmp_slot_scheduler
PNR_PARAMS ?=
PNR_CORE ?=
PNR_STAGE ?= finish
# Core utilization in percent and placement density, for units with large macros
PNR_UTILIZATION ?=
PNR_DENSITY ?=

# Yosys abc can hang on a long TMPDIR or an unset TERM
export TMPDIR := /tmp
export TERM := xterm

.PHONY: all sw-check lint lint-verilator lint-slang format-check test elab mutants mutant-units model formal coverage synth pnr clean

all: lint elab test

# Lint the behavioral build and the SRAM macro build, reporting every failure
lint:
	@$(MAKE) --no-print-directory -k lint-verilator lint-slang format-check
	@echo "lint: passed"

lint-verilator:
	@echo "lint: verilator -Wall, behavioral RAMs"
	verilator --lint-only -Wall --top-module $(TOP) $(WAIVERS) -f $(RTL_LIST)
	@test -d "$(SRAM_MODELS)" || { echo "lint: SRAM models not found in $(SRAM_MODELS)"; exit 1; }
	@echo "lint: verilator -Wall, SRAM macros"
	verilator --lint-only -Wall -DDMP_SRAM_MACROS --top-module $(TOP) $(WAIVERS) \
	  -f $(RTL_LIST) -f $(MACRO_LIST) $(SRAM_LIBRARY)
	@echo "lint: verilator -Wall, $(HSR_TOP), behavioral RAMs"
	verilator --lint-only -Wall --top-module $(HSR_TOP) $(WAIVERS) -f $(HSR_LIST)
	@echo "lint: verilator -Wall, $(HSR_TOP), SRAM macros"
	verilator --lint-only -Wall -DDMP_SRAM_MACROS --top-module $(HSR_TOP) $(WAIVERS) \
	  -f $(HSR_LIST) -f $(MACRO_LIST) $(SRAM_LIBRARY)
	@echo "lint: verilator -Wall, $(TC_TOP), behavioral RAMs"
	verilator --lint-only -Wall --top-module $(TC_TOP) $(WAIVERS) -f $(TC_LIST)
	@echo "lint: verilator -Wall, $(TC_TOP), SRAM macros"
	verilator --lint-only -Wall -DDMP_SRAM_MACROS --top-module $(TC_TOP) $(WAIVERS) \
	  -f $(TC_LIST) -f $(MACRO_LIST) $(SRAM_LIBRARY)

lint-slang:
	@echo "lint: slang, behavioral RAMs"
	slang -q -Werror --top $(TOP) -f $(RTL_LIST)
	@test -d "$(SRAM_MODELS)" || { echo "lint: SRAM models not found in $(SRAM_MODELS)"; exit 1; }
	@echo "lint: slang, SRAM macros"
	slang -q -Werror --top $(TOP) -DDMP_SRAM_MACROS -f $(RTL_LIST) -f $(MACRO_LIST) \
	  $(SRAM_LIBRARY) --libext .v
	@echo "lint: slang, $(HSR_TOP), behavioral RAMs"
	slang -q -Werror --top $(HSR_TOP) -f $(HSR_LIST)
	@echo "lint: slang, $(HSR_TOP), SRAM macros"
	slang -q -Werror --top $(HSR_TOP) -DDMP_SRAM_MACROS -f $(HSR_LIST) -f $(MACRO_LIST) \
	  $(SRAM_LIBRARY) --libext .v
	@echo "lint: slang, $(TC_TOP), behavioral RAMs"
	slang -q -Werror --top $(TC_TOP) -f $(TC_LIST)
	@echo "lint: slang, $(TC_TOP), SRAM macros"
	slang -q -Werror --top $(TC_TOP) -DDMP_SRAM_MACROS -f $(TC_LIST) -f $(MACRO_LIST) \
	  $(SRAM_LIBRARY) --libext .v

# Check Verible formatting of every SystemVerilog file
format-check:
	@echo "lint: verible-verilog-format"
	@mkdir -p build/lint
	@files=$$(find rtl dv -name '*.sv' -o -name '*.svh' | sort); \
	test -n "$$files" || { echo "lint: no SystemVerilog files found"; exit 1; }; \
	bad=0; \
	for file in $$files; do \
	  if ! verible-verilog-format "$$file" > build/lint/formatted.sv; then \
	    echo "lint: verible cannot format $$file"; bad=1; \
	  elif ! diff -u "$$file" build/lint/formatted.sv > build/lint/format.diff; then \
	    echo "lint: $$file is not formatted, first differences:"; \
	    head -n 12 build/lint/format.diff; bad=1; \
	  fi; \
	done; \
	echo "lint: $$(echo $$files | wc -w) files checked for format"; \
	exit $$bad

test: sw-check
	$(PYTHON) dv/run_tests.py

# Check the C register header against the specification's hash examples
sw-check:
	@mkdir -p build/sw
	cc -O2 -Wall -Werror -o build/sw/dmp_regs_check sw/dmp_regs_check.c
	build/sw/dmp_regs_check
	cc -O2 -Wall -Werror -o build/sw/dmp_hsr_regs_check sw/dmp_hsr_regs_check.c
	build/sw/dmp_hsr_regs_check
	cc -O2 -Wall -Werror -o build/sw/dmp_tc_regs_check sw/dmp_tc_regs_check.c
	build/sw/dmp_tc_regs_check

elab:
	@mkdir -p build/elab
	@yosys -q -l build/elab/yosys.log -c syn/elab.tcl || \
	  { grep -A4 "error:" build/elab/yosys.log | head -n 40; exit 1; }
	@mkdir -p build/elab/$(HSR_TOP)
	@DMP_ELAB_TOP=$(HSR_TOP) DMP_ELAB_LIST=$(HSR_LIST) \
	  yosys -q -l build/elab/$(HSR_TOP)/yosys.log -c syn/elab.tcl || \
	  { grep -A4 "error:" build/elab/$(HSR_TOP)/yosys.log | head -n 40; exit 1; }
	@mkdir -p build/elab/$(TC_TOP)
	@DMP_ELAB_TOP=$(TC_TOP) DMP_ELAB_LIST=$(TC_LIST) \
	  yosys -q -l build/elab/$(TC_TOP)/yosys.log -c syn/elab.tcl || \
	  { grep -A4 "error:" build/elab/$(TC_TOP)/yosys.log | head -n 40; exit 1; }

mutants:
	bash dv/mutants/run.sh $(MUTANT_UNITS)

mutant-units:
	@echo $(MUTANT_UNITS)

# Murphi models
-include dv/murphi/model.mk
ifeq ($(wildcard dv/murphi/model.mk),)
model:
	@echo "model: dv/murphi/model.mk is missing"
	@exit 1
endif

formal:
	bash dv/formal/run.sh

# Line and branch coverage of rtl/ and the test plan's cover points over the whole regression
coverage:
	@rm -rf build/coverage
	@mkdir -p build/coverage
	$(PYTHON) dv/run_tests.py --coverage || echo "coverage: the regression failed, coverage is reported anyway" > build/coverage/failed
	verilator_coverage --write build/coverage/merged.dat build/coverage/tests/*.dat
	verilator_coverage --write-info build/coverage/merged.info build/coverage/merged.dat
	verilator_coverage --annotate build/coverage/annotated --annotate-min 1 build/coverage/merged.dat
	@status=0; \
	$(PYTHON) dv/coverage_check.py --info build/coverage/merged.info --data build/coverage/merged.dat \
	  --exclusions dv/coverage_exclusions.txt --minimum 90 || status=1; \
	if [ -f build/coverage/failed ]; then cat build/coverage/failed; status=1; fi; \
	exit $$status

# Top taken through synthesis, dmp_top or dmp_hsr_top
SYNTH_TOP ?= dmp_top

synth:
	SYNTH_TOP=$(SYNTH_TOP) bash syn/synth.sh

# Reset from X and one top-level test on the synthesized netlist of GATES_TOP
# (dmp_top, dmp_hsr_top or dmp_tc_top)
.PHONY: gates
gates:
	bash syn/gates.sh

# Layout of one unit or a reduced-size top with the stock flow. PNR_STAGE=3_3_place_gp stops
# after global placement and times the placed design with estimated wires.
# PNR_STAGE=place_repair_timing goes on through resizing, detailed placement and
# the flow's setup repair after placement, and times that result the same way.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p build/pnr
	$(MAKE) -C build/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DMP_ROOT=$(CURDIR) DMP_TOP=$(PNR_TOP) DMP_PARAMS="$(PNR_PARAMS)" DMP_CORE=$(PNR_CORE) DMP_UTILIZATION=$(PNR_UTILIZATION) DMP_DENSITY=$(PNR_DENSITY) \
	  $(PNR_STAGE)
	@if [ "$(PNR_STAGE)" = 3_3_place_gp ] || [ "$(PNR_STAGE)" = place_repair_timing ]; then \
	  $(MAKE) -C build/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	    DMP_ROOT=$(CURDIR) DMP_TOP=$(PNR_TOP) DMP_PARAMS="$(PNR_PARAMS)" DMP_CORE=$(PNR_CORE) DMP_UTILIZATION=$(PNR_UTILIZATION) DMP_DENSITY=$(PNR_DENSITY) \
	    DMP_PLACE_STAGE=$(PNR_STAGE) RUN_SCRIPT=$(CURDIR)/syn/place_report.tcl run | grep '^place:\|^Group\|^---\|^[a-z_]* *-\?[0-9.]*$$'; \
	  exit; \
	fi; \
	if [ "$(PNR_STAGE)" != finish ]; then echo "pnr: stopped after $(PNR_STAGE), no sign-off check"; exit 0; fi; \
	$(MAKE) -C build/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DMP_ROOT=$(CURDIR) DMP_TOP=$(PNR_TOP) DMP_PARAMS="$(PNR_PARAMS)" DMP_CORE=$(PNR_CORE) DMP_UTILIZATION=$(PNR_UTILIZATION) DMP_DENSITY=$(PNR_DENSITY) \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl run | grep '^pnr:\|^Group\|^---\|^[a-z_]* *-\?[0-9.]*$$'

clean:
	rm -rf build
