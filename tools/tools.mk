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
