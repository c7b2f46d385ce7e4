BUILD ?= build
SEED ?= 1
TOP ?= udc_top
DEFINES ?=
PARAMS ?=
FLOW_HOME ?= /opt/orfs/flow

RTL_LIST := rtl/udc_top.f
CHK_LIST := rtl/chk/udc_chk.f
WAIVERS := rtl/lint_waivers.vlt
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
MACRO_LIBS = $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib $(ASAP7_LIB_DIR)/fakeregfile_*.lib)
SV_FILES = $(sort $(wildcard rtl/*.sv rtl/*.svh rtl/chk/*.sv) \
  $(shell find dv -name '*.sv' -o -name '*.svh' 2>/dev/null))

VERILATOR_FLAGS := --lint-only -Wall --timing --top-module udc_top
SLANG_FLAGS := -Werror --top udc_top

export BUILD SEED

.PHONY: lint elab test mutants formal coverage synth gates pnr format format-check clean

# A file list and every source it names must exist.
define check_sources
	@test -f $(1) || { echo "$(2) FAIL: file list $(1) is missing"; exit 1; }
	@missing=$$(grep -v -e '^[+-]' -e '^//' -e '^#' -e '^[[:space:]]*$$' $(1) | \
	  while read -r file; do test -f "$$file" || echo "$$file"; done); \
	if [ -n "$$missing" ]; then \
	  echo "$(2) FAIL: sources named in $(1) are missing:"; \
	  printf '  %s\n' $$missing; \
	  exit 1; \
	fi
endef

lint:
	$(call check_sources,$(RTL_LIST),lint)
	$(call check_sources,$(CHK_LIST),lint)
	@test -f $(WAIVERS) || { echo "lint FAIL: $(WAIVERS) is missing"; exit 1; }
	@mkdir -p $(BUILD)/lint
	@status=0; \
	echo "lint: verilator"; \
	verilator $(VERILATOR_FLAGS) --Mdir $(BUILD)/lint $(WAIVERS) -f $(RTL_LIST) -f $(CHK_LIST) \
	  || { echo "lint FAIL: verilator"; status=1; }; \
	echo "lint: slang"; \
	slang $(SLANG_FLAGS) -f $(RTL_LIST) -f $(CHK_LIST) || { echo "lint FAIL: slang"; status=1; }; \
	echo "lint: verible format"; \
	verible-verilog-format --inplace --verify $(SV_FILES) || { echo "lint FAIL: verible format"; status=1; }; \
	if [ $$status -ne 0 ]; then exit 1; fi
	@echo "lint PASS"

elab:
	$(call check_sources,$(RTL_LIST),elab)
	@test -n "$(MACRO_LIBS)" || { echo "elab FAIL: no macro views in $(ASAP7_LIB_DIR)"; exit 1; }
	@mkdir -p $(BUILD)/elab/flops $(BUILD)/elab/macros
	@ELAB_TOP=udc_top ELAB_FILELIST=$(RTL_LIST) ELAB_OUT=$(BUILD)/elab/flops \
	  yosys -q -l $(BUILD)/elab/flops/yosys.log -c syn/elab.tcl
	@ELAB_TOP=udc_top ELAB_FILELIST=$(RTL_LIST) ELAB_OUT=$(BUILD)/elab/macros \
	  ELAB_DEFINES=UDC_ASAP7_MACROS ELAB_LIBS="$(MACRO_LIBS)" ELAB_MEMORY_MAX_BITS=4096 \
	  yosys -q -l $(BUILD)/elab/macros/yosys.log -c syn/elab.tcl
	@echo "elab PASS"

test:
	@test -f dv/run_tests.sh || { echo "test FAIL: dv/run_tests.sh is missing"; exit 1; }
	bash dv/run_tests.sh

mutants:
	@test -f dv/mutants/run_mutants.sh || { echo "mutants FAIL: dv/mutants/run_mutants.sh is missing"; exit 1; }
	bash dv/mutants/run_mutants.sh

formal:
	@test -f dv/formal/run.sh || { echo "formal FAIL: dv/formal/run.sh is missing"; exit 1; }
	bash dv/formal/run.sh

coverage:
	@test -f dv/run_coverage.sh || { echo "coverage FAIL: dv/run_coverage.sh is missing"; exit 1; }
	bash dv/run_coverage.sh

synth:
	FLOW_HOME=$(FLOW_HOME) syn/synth.sh $(TOP) $(DEFINES) $(addprefix -G,$(PARAMS))

# Reads the netlist that make synth TOP=udc_top leaves.
gates:
	@test -f dv/gates/run.sh || { echo "GATES FAIL: dv/gates/run.sh is missing"; exit 1; }
	FLOW_HOME=$(FLOW_HOME) bash dv/gates/run.sh

PNR_SUMMARY = $(BUILD)/pnr/$(TOP)/reports/asap7/$(TOP)/base/udc_pnr.txt
PNR_PARENTS = $(wordlist 2,100,$(shell grep '^parents' syn/pnr_units.txt))

# The top is past what the flow can route here, so it is laid out as the units of
# syn/pnr_units.txt (UNITS picks some). A unit's layout reads its own make variables, so ours are
# not passed on, and PNR_STEP stops it at an earlier step of the flow.
pnr:
ifeq ($(TOP),udc_top)
	python3 syn/pnr_all.py --build $(BUILD) --units "$(UNITS)"
else ifneq ($(filter $(TOP),$(PNR_PARENTS)),)
	@echo "PNR FAIL: $(TOP) is laid out as its units, which make pnr lays out"; exit 1
else
	@mkdir -p $(BUILD)/pnr/$(TOP)
	@rm -f $(PNR_SUMMARY)
	cd $(BUILD)/pnr/$(TOP) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  FLOW_HOME=$(FLOW_HOME) UDC_TOP=$(TOP) UDC_PARAMS="$(PARAMS)" $(PNR_STEP)
ifeq ($(PNR_STEP),)
	@test -f $(PNR_SUMMARY) || { echo "PNR FAIL: $(TOP) has no summary at $(PNR_SUMMARY)"; exit 1; }
	@sed 's/^/pnr: $(TOP) /' $(PNR_SUMMARY)
	@grep -q '^PNR PASS' $(PNR_SUMMARY)
endif
endif

format:
	verible-verilog-format --inplace $(SV_FILES)

format-check:
	verible-verilog-format --inplace --verify $(SV_FILES)

clean:
	@case "$(BUILD)" in ""|.|/|..) echo "clean: refusing BUILD=$(BUILD)"; exit 1;; esac
	rm -rf $(BUILD) obj_dir
