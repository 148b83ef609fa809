# Commands of the team's simulator and synthesis tool. The Makefile includes this file.

ELAB_TOP ?= bmcr_top

.PHONY: test elab

test:
	tools/run_tests.sh $(BUILD) $(SEED) $(TEST)

elab:
	mkdir -p $(BUILD)/elab
	gatesyn lint --top $(ELAB_TOP) --rules chip --no-latches -f rtl/bmcr.f > $(BUILD)/elab/lint.log 2>&1; \
	  rc=$$?; cat $(BUILD)/elab/lint.log; exit $$rc

# synthesis at the slow corner; the macro models serve the multiplier count only
SYNTH_TOP ?= bmcr_top
SYNTH_SOURCES ?= rtl/bmcr.f rtl/asap7/bmcr_asap7_ram.sv rtl/asap7/bmcr_asap7_clock_gate.sv
SYNTH_MACRO_MODELS ?= rtl/asap7/bmcr_fakeram_stubs.sv,rtl/asap7/bmcr_asap7_cell_stubs.sv
SYNTH_DEFINES ?= BMCR_ASAP7,BMCR_ASAP7_CLOCK_GATE
SYNTH_SDC ?= syn/bmcr.sdc
SYNTH_THREADS ?= 2

.PHONY: synth

synth:
	tools/synth.sh $(BUILD)/synth $(SYNTH_TOP) $(SYNTH_SDC) $(SYNTH_THREADS) "$(SYNTH_DEFINES)" \
	  "$(SYNTH_MACRO_MODELS)" $(SYNTH_SOURCES)

# mutants: the rows of the mutant table marked as in CI, or MUTANTS=all, or row ids
MUTANTS ?= ci

.PHONY: mutants

mutants:
	tools/run_mutants.sh $(BUILD)/mutants $(MUTANTS)

# layout of the synthesized netlist under the OpenROAD flow scripts
PNR_CONFIG ?= syn/config.mk
PNR_FIGURES ?= syn/layout_figures.tcl
PNR_NETLIST ?= $(BUILD)/synth/$(SYNTH_TOP).v
PNR_CORES ?= 4

.PHONY: pnr pnr-report

pnr: synth
	tools/pnr.sh $(BUILD)/pnr $(PNR_CONFIG) $(PNR_FIGURES) $(PNR_NETLIST) $(PNR_CORES)

pnr-report:
	tools/pnr_report.sh $(BUILD)/pnr $(PNR_FIGURES) $(dir $(PNR_NETLIST))cells.txt

# sign-off of an existing layout (make pnr first): equivalence of the synthesized and routed
# netlists with the RTL, and gate-level runs of the netlists named in GATE_NETLISTS
EQUIV_THREADS ?= 2
EQUIV_BUDGET ?= 1800
GATE_NETLISTS ?= synthesized routed
GATE_NETLIST_synthesized = $(BUILD)/synth/$(SYNTH_TOP).v
GATE_NETLIST_routed = $(BUILD)/pnr/results/asap7/$(SYNTH_TOP)/base/6_final.v

.PHONY: equiv gate-bringup gate-reset-x

equiv:
	tools/equiv.sh $(BUILD)/equiv $(BUILD)/synth $(BUILD)/pnr $(SYNTH_TOP) "$(SYNTH_DEFINES)" \
	  $(EQUIV_THREADS) $(EQUIV_BUDGET) $(SYNTH_SOURCES)

gate-bringup gate-reset-x:
	@status=0; \
	for netlist in $(GATE_NETLISTS); do \
	  case $$netlist in \
	    synthesized) file=$(GATE_NETLIST_synthesized) ;; \
	    routed) file=$(GATE_NETLIST_routed) ;; \
	    *) echo "$@: no netlist named $$netlist" >&2; exit 1 ;; \
	  esac; \
	  tools/gate_sim.sh $(BUILD)/gate $$netlist $$file $(SEED) \
	    $(if $(filter gate-bringup,$@),bringup,reset_x) || status=1; \
	done; \
	exit $$status
