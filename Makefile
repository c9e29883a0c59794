BUILDS      := nrc_rdc1 nrc_rdc4
BUILD_DIR   := build
PYTHON      ?= python3
RTL_SOURCES  = $(shell git ls-files 'rtl/*.sv' 'rtl/*.svh')
DV_SOURCES   = $(shell git ls-files 'dv/*.sv' 'dv/*.svh')

.PHONY: all lint lint-verilator lint-slang lint-format elab test test-unit test-top format clean synth

all: lint elab test coverage formal mutants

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

# module-body text included by the APB proofs, which verible cannot parse on its own
FORMAT_SKIP = dv/formal/apb_harness/nrc_apb_harness.svh

# verible exits 0 on a file it cannot parse, so a syntax error fails the check as well
lint-format:
	@echo "verible format check"
	@bad=0; for f in $(filter-out $(FORMAT_SKIP),$(RTL_SOURCES) $(DV_SOURCES)); do \
	  errors=$$(verible-verilog-format --verify $$f 2>&1 >/dev/null) || { echo "needs verible-verilog-format: $$f"; bad=1; }; \
	  if echo "$$errors" | grep -q "syntax error"; then echo "verible cannot parse: $$f"; bad=1; fi; \
	done; for f in $(FORMAT_SKIP); do echo "not format-checked: $$f"; done; exit $$bad

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "yosys elab $*"
	@TMPDIR=/tmp yosys -q -l $(BUILD_DIR)/elab/$*.log -p \
	  "read_slang -Irtl/include -f rtl/$*.f --top $*; hierarchy -check -top $*; \
	   proc; flatten; opt_clean; check -assert; write_rtlil $(BUILD_DIR)/elab/$*.rtlil" >/dev/null || \
	  { tail -30 $(BUILD_DIR)/elab/$*.log; exit 1; }
	@if grep -q "Latch inferred" $(BUILD_DIR)/elab/$*.log; then \
	  grep "Latch inferred" $(BUILD_DIR)/elab/$*.log; exit 1; fi
	@# read_slang ties a register that only its reset assigns to x, and synthesis then folds
	@# away the logic it feeds, although every simulator holds it at its reset value
	@if grep -E "^  connect .*[0-9]+'[01]*x" $(BUILD_DIR)/elab/$*.rtlil; then \
	  echo "signals tied to x by the synthesis front end in $*"; exit 1; fi

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD_DIR)/test

test-unit:
	$(PYTHON) dv/run_tests.py --build $(BUILD_DIR)/test-unit --no-pytest \
	  $(foreach s,$(notdir $(wildcard dv/unit/*)),--suite $(s))

test-top:
	$(PYTHON) dv/run_tests.py --build $(BUILD_DIR)/test-top --suite top

format:
	for f in $(RTL_SOURCES) $(DV_SOURCES); do verible-verilog-format --inplace $$f; done

clean:
	rm -rf $(BUILD_DIR)

# synthesis and post-synthesis timing, with the reset tree at both corners (outside per-landing CI)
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
	STA_WC_LIBS="$$($(ORFS) --no-print-directory print-WC_NLDM_LIB_FILES | sed 's/^WC_NLDM_LIB_FILES: *//') \
	  $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram_256x128.lib" \
	STA_BC_LIBS="$$($(ORFS) --no-print-directory print-BC_NLDM_LIB_FILES | sed 's/^BC_NLDM_LIB_FILES: *//') \
	  $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram_256x128.lib" \
	  sta -exit syn/sta.tcl > $(SYN_WORK)/timing.rpt; status=$$?; cat $(SYN_WORK)/timing.rpt; exit $$status

# place and route of one unit at a time (outside per-landing CI)
UNIT        ?= nrc_viterbi_acs
UNIT_PARAMS ?=
UNIT_LIST   ?= rtl/nrc_rdc1.f
PNR_CORES   ?= 4
PNR_WORK     = $(BUILD_DIR)/pnr/$(UNIT)
PNR_FLOW     = $(MAKE) -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               SYN_TOP=$(UNIT) SYN_FILES=$(CURDIR)/$(PNR_WORK)/files.txt SYN_ROOT=$(CURDIR) \
               VERILOG_TOP_PARAMS='$(UNIT_PARAMS)' NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-signoff
pnr:
	@mkdir -p $(PNR_WORK)
	@grep -v '^[[:space:]]*[-+#]' $(UNIT_LIST) | sed '/^[[:space:]]*$$/d; s|^|$(CURDIR)/|' > $(PNR_WORK)/files.txt
	$(PNR_FLOW) finish
	$(MAKE) --no-print-directory pnr-signoff UNIT=$(UNIT)

pnr-signoff:
	rm -f $(PNR_WORK)/signoff.rpt
	SIGNOFF_REPORT=$(CURDIR)/$(PNR_WORK)/signoff.rpt SIGNOFF_SDC=$(CURDIR)/syn/constraints.sdc $(PNR_FLOW) --no-print-directory run \
	  RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=7_signoff > /dev/null
	$(PYTHON) syn/check_reports.py $(PNR_WORK) $(UNIT)

# gate-level checks of the synthesized nrc_rdc1 (outside per-landing CI): reset from X and
# register reads in Icarus, then one top-level test in Verilator. GATE_FAULT=<name> runs them on
# a copy of the netlist with one planted fault of dv/gate/faults.tsv.
GATE_PRODUCT = $(BUILD_DIR)/syn/nrc_rdc1/results/asap7/nrc_rdc1/base/1_2_yosys.v
GATE_FAULT  ?=
GATE_WORK    = $(BUILD_DIR)/gate$(if $(GATE_FAULT),-fault/$(GATE_FAULT))
GATE_NETLIST = $(if $(GATE_FAULT),$(GATE_WORK)/1_2_yosys.v,$(GATE_PRODUCT))
GATE_CELLS   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TEST    = read_4x
GATE_TOP     = $(GATE_WORK)/top
GATE_TIMEOUT = 7200
GATE_LIBS    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBERTY = $(wildcard $(GATE_LIBS)/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*)
GATE_SEQ_LIB = $(wildcard $(GATE_LIBS)/asap7sc7p5t_SEQ_RVT_TT_nldm_2*.lib*)

# DFFASRHQNx1 is the one flip-flop with both an asynchronous set and reset. Every instance must
# have RESETN or SETN tied high, so that their priority never matters in the netlist.
GATE_FLOPS   = $(foreach lib,$(GATE_LIBERTY),read_liberty -lib $(lib);) \
               read_liberty -lib $(GATE_LIBS)/fakeram_256x128.lib; read_verilog $(GATE_NETLIST); \
               hierarchy -check -top nrc_rdc1; setattr -mod -unset keep_hierarchy *; flatten; \
               hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L; \
               select -set flops t:DFFASRHQNx1_ASAP7_75t_R; \
               select -set high t:TIEHIx1_ASAP7_75t_R %x:+[H] w:* %i; \
               select -set reset_held @high %x:+[RESETN] @flops %i; \
               select -set set_held @high %x:+[SETN] @flops %i; \
               select -count @flops; select -count @reset_held; select -count @set_held; \
               select -list @flops @reset_held @set_held %u %d; \
               select -assert-min 1 @flops; select -assert-none @flops @reset_held @set_held %u %d
GATE_MODELS  = read_liberty -ignore_miss_func $(GATE_SEQ_LIB); rename DFFASRHQNx1_ASAP7_75t_R liberty_dffasr; \
               select liberty_dffasr; write_verilog -selected -noattr $(GATE_WORK)/liberty_dffasr.v

.PHONY: gate gate-faults
gate:
	@test -f $(GATE_PRODUCT) || $(MAKE) --no-print-directory synth SYN_TOP=nrc_rdc1
	@mkdir -p $(GATE_WORK)
	@$(if $(GATE_FAULT),$(MAKE) --no-print-directory $(GATE_NETLIST))
	@echo "set and reset of DFFASRHQNx1 in the netlist"
	@yosys -q -l $(GATE_WORK)/flops.log -p '$(GATE_FLOPS)' > /dev/null || \
	  { sed -n '/^Selection contains/,$$p' $(GATE_WORK)/flops.log | head -20; exit 1; }
	@sed -n 's/^\([0-9]*\) objects\.$$/\1/p' $(GATE_WORK)/flops.log | tr '\n' ' ' | \
	  awk 'NF == 3 { printf "%d instances, RESETN tied high on %d, SETN on %d\n", $$1, $$2, $$3; ok = 1 } \
	       END { exit !ok }'
	@echo "DFFASRHQNx1 Verilog model against its Liberty function"
	@yosys -q -p '$(GATE_MODELS)' > /dev/null
	@iverilog -g2012 -o $(GATE_WORK)/flop_models -s tb_nrc_flop_models dv/gate/tb_nrc_flop_models.sv \
	  $(GATE_WORK)/liberty_dffasr.v $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v \
	  > $(GATE_WORK)/flop_models.build.log 2>&1 || { tail -20 $(GATE_WORK)/flop_models.build.log; exit 1; }
	@vvp -n $(GATE_WORK)/flop_models > $(GATE_WORK)/flop_models.log; \
	  status=$$?; grep 'ERROR\|DFFASRHQNx1:\|TEST' $(GATE_WORK)/flop_models.log | tail -12; \
	  test $$status -eq 0 && grep -q '^TEST PASSED' $(GATE_WORK)/flop_models.log
	awk -f dv/gate/registers.awk sw/include/nrc_regs.h > $(GATE_WORK)/registers.txt
	@rm -f $(GATE_WORK)/sim.log
	iverilog -g2012 -o $(GATE_WORK)/sim -s tb_nrc_rdc1_gate dv/gate/tb_nrc_rdc1_gate.sv \
	  dv/gate/fakeram_256x128.sv $(GATE_NETLIST) $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v
	vvp -n $(GATE_WORK)/sim +registers=$(GATE_WORK)/registers.txt > $(GATE_WORK)/sim.log; \
	  status=$$?; tail -5 $(GATE_WORK)/sim.log; \
	  test $$status -eq 0 && grep -q '^TEST PASSED' $(GATE_WORK)/sim.log && ! grep -q ERROR $(GATE_WORK)/sim.log
	@$(MAKE) --no-print-directory $(GATE_TOP)/sim
	@rm -rf $(GATE_TOP)/run && mkdir -p $(GATE_TOP)/run
	@echo "top/$(GATE_TEST) on the netlist"
	@seed=$$($(PYTHON) -c 'import zlib; print(zlib.crc32(b"top/$(GATE_TEST)") % 100000 + 1)'); \
	  start=$$(date +%s); \
	  cd $(GATE_TOP)/run && timeout $(GATE_TIMEOUT) ../sim +test=$(GATE_TEST) +seed=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed +root=$(CURDIR) +rundir=$(CURDIR)/$(GATE_TOP)/run \
	    > sim.log 2>&1; \
	  status=$$?; echo $$status > status; tail -5 sim.log; echo "run time $$(($$(date +%s) - start)) s"; \
	  test $$status -eq 0 && grep -q '^TEST PASSED' sim.log

$(BUILD_DIR)/gate-fault/%/1_2_yosys.v: $(GATE_PRODUCT) dv/gate/faults.tsv dv/gate/fault.py
	@mkdir -p $(@D)
	$(PYTHON) dv/gate/fault.py dv/gate/faults.tsv $* $(GATE_PRODUCT) $@

# Every planted fault must fail make gate in the check that its row names. Only a failure that
# the testbench reports counts, an ERROR line of its checks or TEST FAILED of its cycle watchdog.
# A build error, a crash or the wall-clock limit on the Verilator run (exit status 124) is no
# detection. Under Verilator the testbench stops at its $error before it prints TEST FAILED.
GATE_FAULTS = $(shell awk -F'\t' '!/^\#/ && $$1 != "name" { print $$1 }' dv/gate/faults.tsv)

gate-faults:
	@test -n "$(GATE_FAULTS)" || { echo "no fault in dv/gate/faults.tsv"; exit 1; }
	@test -f $(GATE_PRODUCT) || $(MAKE) --no-print-directory synth SYN_TOP=nrc_rdc1
	@failed=0; \
	for fault in $(GATE_FAULTS); do \
	  check=$$(awk -F'\t' -v name=$$fault '$$1 == name { print $$2 }' dv/gate/faults.tsv); \
	  work=$(BUILD_DIR)/gate-fault/$$fault; \
	  mkdir -p $$work && rm -f $$work/sim.log $$work/top/run/sim.log $$work/top/run/status; \
	  echo "planted fault $$fault, expected to fail the $$check check"; \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory gate GATE_FAULT=$$fault > $$work.log 2>&1; then \
	    echo "  not detected, make gate passed"; failed=1; \
	  elif [ "$$check" = icarus ] && grep -q 'ERROR:\|TEST FAILED' $$work/sim.log 2>/dev/null; then \
	    echo "  detected by the Icarus check: $$(grep -m1 'ERROR:\|TEST FAILED' $$work/sim.log)"; \
	  elif [ "$$check" = $(GATE_TEST) ] && grep -q '^TEST PASSED' $$work/sim.log 2>/dev/null && \
	       ! grep -qx '0\|124' $$work/top/run/status 2>/dev/null && test -f $$work/top/run/status && \
	       grep -q 'ERROR:\|TEST FAILED' $$work/top/run/sim.log 2>/dev/null; then \
	    echo "  Icarus check passed, detected by top/$(GATE_TEST): $$(grep -m1 'ERROR:\|TEST FAILED' $$work/top/run/sim.log)"; \
	  else \
	    echo "  make gate failed, but not in the $$check check, see $$work.log"; failed=1; \
	  fi; \
	  echo "  $$(($$(date +%s) - start)) s"; \
	done; \
	exit $$failed

# The top-level testbench on the netlist, without its rtl probes. Verilator's module inlining
# did not finish in 30 minutes on 250,000 cell instances, so Yosys first flattens the netlist
# into the cell functions of the platform Liberty files. The register bank stays a module,
# because the testbench reads its ports. The test gets the seed that dv/run_tests.py gives it,
# so the netlist sees the stimulus of the rtl run. Verilator exits before the C++ compile to
# release its 9 GB, and the 200 MB of C++ are compiled at -O0 to keep the build short.
GATE_FLATTEN = $(foreach lib,$(GATE_LIBERTY),read_liberty -ignore_miss_func $(lib);) \
               read_liberty -lib $(GATE_LIBS)/fakeram_256x128.lib; read_verilog $(GATE_NETLIST); \
               hierarchy -check -top nrc_rdc1; setattr -mod -unset keep_hierarchy *; \
               setattr -mod -set keep_hierarchy 1 nrc_regbank$$*; flatten; \
               write_verilog -noattr $(GATE_TOP)/netlist.v

$(GATE_TOP)/netlist.v: $(GATE_NETLIST)
	@mkdir -p $(GATE_TOP)
	@echo "yosys flattens $(GATE_NETLIST)"
	@start=$$(date +%s); \
	  yosys -q -l $(GATE_TOP)/flatten.log -p '$(GATE_FLATTEN)' > /dev/null || { rm -f $@; exit 1; }; \
	  echo "flatten time $$(($$(date +%s) - start)) s"

$(GATE_TOP)/sim: $(GATE_TOP)/netlist.v dv/top/tb_gate.f $(wildcard dv/top/*.sv dv/top/*.svh dv/top/*.c) dv/gate/fakeram_256x128.sv
	@mkdir -p $(GATE_TOP)
	@echo "verilator top-level testbench on the flattened netlist"
	@start=$$(date +%s); \
	  verilator --cc --exe --main --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	    -Wno-TIMESCALEMOD -Wno-lint -Wno-style \
	    -CFLAGS "-I$(CURDIR)/sw/include -I$(CURDIR)/dv/top" --top-module tb_nrc_rdc1 \
	    -f dv/top/tb_gate.f $(GATE_TOP)/netlist.v -Mdir $(GATE_TOP) -o sim > $(GATE_TOP)/compile.log 2>&1 && \
	  $(MAKE) -C $(GATE_TOP) -f Vtb_nrc_rdc1.mk -j 2 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
	    >> $(GATE_TOP)/compile.log 2>&1 || \
	    { tail -30 $(GATE_TOP)/compile.log; rm -f $@; exit 1; }; \
	  echo "build time $$(($$(date +%s) - start)) s"

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD_DIR)/mutants

# formal proofs, run side by side; a proof listed in dv/known_failures.txt may fail,
# but an error or an undecided proof always fails the target. Each process of a proof is
# stopped at FORMAL_CPU seconds of CPU time. A wall-clock limit would be reached on a loaded
# machine by a proof that needs far less.
FORMAL_PROOFS = $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/formal/*/*.sby)))))
FORMAL_JOBS  ?= $(shell nproc)
FORMAL_CPU   ?= 1800

# a proof whose .sby file lists tasks runs once per task, as <proof>_<task>
FORMAL_RUNS = $(foreach proof,$(FORMAL_PROOFS),$(or $(addprefix $(proof):,$(shell \
                sed -n '/^\[tasks\]/,/^$$/{/^\[/d;/^$$/d;p}' dv/formal/$(proof)/$(proof).sby)),$(proof)))

.PHONY: formal
formal:
	@rm -rf $(BUILD_DIR)/formal && mkdir -p $(BUILD_DIR)/formal
	@printf '%s\n' $(FORMAL_RUNS) | xargs -P $(FORMAL_JOBS) -I{} sh -c \
	  'run={}; proof=$${run%%:*}; task=$${run#*:}; [ "$$task" = "$$run" ] && task=; \
	   name=$$proof$${task:+_$$task}; start=$$(date +%s); \
	   ulimit -t $(FORMAL_CPU); sby -f -d $(BUILD_DIR)/formal/$$name dv/formal/$$proof/$$proof.sby $$task >/dev/null 2>&1; \
	   echo $$(( $$(date +%s) - start )) > $(BUILD_DIR)/formal/$$name.seconds'
	@failed=0; \
	for run in $(FORMAL_RUNS); do \
	  name=$$(echo $$run | tr : _); \
	  result=$$(sed -n 's/.*\] DONE (\([A-Z]*\).*/\1/p' $(BUILD_DIR)/formal/$$name/logfile.txt 2>/dev/null | tail -1); \
	  result=$${result:-ERROR}; \
	  printf '%-22s %-8s %5ss\n' $$name $$result $$(cat $(BUILD_DIR)/formal/$$name.seconds 2>/dev/null); \
	  if [ "$$result" = FAIL ] && grep -q "^formal/$$name " dv/known_failures.txt 2>/dev/null; then \
	    echo "  known failure, see dv/known_failures.txt"; \
	  elif [ "$$result" != PASS ]; then \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

# RTL against the floating-point receiver on the same channel waveforms (outside per-landing CI)
ACCURACY_CASE ?= dv/tests/cases/pr3443_nominal.json
ACCURACY_SNR  ?= 15 16 17 18 19 20
ACCURACY_OSR  ?= 4 8
ACCURACY_BITS ?= 200000
ACCURACY_JOBS ?= $(shell nproc)
ACCURACY_DIR   = $(BUILD_DIR)/accuracy
ACCURACY_SIM   = $(ACCURACY_DIR)/obj/sim

.PHONY: accuracy
accuracy: $(ACCURACY_SIM)
	$(PYTHON) dv/accuracy/run.py $(ACCURACY_CASE) --sim $(ACCURACY_SIM) \
	  --work $(ACCURACY_DIR)/points --snr $(ACCURACY_SNR) --osr $(ACCURACY_OSR) \
	  --bits $(ACCURACY_BITS) --jobs $(ACCURACY_JOBS) --report $(ACCURACY_DIR)/accuracy.txt

$(ACCURACY_SIM): $(RTL_SOURCES) $(DV_SOURCES) dv/accuracy/tb.f dv/top/nrc_regs_dpi.c $(wildcard sw/include/*.h)
	@mkdir -p $(ACCURACY_DIR)
	verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	  -Irtl/include -j $(ACCURACY_JOBS) \
	  -CFLAGS "-I$(CURDIR)/sw/include -I$(CURDIR)/dv/top" --top-module tb_accuracy \
	  -f dv/accuracy/tb.f -Mdir $(ACCURACY_DIR)/obj -o sim > $(ACCURACY_DIR)/build.log 2>&1 || \
	  { tail -30 $(ACCURACY_DIR)/build.log; exit 1; }

# floating-point crosstalk canceller study of rdc4 (outside per-landing CI)
XTALK_SNR  ?= 15 16 17 18 19 20 21
XTALK_JOBS ?= 3

.PHONY: xtalk
xtalk:
	@mkdir -p $(BUILD_DIR)/xtalk
	$(PYTHON) dv/model/xtalk.py $(ACCURACY_CASE) --snr $(XTALK_SNR) --jobs $(XTALK_JOBS) \
	  --out $(BUILD_DIR)/xtalk/xtalk.json > $(BUILD_DIR)/xtalk/xtalk.txt; \
	  status=$$?; cat $(BUILD_DIR)/xtalk/xtalk.txt; exit $$status

# the nrc_rdc4 RTL on the crosstalk channel of make xtalk, beside the floating-point receiver
# (outside per-landing CI)
XTALK_RTL_BITS ?= 200000
XTALK_RTL_DIR   = $(BUILD_DIR)/xtalk-rtl
XTALK_RTL_SIM   = $(XTALK_RTL_DIR)/obj/sim

.PHONY: xtalk-rtl
xtalk-rtl: $(XTALK_RTL_SIM)
	$(PYTHON) dv/accuracy/xtalk_rtl.py $(ACCURACY_CASE) --sim $(XTALK_RTL_SIM) \
	  --work $(XTALK_RTL_DIR)/points --snr $(XTALK_SNR) --bits $(XTALK_RTL_BITS) \
	  --jobs $(XTALK_JOBS) --report $(XTALK_RTL_DIR)/xtalk-rtl.txt

$(XTALK_RTL_SIM): $(RTL_SOURCES) $(DV_SOURCES) dv/accuracy/tb_xtalk.f dv/top/nrc_regs_dpi.c $(wildcard sw/include/*.h)
	@mkdir -p $(XTALK_RTL_DIR)
	verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	  -Irtl/include -j $(XTALK_JOBS) \
	  -CFLAGS "-I$(CURDIR)/sw/include -I$(CURDIR)/dv/top" --top-module tb_xtalk \
	  -f dv/accuracy/tb_xtalk.f -Mdir $(XTALK_RTL_DIR)/obj -o sim > $(XTALK_RTL_DIR)/build.log 2>&1 || \
	  { tail -30 $(XTALK_RTL_DIR)/build.log; exit 1; }

# line, branch and cover point coverage of the last make test
.PHONY: coverage

coverage:
	$(PYTHON) dv/coverage/report.py $(BUILD_DIR)/test

# seeded dropout campaign on the rdc1 testbench (outside per-landing CI), CAMPAIGN_MODE=8x for 8x
CAMPAIGN_DROPOUTS ?= 200
CAMPAIGN_CHUNK    ?= 8
CAMPAIGN_MODE     ?= 4x
CAMPAIGN_SEED     ?= 1
CAMPAIGN_JOBS     ?= 4

.PHONY: campaign
campaign:
	$(PYTHON) dv/top/campaign.py --build $(BUILD_DIR)/test --dropouts $(CAMPAIGN_DROPOUTS) \
	  --chunk $(CAMPAIGN_CHUNK) --mode $(CAMPAIGN_MODE) --seed $(CAMPAIGN_SEED) --jobs $(CAMPAIGN_JOBS)

# smoothed level of the front end on the model channel, for its off-track table (outside CI)
.PHONY: fe-levels
FE_LEVELS_RUNS ?= maxentropic
fe-levels:
	$(PYTHON) dv/model/fe_levels.py --runs $(FE_LEVELS_RUNS) --jobs $(CAMPAIGN_JOBS)

# dropout holds after a 6 dB step of the level in the bit-true front end (outside CI)
.PHONY: level-steps
LEVEL_STEPS_ARGS ?=
level-steps:
	$(PYTHON) dv/model/level_steps.py --jobs $(CAMPAIGN_JOBS) $(LEVEL_STEPS_ARGS)

# first sync from +-2 % on rdc1 at 4x and 8x and on rdc4 under calibration (outside per-landing CI)
ACQUIRE_SEEDS ?= 20
ACQUIRE_JOBS  ?= 4

.PHONY: acquire
acquire:
	$(PYTHON) dv/top/acquire.py --build $(BUILD_DIR)/test --seeds $(ACQUIRE_SEEDS) --jobs $(ACQUIRE_JOBS)
