include tools/tools.mk

SHELL       := bash
.SHELLFLAGS := -euo pipefail -c

TOP            := gdk_conc
BUILDS         := default minimal
ALONE          := gdk_ae
OUT            := build
NPROC          := $(shell nproc 2>/dev/null || echo 1)
JOBS           ?= $(NPROC)
TIMEOUT        ?= 300
TARGET_TIMEOUT ?= 900
MUTANT_TIMEOUT ?= 240
MUTANT_TABLE   ?= dv/mutants/table.tsv
COVERAGE_TIMEOUT ?= 900
EQY_TIMEOUT    ?= 1800
SYNTH_THREADS  ?= $(NPROC)
PYTHON         ?= python3
PDK_ROOT       ?= /opt/pdk

STDCELL       := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SLOW_LIB      := $(STDCELL)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
FAST_LIB      := $(STDCELL)/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
TECH_LEF      := $(STDCELL)/lef/sg13g2_tech.lef
CELL_LEF      := $(STDCELL)/lef/sg13g2_stdcell.lef
SDC           := syn/constraints.sdc
LINT_WAIVERS  := $(wildcard rtl/lint/verilator.vlt)
ALONE_WAIVERS := rtl/lint/alone.vlt
SLANG_WAIVERS := $(wildcard rtl/lint/slang.f)

export SIM_RUN SIM_RANDOM_INIT SIM_ERROR_REGEX SIM_BUILD_ERROR_REGEX

# Each check of CI prints its wall time when it ends, pass or fail. The time counts from the start of make,
# because make -j starts the checks side by side and a check may first wait for a job slot.
MAKE_START := $(shell date +%s)
ended       = echo "$(1): ended after $$(( $$(date +%s) - $(MAKE_START) )) s, exit $$status"

.PHONY: all lint elab test test-unit test-top targets synth synth-unit pnr check-tools versions clean
.PHONY: mutants mutants-all mutants-eqy coverage check-coverage-tools
.PHONY: formal formal-proofs formal-pdr formal-deep formal-check-tools
.PHONY: $(addprefix synth-,$(BUILDS))
.PHONY: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) $(addprefix elab-,$(BUILDS))
.PHONY: $(addprefix lint-verilator-,$(ALONE)) $(addprefix lint-slang-,$(ALONE)) $(addprefix elab-,$(ALONE))

all: lint test elab

# LINT
# Each build is linted from its top, and a unit that no build contains yet from its own file list.
lint:
	@status=0; $(MAKE) --no-print-directory $(addprefix lint-verilator-,$(BUILDS) $(ALONE)) \
	  $(addprefix lint-slang-,$(BUILDS) $(ALONE)) || status=$$?; $(call ended,$@); exit $$status

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%: rtl/$(TOP)_%.f $(LINT_WAIVERS)
	verilator --lint-only -Wall --top-module $(TOP) --Mdir $(OUT)/lint/verilator-$* $(LINT_WAIVERS) -f $<

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%: rtl/$(TOP)_%.f
	slang --quiet -Werror --top $(TOP) $(addprefix -f ,$(SLANG_WAIVERS)) -f $<

$(addprefix lint-verilator-,$(ALONE)): lint-verilator-%: rtl/%.f $(LINT_WAIVERS) $(ALONE_WAIVERS)
	verilator --lint-only -Wall --top-module $* --Mdir $(OUT)/lint/verilator-$* $(LINT_WAIVERS) $(ALONE_WAIVERS) -f $<

$(addprefix lint-slang-,$(ALONE)): lint-slang-%: rtl/%.f
	slang --quiet -Werror --top $* $(addprefix -f ,$(SLANG_WAIVERS)) -f $<

# ELABORATION
elab:
	@status=0; $(MAKE) --no-print-directory $(addprefix elab-,$(BUILDS) $(ALONE)) || status=$$?; $(call ended,$@); \
	exit $$status

# A build is read from its top, a unit alone from its own file list.
elab_files = $(if $(filter $(1),$(BUILDS)),rtl/$(TOP)_$(1).f,rtl/$(1).f)
elab_top   = $(if $(filter $(1),$(BUILDS)),$(TOP),$(1))

$(addprefix elab-,$(BUILDS) $(ALONE)): elab-%:
	@mkdir -p $(OUT)/elab
	@echo "elaborating $(call elab_top,$*) from $(call elab_files,$*) for synthesis"
	@status=0; $(ELAB_LINT) --top $(call elab_top,$*) -f $(call elab_files,$*) > $(OUT)/elab/$*.log 2>&1 \
	  || status=$$?; \
	if [ $$status -ne 0 ] || grep -Eq '$(ELAB_ERROR_REGEX)' $(OUT)/elab/$*.log; then \
	  cat $(OUT)/elab/$*.log; echo "elab-$*: failed (exit $$status), log in $(OUT)/elab/$*.log"; exit 1; \
	fi

# SIMULATION
# A runner takes a job server token for every process beyond its first, or serves JOBS slots itself without make -j.
test:
	@status=0; $(PYTHON) dv/run_tests.py --jobs $(JOBS) --timeout $(TIMEOUT) --build $(OUT)/tests $(T) || status=$$?; \
	$(call ended,$@); exit $$status

test-unit:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --timeout $(TIMEOUT) --build $(OUT)/tests unit

test-top:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --timeout $(TIMEOUT) --build $(OUT)/tests top

# The long measurements print one TARGET line each, gathered here after the runs.
targets:
	@rm -f $(OUT)/targets/*/*.log
	@status=0; $(PYTHON) dv/run_tests.py --jobs $(JOBS) --timeout $(TARGET_TIMEOUT) --build $(OUT)/targets \
	  --list targets.txt $(T) || status=$$?; \
	grep -h '^TARGET ' $(OUT)/targets/*/*.log || echo "no TARGET line in $(OUT)/targets"; \
	exit $$status

# MUTATION CHECK
# make mutants runs the rows of the units listed in dv/mutants/ci.txt, make mutants-all every row.
# MUTANT_FLAGS=--record writes the results into the table.
mutants:
	@status=0; $(PYTHON) dv/mutants/run.py --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --table $(MUTANT_TABLE) \
	  --out $(OUT)/mutants $(MUTANT_FLAGS) || status=$$?; $(call ended,$@); exit $$status

mutants-all:
	$(PYTHON) dv/mutants/run.py --all --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --table $(MUTANT_TABLE) \
	  --out $(OUT)/mutants $(MUTANT_FLAGS)

# The equivalence proofs take minutes a row, so make mutants leaves them out. They write to a folder of their own,
# because make -j runs them beside make mutants, which clears the folder of each row.
mutants-eqy:
	$(PYTHON) dv/mutants/run.py --all --prove --jobs $(JOBS) --timeout $(EQY_TIMEOUT) --table $(MUTANT_TABLE) \
	  --out $(OUT)/mutants-eqy

# FORMAL
# The proofs of the buffer path in the proof build are tasks of one SymbiYosys file, run by one sby side by side,
# and make formal runs the equivalence proofs of the mutation rows beside them. A task passes only on a full
# proof, a bounded proof to its stated depth or, for the cover task, every cover statement reached. A task named
# in FORMAL_KNOWN with its reason is reported as known and does not fail the target. A task missing from the file
# fails it.
# The k-induction task safety and the PDR tasks stay outside CI, because each runs to its limit of 600 seconds
# without closing. make formal-pdr runs them, and make formal-deep runs every task named *_deep.
FORMAL_DIR       := dv/formal
FORMAL_FILE      := gdk_bufpath.sby
FORMAL_TASKS     := safety_bounded nodrop order progress flag cover ecc
FORMAL_PDR_TASKS := safety safety_pdr safety_pdr_plain order_pdr progress_pdr nodrop_pdr
FORMAL_KNOWN     := $(FORMAL_DIR)/known.txt
FORMAL_OUT       := $(OUT)/formal

formal:
	@status=0; $(MAKE) --no-print-directory formal-proofs mutants-eqy || status=$$?; $(call ended,$@); exit $$status

formal-pdr:
	@$(MAKE) --no-print-directory formal-proofs FORMAL_TASKS="$(FORMAL_PDR_TASKS)" FORMAL_OUT=$(OUT)/formal-pdr

formal-deep:
	@test -f $(FORMAL_DIR)/$(FORMAL_FILE) || { echo "formal-deep: no file $(FORMAL_DIR)/$(FORMAL_FILE)" >&2; exit 1; }
	@tasks=$$(cd $(FORMAL_DIR) && sby --dumptasks $(FORMAL_FILE) | grep '_deep$$') || \
	  { echo "formal-deep: no task named *_deep in $(FORMAL_DIR)/$(FORMAL_FILE)" >&2; exit 1; }; \
	$(MAKE) --no-print-directory formal-proofs FORMAL_TASKS="$$(echo $$tasks)" FORMAL_OUT=$(OUT)/formal-deep

formal-check-tools:
	@for command in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla eqy; do \
	  command -v $$command > /dev/null || { echo "$$command is not installed" >&2; exit 1; }; \
	done

# Under make -j sby takes its processes from the job server and ignores -j.
formal-proofs: formal-check-tools
	@rm -rf $(FORMAL_OUT)
	@mkdir -p $(FORMAL_OUT)
	@defined=$$(cd $(FORMAL_DIR) && sby --dumptasks $(FORMAL_FILE)) || \
	  { echo "formal: no task list of $(FORMAL_DIR)/$(FORMAL_FILE)"; exit 1; }; \
	tasks=(); failed=0; \
	for task in $(FORMAL_TASKS); do \
	  if grep -qx "$$task" <<< "$$defined"; then tasks+=($$task); \
	  else echo "$$task: failed, no such task in $(FORMAL_DIR)/$(FORMAL_FILE)"; failed=1; fi; \
	done; \
	if (($${#tasks[@]})); then \
	  (cd $(FORMAL_DIR) && sby -f -j $(JOBS) --prefix $(abspath $(FORMAL_OUT))/task $(FORMAL_FILE) "$${tasks[@]}") \
	    > $(FORMAL_OUT)/sby.log 2>&1 || true; \
	else echo "formal: no task to run"; failed=1; fi; \
	for task in "$${tasks[@]}"; do \
	  log=$(FORMAL_OUT)/task_$$task/logfile.txt; \
	  [ -f $$log ] || log=$(FORMAL_OUT)/sby.log; \
	  result=$$(grep -ho 'DONE ([A-Z]*, rc=[0-9]*)' $$log 2> /dev/null | tail -1 || true); \
	  if [ "$$result" = "DONE (PASS, rc=0)" ]; then echo "$$task: pass"; \
	  elif grep -q "^$$task " $(FORMAL_KNOWN); then echo "$$task: known, $${result:-no result}"; \
	  else echo "$$task: failed, $${result:-no result}, log in $$log"; failed=1; fi; \
	done; exit $$failed

# COVERAGE
# Verilator runs every test of make test once more, because the simulator counts no line or branch coverage.
# The runner translates each file list once into {cache}, compiles it there with COV_COMPILE and gives every run
# its own data file. The translation is one job of the pool, and the compiling make takes as many jobs as the
# pool has free. Verilator would join the C++ of a one-job translation into a single file, which one compiler
# then spends most of the build on, so --output-groups 0 keeps the files apart. A model compiles at
# COVERAGE_OPT unless the tests.txt of its directory has an optimize line.
COVERAGE_OUT        := $(OUT)/coverage
COVERAGE_CONTROL    := dv/coverage/verilator.vlt
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_KNOWN      := dv/coverage/known_failures.txt
COVERAGE_POINTS     := dv/coverage/cover_points.txt
COVERAGE_LINE_MIN   := 90
COVERAGE_BRANCH_MIN := 90
COVERAGE_OPT        ?= -O1

COV_BUILD       := verilator --cc --exe --main --timing --assert --coverage-line --x-initial unique -Wno-fatal \
                   -j 1 --output-groups 0 --top-module {top} --Mdir {cache} -o sim $(COVERAGE_CONTROL) -f {filelist}
COV_COMPILE     := $(MAKE) -C {cache} -f V{top}.mk OPT_FAST={optimize} OPT_GLOBAL={optimize}
COV_OPTIMIZE    := $(COVERAGE_OPT)
COV_RUN         := {cache}/sim +verilator+seed+{seed} +verilator+coverage+file+{run}.dat
COV_RANDOM_INIT := +verilator+rand+reset+2
COV_ERROR_REGEX := %(Error|Fatal)
COV_RESULT      := {run}.dat
export COV_BUILD COV_COMPILE COV_RUN COV_RANDOM_INIT COV_ERROR_REGEX COV_RESULT COV_OPTIMIZE

# The report is written even when a run fails, and the target then fails after it.
coverage: check-coverage-tools
	@rm -rf $(COVERAGE_OUT)
	@status=0; $(PYTHON) dv/run_tests.py --simulator COV --jobs $(JOBS) --timeout $(COVERAGE_TIMEOUT) \
	  --build $(COVERAGE_OUT) --known dv/known_failures.txt --known $(COVERAGE_KNOWN) $(T) || status=$$?; \
	shopt -s nullglob; data=($(COVERAGE_OUT)/*/*.dat); \
	if [ $${#data[@]} -eq 0 ]; then \
	  echo "coverage: no coverage data in $(COVERAGE_OUT)" >&2; status=1; $(call ended,$@); exit 1; \
	fi; \
	verilator_coverage --write $(COVERAGE_OUT)/merged.dat --write-info $(COVERAGE_OUT)/merged.info "$${data[@]}"; \
	$(PYTHON) dv/coverage/report.py --info $(COVERAGE_OUT)/merged.info --runs $(COVERAGE_OUT) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --points $(COVERAGE_POINTS) --readme README.rst \
	  --filelist rtl/$(TOP)_default.f $(addprefix --filelist rtl/,$(addsuffix .f,$(ALONE))) \
	  --line-limit $(COVERAGE_LINE_MIN) --branch-limit $(COVERAGE_BRANCH_MIN) \
	  --output $(COVERAGE_OUT)/report.txt || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage: failed, see the runs above and $(COVERAGE_OUT)/report.txt" >&2; fi; \
	$(call ended,$@); exit $$status

check-coverage-tools:
	@for command in verilator verilator_coverage $(PYTHON); do \
	  command -v $$command > /dev/null || { echo "$$command is not installed" >&2; exit 1; }; \
	done

# SYNTHESIS
# make synth is the default build, make synth-minimal the build without the optional modes. The summary of a
# build also gives the worst path into each group of SYNTH_ENDPOINTS, here the buffer's packet counts, head
# pointers and stored and free counts, which end the formatter's read-request loop, and the allocator's
# occupancy. A build must show a recovery path from the reset synchronizer.
SYNTH_ENDPOINTS := u_buffer.packets*;u_buffer.head_*;u_buffer.stored*;u_buffer.room*;u_alloc.occupancy*

synth: synth-default

$(addprefix synth-,$(BUILDS)): synth-%: rtl/$(TOP)_%.f $(SDC)
	@rm -rf $(OUT)/synth-$*
	@mkdir -p $(OUT)/synth-$*
	@echo "synthesizing the $* build at the slow corner, log in $(OUT)/synth-$*/synth.log"
	@status=0; SYNTH_ENDPOINTS='$(SYNTH_ENDPOINTS)' $(SYNTH) $< $(TOP) $(SDC) $(OUT)/synth-$* $(SYNTH_THREADS) \
	  $(SLOW_LIB) $(TECH_LEF) $(CELL_LEF) > $(OUT)/synth-$*/synth.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ]; then tail -40 $(OUT)/synth-$*/synth.log; echo "synth-$*: failed (exit $$status)"; exit 1; fi
	SYNTH_ENDPOINTS='$(SYNTH_ENDPOINTS)' SYNTH_RECOVERY=required $(SYNTH_SUMMARY) $(OUT)/synth-$* $(OUT)/synth-$*/synth.log

# RESET RELEASE
# Synthesis times recovery at the slow corner only and removal nowhere. make reset-timing builds the reset tree
# of each synthesized build, with every other net held as it is, and times recovery and removal of the
# synchronized reset at both corners. Nothing is placed, so every wire has zero delay.
RESET_TIMING_OUT     := $(OUT)/reset-timing
RESET_TIMING_THREADS ?= 4

.PHONY: reset-timing $(addprefix reset-timing-,$(BUILDS))

reset-timing: $(addprefix reset-timing-,$(BUILDS))

$(addprefix reset-timing-,$(BUILDS)): reset-timing-%: syn/reset_timing.tcl $(SDC)
	@test -s $(OUT)/synth-$*/$(TOP).v || { echo "$@: no netlist $(OUT)/synth-$*/$(TOP).v, make synth-$* writes it" >&2; exit 1; }
	@rm -rf $(RESET_TIMING_OUT)/$*
	@mkdir -p $(RESET_TIMING_OUT)/$*
	@echo "timing the reset release of the $* build, log in $(RESET_TIMING_OUT)/$*/reset_timing.log"
	@status=0; NETLIST=$(OUT)/synth-$*/$(TOP).v DESIGN_NAME=$(TOP) REPORTS_DIR=$(RESET_TIMING_OUT)/$* \
	  SLOW_LIB=$(SLOW_LIB) FAST_LIB=$(FAST_LIB) TECH_LEF=$(TECH_LEF) CELL_LEF=$(CELL_LEF) \
	  openroad -no_init -threads $(RESET_TIMING_THREADS) -exit syn/reset_timing.tcl \
	  > $(RESET_TIMING_OUT)/$*/reset_timing.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || ! grep -q '^RESET TIMING PASSED' $(RESET_TIMING_OUT)/$*/reset_timing.log; then \
	  tail -20 $(RESET_TIMING_OUT)/$*/reset_timing.log; echo "$@: failed (exit $$status)"; exit 1; \
	fi
	@cat $(RESET_TIMING_OUT)/$*/reset_timing.rpt

# One unit alone, from a file list of its RTL: make synth-unit UNIT=gdk_alloc UNIT_FILES=path.f
synth-unit: $(SDC)
	@test -n "$(UNIT)" -a -f "$(UNIT_FILES)" || { echo "synth-unit: set UNIT and UNIT_FILES" >&2; exit 1; }
	@rm -rf $(OUT)/synth-$(UNIT)
	@mkdir -p $(OUT)/synth-$(UNIT)
	@status=0; $(SYNTH) $(UNIT_FILES) $(UNIT) $(SDC) $(OUT)/synth-$(UNIT) $(SYNTH_THREADS) $(SLOW_LIB) $(TECH_LEF) \
	  $(CELL_LEF) > $(OUT)/synth-$(UNIT)/synth.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ]; then tail -40 $(OUT)/synth-$(UNIT)/synth.log; echo "synth-unit: failed (exit $$status)"; exit 1; fi
	$(SYNTH_SUMMARY) $(OUT)/synth-$(UNIT) $(OUT)/synth-$(UNIT)/synth.log

# LAYOUT
# Each unit is synthesized alone and laid out by the stock flow from one config and one SDC.
# make pnr lays out every unit of syn/layout/units.txt and prints the table, make pnr-<unit> one unit.
FLOW_HOME      ?= /opt/orfs/flow
LAYOUT         := syn/layout
LAYOUT_UNITS   := $(shell awk 'NF && $$1 !~ /^\#/ {print $$1}' $(LAYOUT)/units.txt)
LAYOUT_THREADS ?= $(SYNTH_THREADS)
LAYOUT_TIMEOUT ?= 5400
LAYOUT_OUT     := $(OUT)/pnr

include $(LAYOUT)/units.mk

unit_top   = $(word 2,$(shell awk '$$1 == "$(1)"' $(LAYOUT)/units.txt))
unit_files = $(word 3,$(shell awk '$$1 == "$(1)"' $(LAYOUT)/units.txt))

.PHONY: $(addprefix pnr-,$(LAYOUT_UNITS))

# With make -j N, N units are laid out at once.
# After the layouts come the proofs and tests of the routed netlists, then the reset release and the top-level
# netlist tests of the full default and minimal builds, which make synth and make synth-minimal write.
pnr:
	@status=0; $(MAKE) --no-print-directory -k $(addprefix pnr-,$(LAYOUT_UNITS)) || status=1; \
	$(LAYOUT_TABLE) $(LAYOUT_OUT) $(LAYOUT_UNITS) || status=1; \
	$(MAKE) --no-print-directory -k pnr-equivalence tmr-check-routed tmr-gate-routed || status=1; \
	$(MAKE) --no-print-directory -k synth synth-minimal || status=1; \
	$(MAKE) --no-print-directory -k reset-timing || status=1; \
	$(MAKE) --no-print-directory -k gate-top gate-modes gate-reset gate-ecc gate-xstart gate-compare gate-top-minimal gate-modes-minimal gate-xstart-minimal || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: FAIL"; else echo "pnr: every unit laid out, proved and tested"; fi; exit $$status

$(addprefix pnr-,$(LAYOUT_UNITS)): pnr-%: $(LAYOUT)/units.txt $(LAYOUT)/config.mk $(LAYOUT)/units.mk $(LAYOUT)/constraints.sdc
	@rm -rf $(LAYOUT_OUT)/$*
	@mkdir -p $(LAYOUT_OUT)/$*/synth
	@echo "synthesizing $(call unit_top,$*) for layout, log in $(LAYOUT_OUT)/$*/synth.log"
	@status=0; $(call unit_sdc_env,$*) $(SYNTH) $(call unit_files,$*) $(call unit_top,$*) $(LAYOUT)/constraints.sdc \
	  $(LAYOUT_OUT)/$*/synth $(LAYOUT_THREADS) $(SLOW_LIB) $(TECH_LEF) $(CELL_LEF) $(LAYOUT_OUT)/$*/stages \
	  > $(LAYOUT_OUT)/$*/synth.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || [ ! -s $(LAYOUT_OUT)/$*/synth/$(call unit_top,$*).v ]; then \
	  tail -20 $(LAYOUT_OUT)/$*/synth.log; echo "pnr-$*: synthesis failed (exit $$status)"; exit 1; \
	fi
	@cp $(LAYOUT_OUT)/$*/synth/$(call unit_top,$*).v $(LAYOUT_OUT)/$*/synth.v
	@echo "laying out $*, log in $(LAYOUT_OUT)/$*/flow.log"
	@results=$(abspath $(LAYOUT_OUT))/$*/flow/results/ihp-sg13g2/$*/base; mkdir -p $$results; \
	cp $(LAYOUT_OUT)/$*/synth.v $$results/1_2_yosys.v; cp $(LAYOUT)/constraints.sdc $$results/1_2_yosys.sdc; \
	status=0; timeout $(LAYOUT_TIMEOUT) $(MAKE) --no-print-directory -j1 -S -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(LAYOUT)/config.mk \
	  WORK_HOME=$(abspath $(LAYOUT_OUT))/$*/flow UNIT=$* UNIT_TOP=$(call unit_top,$*) \
	  UNIT_NETLIST=$(abspath $(LAYOUT_OUT))/$*/synth.v OPENROAD_EXE=$(LAYOUT_ROUTER) NUM_CORES=$(LAYOUT_THREADS) \
	  -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish > $(LAYOUT_OUT)/$*/flow.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || [ ! -s $$results/6_final.v ]; then \
	  tail -30 $(LAYOUT_OUT)/$*/flow.log; echo "pnr-$*: layout failed (exit $$status)"; exit 1; \
	fi; \
	cp $$results/6_final.v $(LAYOUT_OUT)/$*/final.v
	@cp -r $(LAYOUT_OUT)/$*/flow/reports/ihp-sg13g2/$*/base $(LAYOUT_OUT)/$*/reports
	@cp -r $(LAYOUT_OUT)/$*/flow/logs/ihp-sg13g2/$*/base $(LAYOUT_OUT)/$*/logs
	$(LAYOUT_TABLE) $(LAYOUT_OUT) $*

# HOUSEKEEPING
check-tools:
	@for command in $(firstword $(SIM)) $(firstword $(ELAB_LINT)) verilator verilator_coverage slang $(PYTHON); do \
	  command -v $$command > /dev/null || { echo "$$command is not installed" >&2; exit 1; }; \
	done

versions:
	@$(TOOL_VERSIONS); verilator --version; slang --version; verible-verilog-format --version | head -1

clean:
	rm -rf $(OUT)

# REGISTER FILE TRIPLICATION
-include tools/tmr.mk

# NETLIST TESTS AND EQUIVALENCE
include tools/netlist.mk
