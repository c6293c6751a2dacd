# TRIPLICATION
# The Makefile's settings win where it sets them, the defaults below let this file run alone.
SYNTH    ?= gatesyn tools/synth.tcl
SIM      ?= poppy sim
PDK_ROOT ?= /opt/pdk
SLOW_LIB ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
TECH_LEF ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lef/sg13g2_tech.lef
CELL_LEF ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef
SDC      ?= syn/constraints.sdc
NPROC    ?= $(shell nproc 2>/dev/null || echo 1)

TMR_BUILD       ?= $(or $(OUT),build)/tmr
TMR_TOP         := gdk_regfile
TMR_RTL         := rtl/gdk_pkg.sv rtl/gdk_tmr_copy.sv rtl/gdk_tmr_reg.sv rtl/gdk_regfile_status.sv rtl/gdk_regfile_ae.sv \
                   rtl/gdk_regfile.sv
TMR_NETLIST      = $(TMR_BUILD)/$(TMR_TOP).v
TMR_BITS        ?= 9985
TMR_CELL_MODELS ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
                   $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v
TMR_SEED        ?= 1
TMR_UNIT        ?= regfile
TMR_ROUTED      ?= $(or $(OUT),build)/pnr/$(TMR_UNIT)/final.v
# Layout builds the gains and thresholds of one module (GDK_MODULES=1), so 85 + 252 + 48 x 34 + 4752 bits.
TMR_ROUTED_BITS ?= 6721

.PHONY: tmr-check tmr-gate tmr-check-routed tmr-gate-routed

# REGISTER FILE NETLIST
# Synthesis keeps the copy wrappers as modules, and the gate-level testbench forces their q ports by name.
$(TMR_BUILD)/$(TMR_TOP).f: $(TMR_RTL)
	@mkdir -p $(@D)
	@printf '%s\n' $(TMR_RTL) > $@

$(TMR_NETLIST): $(TMR_BUILD)/$(TMR_TOP).f $(TMR_RTL) $(SDC) tools/synth.tcl
	@echo "synthesizing $(TMR_TOP) at the slow corner, log in $(TMR_BUILD)/synth.log"
	@status=0; $(SYNTH) $< $(TMR_TOP) $(SDC) $(TMR_BUILD) $(NPROC) $(SLOW_LIB) $(TECH_LEF) $(CELL_LEF) \
	  > $(TMR_BUILD)/synth.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || [ ! -s $@ ]; then \
	  tail -n 20 $(TMR_BUILD)/synth.log; echo "synthesis of $(TMR_TOP) failed (exit $$status)"; rm -f $@; exit 1; \
	fi

# COPY COUNT
# tmr_check: netlist, log, bits. Yosys reads the netlist with the cell library and counts the copy flops.
define tmr_check
	@test -s $(1) || { echo "no netlist $(1)" >&2; exit 1; }
	@mkdir -p $(dir $(2))
	@status=0; yosys -q -p "tcl syn/tmr_check.tcl $(1) $(TMR_TOP) $(SLOW_LIB) $(3)" > $(2) 2>&1 || status=$$?; \
	cat $(2); \
	if [ $$status -ne 0 ] || ! grep -q '^TMR CHECK PASSED' $(2); then echo "copy count failed (exit $$status)"; exit 1; fi
endef

tmr-check: $(TMR_NETLIST)
	$(call tmr_check,$<,$(TMR_BUILD)/tmr_check.log,$(TMR_BITS))

tmr-check-routed:
	$(call tmr_check,$(TMR_ROUTED),$(TMR_BUILD)/routed/tmr_check.log,$(TMR_ROUTED_BITS))

# GATE-LEVEL UPSETS
# tmr_gate: netlist, build folder, options. A routed netlist is flat, and its testbench forces flops.
define tmr_gate
	@test -s $(1) || { echo "no netlist $(1)" >&2; exit 1; }
	@rm -rf $(2)/sim_cache
	@mkdir -p $(2)
	@echo "forcing upsets in $(1), log in $(2)/tmr_gate.log"
	@status=0; $(SIM) --threads 1 --build-threads 2 -f dv/gate/tmr_gate.f $(3) $(1) $(TMR_CELL_MODELS) -nospecify --timescale 1ns/1ps \
	  --cache $(2)/sim_cache --top tb_gdk_tmr_gate --seed $(TMR_SEED) > $(2)/tmr_gate.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || ! grep -q '^TEST PASSED' $(2)/tmr_gate.log; then \
	  tail -n 20 $(2)/tmr_gate.log; echo "tmr-gate failed (exit $$status)"; exit 1; \
	fi; \
	tail -n 1 $(2)/tmr_gate.log
endef

tmr-gate: $(TMR_NETLIST)
	$(call tmr_gate,$<,$(TMR_BUILD),)

tmr-gate-routed:
	$(call tmr_gate,$(TMR_ROUTED),$(TMR_BUILD)/routed,+define+GDK_FLAT_NETLIST)
