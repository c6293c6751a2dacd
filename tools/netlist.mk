# NETLIST SIGN-OFF
# The Makefile's settings win where it sets them, the defaults below let this file run alone.
SIM             ?= poppy sim
SIM_RUN         ?= $(SIM) --threads 1 --cache {cache} -f {filelist} --top {top} --seed {seed}
SIM_ERROR_REGEX ?= ^(ERROR|FATAL):|^[^ ]+:[0-9]+: error:|^poppy: error
PDK_ROOT        ?= /opt/pdk
OUT             ?= build
TOP             ?= gdk_conc
SLOW_LIB        ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
CELL_MODELS     ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
                   $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v

GATE_NETLIST         ?= $(OUT)/synth-default/$(TOP).v
GATE_MINIMAL_NETLIST ?= $(OUT)/synth-minimal/$(TOP).v
GATE_BUILD           ?= $(OUT)/gate
GATE_TEST            ?= profiles
GATE_CROSSINGS       ?= 200
GATE_SEED            ?= 2
GATE_MODES_TEST      ?= mode_each
GATE_MODES_CROSSINGS ?= 600
GATE_MODES_SEED      ?= 71
GATE_RESET_TEST      ?= reset_chip
GATE_RESET_CROSSINGS ?= 200
GATE_RESET_SEED      ?= 18
GATE_ECC_TEST        ?= ecc_counters
GATE_ECC_SEED        ?= 175
GATE_ECC_ARGS        ?= +LANES=1 +ENABLE=1
GATE_MINIMAL_TEST    ?= mode_minimal
GATE_MINIMAL_SEED    ?= 88
GATE_COMPARE_TEST    ?= mode_buffer_reset
GATE_COMPARE_SEED    ?= 92
GATE_COMPARE_ARGS    ?=
GATE_THREADS         ?= 2

EQ_UNITS_FILE ?= syn/layout/units.txt
EQ_UNITS      ?=
EQ_PNR        ?= $(OUT)/pnr
EQ_BUILD      ?= $(OUT)/eqcheck
EQ_BUDGET     ?= 3600
EQ_THREADS    ?= 2

.PHONY: gate-top gate-xstart gate-modes gate-reset gate-ecc gate-compare gate-top-minimal gate-modes-minimal gate-xstart-minimal
.PHONY: pnr-equivalence pnr-equivalence-synth

# TOP-LEVEL NETLIST
# run_sim: name, what runs, command. The command writes its log into a folder of its own, and the run passes
# only with exit 0, no error message and a TEST PASSED line.
define run_sim
	@rm -rf $(GATE_BUILD)/$(1)
	@mkdir -p $(GATE_BUILD)/$(1)
	@echo "$(1): $(2), log in $(GATE_BUILD)/$(1)/sim.log"
	@start=$$(date +%s); status=0; \
	$(3) > $(GATE_BUILD)/$(1)/sim.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || grep -Eq '$(SIM_ERROR_REGEX)' $(GATE_BUILD)/$(1)/sim.log \
	  || ! grep -q '^TEST PASSED' $(GATE_BUILD)/$(1)/sim.log; then \
	  grep -E -m 10 -A 1 '$(SIM_ERROR_REGEX)' $(GATE_BUILD)/$(1)/sim.log || tail -n 20 $(GATE_BUILD)/$(1)/sim.log; \
	  echo "$(1): FAIL (exit $$status)"; exit 1; \
	fi; \
	echo "$(1): $$(grep -m 1 '^TEST PASSED' $(GATE_BUILD)/$(1)/sim.log) in $$(( $$(date +%s) - start )) s"
endef

# run_gate: name, netlist, file list, top, seed, plusargs. The netlist runs in four states from x with the
# cell models.
define run_gate
	@test -s $(2) || { echo "$(1): FAIL, no netlist $(2), make synth or make synth-minimal writes it" >&2; exit 1; }
	$(call run_sim,$(1),$(4) $(6) on $(2),$(SIM) --threads 1 --build-threads $(GATE_THREADS) \
	  --cache $(GATE_BUILD)/$(1)/cache -f $(3) $(2) $(CELL_MODELS) -nospecify --timescale 1ns/1ps --top $(4) \
	  --seed $(5) $(6))
endef

# run_rtl: name, file list, top, seed, plusargs. The RTL runs with the command line of make test.
define run_rtl
	$(call run_sim,$(1),$(3) $(5) on the RTL,$(subst {cache},$(GATE_BUILD)/$(1)/cache,$(subst {filelist},$(2),$(subst \
	  {top},$(3),$(subst {seed},$(4),$(SIM_RUN))))) $(5))
endef

# DEFAULT BUILD
gate-top:
	$(call run_gate,gate-top,$(GATE_NETLIST),dv/gate/tb_top_netlist.f,tb_top,$(GATE_SEED),+TEST=$(GATE_TEST) +CROSSINGS=$(GATE_CROSSINGS))

gate-xstart:
	$(call run_gate,gate-xstart,$(GATE_NETLIST),dv/gate/xstart.f,tb_gdk_xstart,$(GATE_SEED),)

gate-modes:
	$(call run_gate,gate-modes,$(GATE_NETLIST),dv/gate/tb_top_netlist.f,tb_top,$(GATE_MODES_SEED),+TEST=$(GATE_MODES_TEST) +CROSSINGS=$(GATE_MODES_CROSSINGS))

gate-reset:
	$(call run_gate,gate-reset,$(GATE_NETLIST),dv/gate/tb_top_netlist.f,tb_top,$(GATE_RESET_SEED),+TEST=$(GATE_RESET_TEST) +CROSSINGS=$(GATE_RESET_CROSSINGS))

# Single and double errors injected into buffer words at one lane, corrected, passed on and counted
gate-ecc:
	$(call run_gate,gate-ecc,$(GATE_NETLIST),dv/gate/tb_top_netlist.f,tb_top,$(GATE_ECC_SEED),+TEST=$(GATE_ECC_TEST) $(GATE_ECC_ARGS))

# The RTL and the netlist run the same test and seed, and each writes the output rows and packet
# decisions that the testbench sees. The two records must be identical.
gate-compare:
	@test -s $(GATE_NETLIST) || { echo "$@: FAIL, no netlist $(GATE_NETLIST), make synth writes it" >&2; exit 1; }
	$(call run_rtl,$@/rtl,dv/top/tb_top_default.f,tb_top,$(GATE_COMPARE_SEED),$(strip +TEST=$(GATE_COMPARE_TEST) $(GATE_COMPARE_ARGS) +RECORD=$(GATE_BUILD)/$@/rtl/record.txt))
	$(call run_gate,$@/netlist,$(GATE_NETLIST),dv/gate/tb_top_netlist.f,tb_top,$(GATE_COMPARE_SEED),$(strip +TEST=$(GATE_COMPARE_TEST) $(GATE_COMPARE_ARGS) +RECORD=$(GATE_BUILD)/$@/netlist/record.txt))
	@for run in rtl netlist; do \
	  test -s $(GATE_BUILD)/$@/$$run/record.txt || { echo "$@: FAIL, the $$run run wrote no record"; exit 1; }; \
	  echo "$@: $$run $$(grep -m 1 '^full=' $(GATE_BUILD)/$@/$$run/sim.log)"; \
	done
	@if ! cmp -s $(GATE_BUILD)/$@/rtl/record.txt $(GATE_BUILD)/$@/netlist/record.txt; then \
	  diff $(GATE_BUILD)/$@/rtl/record.txt $(GATE_BUILD)/$@/netlist/record.txt | head -n 20 || true; \
	  echo "$@: FAIL, the records of the RTL and the netlist differ"; exit 1; \
	fi
	@echo "$@: PASS, $$(grep -c '^row' $(GATE_BUILD)/$@/rtl/record.txt) rows and $$(grep -c '^packet' $(GATE_BUILD)/$@/rtl/record.txt) decisions identical"

# MINIMAL BUILD
gate-top-minimal:
	$(call run_gate,gate-top-minimal,$(GATE_MINIMAL_NETLIST),dv/gate/tb_top_netlist_minimal.f,tb_top,$(GATE_SEED),+TEST=$(GATE_TEST) +CROSSINGS=$(GATE_CROSSINGS))

gate-modes-minimal:
	$(call run_gate,gate-modes-minimal,$(GATE_MINIMAL_NETLIST),dv/gate/tb_top_netlist_minimal.f,tb_top,$(GATE_MINIMAL_SEED),+TEST=$(GATE_MINIMAL_TEST))

gate-xstart-minimal:
	$(call run_gate,gate-xstart-minimal,$(GATE_MINIMAL_NETLIST),dv/gate/xstart.f,tb_gdk_xstart,$(GATE_SEED),)

# EQUIVALENCE OF THE LAID-OUT UNITS
# Each line of the unit list names a unit, its top module and its file list. pnr-equivalence proves the routed
# netlist of every unit, pnr-equivalence-synth the synthesized one. EQ_UNITS picks some units by name.
# A routed netlist is proved through the synthesized netlist of its unit.
pnr-equivalence: EQ_NETLIST = final
pnr-equivalence: EQ_THROUGH = synth
pnr-equivalence-synth: EQ_NETLIST = synth
pnr-equivalence-synth: EQ_THROUGH =

pnr-equivalence pnr-equivalence-synth:
	@test -s $(EQ_UNITS_FILE) || { echo "$@: no unit list $(EQ_UNITS_FILE)" >&2; exit 1; }
	@mkdir -p $(EQ_BUILD)
	@rm -f $(EQ_BUILD)/$(EQ_NETLIST).txt
	@status=0; count=0; \
	while read -r unit top files rest; do \
	  case "$$unit" in ''|\#*) continue ;; esac; \
	  if [ -n "$(EQ_UNITS)" ]; then case " $(EQ_UNITS) " in *" $$unit "*) ;; *) continue ;; esac; fi; \
	  count=$$((count + 1)); \
	  tools/eqcheck_unit.sh $$unit $$top $$files $(EQ_PNR)/$$unit/$(EQ_NETLIST).v $(EQ_PNR)/$$unit/stages \
	    $(EQ_BUILD)/$$unit-$(EQ_NETLIST) $(SLOW_LIB) $(EQ_BUDGET) $(EQ_THREADS) \
	    $(if $(EQ_THROUGH),$(EQ_PNR)/$$unit/$(EQ_THROUGH).v) < /dev/null \
	    > $(EQ_BUILD)/$$unit-$(EQ_NETLIST).out 2>&1 || status=1; \
	  grep '^EQCHECK' $(EQ_BUILD)/$$unit-$(EQ_NETLIST).out >> $(EQ_BUILD)/$(EQ_NETLIST).txt \
	    || { echo "EQCHECK $$unit $(EQ_NETLIST).v: FAIL, no result" >> $(EQ_BUILD)/$(EQ_NETLIST).txt; status=1; }; \
	  tail -n 1 $(EQ_BUILD)/$(EQ_NETLIST).txt; \
	done < $(EQ_UNITS_FILE); \
	if [ $$count -eq 0 ]; then echo "$@: no unit to prove" >&2; exit 1; fi; \
	echo "$@: $$(grep -c ': PASS' $(EQ_BUILD)/$(EQ_NETLIST).txt) of $$count units proved"; exit $$status
