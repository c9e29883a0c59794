BUILDS      := nrc_rdc1 nrc_rdc4
BUILD_DIR   := build
PYTHON      ?= python3
RTL_SOURCES  = $(shell git ls-files 'rtl/*.sv' 'rtl/*.svh')
DV_SOURCES   = $(shell git ls-files 'dv/*.sv' 'dv/*.svh')

.PHONY: all lint lint-verilator lint-slang lint-format elab test test-unit test-top format clean synth

all: lint elab test

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for top in $(BUILDS); do \
	  echo "verilator -Wall $$top"; \
	  verilator --lint-only -Wall -Irtl/include rtl/lint/verilator.vlt \
	    -f rtl/$$top.f --top-module $$top || exit 1; \
	done

lint-slang:
	@for top in $(BUILDS); do \
	  echo "slang $$top"; \
	  slang -Irtl/include -f rtl/$$top.f --top $$top -q || exit 1; \
	done

lint-format:
	@echo "verible format check"
	@bad=0; for f in $(RTL_SOURCES) $(DV_SOURCES); do \
	  verible-verilog-format --verify $$f >/dev/null 2>&1 || { echo "needs verible-verilog-format: $$f"; bad=1; }; \
	done; exit $$bad

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "yosys elab $*"
	@TMPDIR=/tmp yosys -q -l $(BUILD_DIR)/elab/$*.log -p \
	  "read_slang -Irtl/include -f rtl/$*.f --top $*; hierarchy -check -top $*; \
	   proc; flatten; opt_clean; check -assert" >/dev/null || \
	  { tail -30 $(BUILD_DIR)/elab/$*.log; exit 1; }
	@if grep -q "Latch inferred" $(BUILD_DIR)/elab/$*.log; then \
	  grep "Latch inferred" $(BUILD_DIR)/elab/$*.log; exit 1; fi

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD_DIR)/test

test-unit:
	$(PYTHON) dv/run_tests.py --build $(BUILD_DIR)/test --no-pytest \
	  $(foreach s,$(notdir $(wildcard dv/unit/*)),--suite $(s))

test-top:
	$(PYTHON) dv/run_tests.py --build $(BUILD_DIR)/test --suite top

format:
	for f in $(RTL_SOURCES) $(DV_SOURCES); do verible-verilog-format --inplace $$f; done

clean:
	rm -rf $(BUILD_DIR)

# synthesis and post-synthesis timing at the slow corner (outside per-landing CI)
SYN_TOP     ?= nrc_rdc1
SYN_LIST    ?= rtl/$(SYN_TOP).f
SYN_WORK     = $(BUILD_DIR)/syn/$(SYN_TOP)
ORFS         = $(MAKE) -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               SYN_TOP=$(SYN_TOP) SYN_FILES=$(CURDIR)/$(SYN_WORK)/files.txt SYN_ROOT=$(CURDIR)

synth:
	@mkdir -p $(SYN_WORK)
	@grep -v '^[[:space:]]*[-+#]' $(SYN_LIST) | sed '/^[[:space:]]*$$/d; s|^|$(CURDIR)/|' > $(SYN_WORK)/files.txt
	$(ORFS) synth
	STA_TOP=$(SYN_TOP) STA_SDC=$(CURDIR)/syn/constraints.sdc \
	STA_NETLIST=$(SYN_WORK)/results/asap7/$(SYN_TOP)/base/1_2_yosys.v \
	STA_LIBS="$$($(ORFS) --no-print-directory print-WC_NLDM_LIB_FILES | sed 's/^WC_NLDM_LIB_FILES: *//') \
	  $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram_256x128.lib" \
	  sta -exit syn/sta.tcl | tee $(SYN_WORK)/timing.rpt

# place and route of one unit at a time (outside per-landing CI)
UNIT        ?= nrc_viterbi_acs
UNIT_PARAMS ?=
PNR_CORES   ?= 4
PNR_WORK     = $(BUILD_DIR)/pnr/$(UNIT)
PNR_FLOW     = $(MAKE) -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               SYN_TOP=$(UNIT) SYN_FILES=$(CURDIR)/$(PNR_WORK)/files.txt SYN_ROOT=$(CURDIR) \
               VERILOG_TOP_PARAMS='$(UNIT_PARAMS)' NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-signoff
pnr:
	@mkdir -p $(PNR_WORK)
	@grep -v '^[[:space:]]*[-+#]' rtl/nrc_rdc1.f | sed '/^[[:space:]]*$$/d; s|^|$(CURDIR)/|' > $(PNR_WORK)/files.txt
	$(PNR_FLOW) finish
	$(MAKE) --no-print-directory pnr-signoff UNIT=$(UNIT)

pnr-signoff:
	rm -f $(PNR_WORK)/signoff.rpt
	SIGNOFF_REPORT=$(CURDIR)/$(PNR_WORK)/signoff.rpt SIGNOFF_SDC=$(CURDIR)/syn/constraints.sdc $(PNR_FLOW) --no-print-directory run \
	  RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=7_signoff > /dev/null
	$(PYTHON) syn/check_reports.py $(PNR_WORK) $(UNIT)

# gate-level reset and register check of the synthesized nrc_rdc1 in Icarus (outside per-landing CI)
GATE_WORK    = $(BUILD_DIR)/gate
GATE_NETLIST = $(BUILD_DIR)/syn/nrc_rdc1/results/asap7/nrc_rdc1/base/1_2_yosys.v
GATE_CELLS   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: gate
gate:
	@test -f $(GATE_NETLIST) || $(MAKE) --no-print-directory synth SYN_TOP=nrc_rdc1
	@mkdir -p $(GATE_WORK)
	awk -f dv/gate/registers.awk sw/include/nrc_regs.h > $(GATE_WORK)/registers.txt
	iverilog -g2012 -o $(GATE_WORK)/sim -s tb_nrc_rdc1_gate dv/gate/tb_nrc_rdc1_gate.sv \
	  dv/gate/fakeram_256x128.sv $(GATE_NETLIST) $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v
	vvp -n $(GATE_WORK)/sim +registers=$(GATE_WORK)/registers.txt > $(GATE_WORK)/sim.log; \
	  status=$$?; tail -5 $(GATE_WORK)/sim.log; \
	  test $$status -eq 0 && grep -q '^TEST PASSED' $(GATE_WORK)/sim.log && ! grep -q ERROR $(GATE_WORK)/sim.log

# mutants of the units whose own tests pass
MUTANT_SUITES ?= preeq nco_interp detector outbuf apb

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py $(addprefix --suite ,$(MUTANT_SUITES))

# formal proofs (outside per-landing CI); a proof listed in dv/known_failures.txt may fail,
# but an error or an undecided proof always fails the target
FORMAL_PROOFS = $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/formal/*/*.sby)))))

.PHONY: formal
formal:
	@mkdir -p $(BUILD_DIR)/formal
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  start=$$(date +%s); \
	  sby -f -d $(BUILD_DIR)/formal/$$proof dv/formal/$$proof/$$proof.sby >/dev/null 2>&1; \
	  result=$$(sed -n 's/.*\] DONE (\([A-Z]*\).*/\1/p' $(BUILD_DIR)/formal/$$proof/logfile.txt 2>/dev/null | tail -1); \
	  result=$${result:-ERROR}; \
	  printf '%-16s %-8s %5ss\n' $$proof $$result $$(( $$(date +%s) - start )); \
	  if [ "$$result" = FAIL ] && grep -q "^formal/$$proof " dv/known_failures.txt 2>/dev/null; then \
	    echo "  known failure, see dv/known_failures.txt"; \
	  elif [ "$$result" != PASS ]; then \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

# accuracy bound of the bit-true chain against the floating-point receiver (outside per-landing CI)
ACCURACY_CASE ?= dv/tests/cases/pr3443_nominal.json
ACCURACY_SNR  ?= 16 17 18 19 20
ACCURACY_BITS ?= 200000

.PHONY: accuracy
accuracy:
	@mkdir -p $(BUILD_DIR)/accuracy
	$(PYTHON) dv/model/bound.py $(ACCURACY_CASE) --snr $(ACCURACY_SNR) --bits $(ACCURACY_BITS) \
	  | tee $(BUILD_DIR)/accuracy/bound.txt

# line, branch and cover point coverage of the RTL (outside per-landing CI)
COVERAGE_DIR   = $(BUILD_DIR)/coverage
COVERAGE_FLAGS = --coverage-line --coverage-user
COVERAGE_RTL   = $(shell git ls-files 'rtl/pkg/*.sv') \
                 $(filter-out rtl/pkg/%,$(shell git ls-files 'rtl/*_pkg.sv')) \
                 $(filter-out %_pkg.sv,$(shell git ls-files 'rtl/*.sv'))

.PHONY: coverage

# a failing test aborts before it writes its data file and report.py fails on the missing file,
# so the exit status of the test run is not used here. the whole RTL is also built once, every
# uninstantiated module as a top, and its zero-cycle run is counted as all missed, so code that no
# testbench reaches still counts.
coverage:
	rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	-$(PYTHON) dv/run_tests.py --build $(COVERAGE_DIR)/tests --no-pytest --coverage --jobs 4 \
	  --timeout 3600 $(addprefix --verilator-flag=,$(COVERAGE_FLAGS))
	verilator --binary $(COVERAGE_FLAGS) -Wno-fatal -Wno-MULTITOP -j 4 -Irtl/include $(COVERAGE_RTL) \
	  -Mdir $(COVERAGE_DIR)/inventory -o sim > $(COVERAGE_DIR)/inventory.log
	$(COVERAGE_DIR)/inventory/sim +verilator+coverage+file+$(COVERAGE_DIR)/inventory/coverage.dat \
	  >> $(COVERAGE_DIR)/inventory.log
	$(PYTHON) dv/coverage/report.py $(COVERAGE_DIR)
