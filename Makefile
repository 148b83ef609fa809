SEED ?= 1
TEST ?=
BUILD ?= build

VERILATOR_LINT = verilator --lint-only -Wall --timing -Irtl rtl/bmcr_lint.vlt

.PHONY: all lint lint-verilator lint-slang header-test coverage test-verilator clean

all: lint test elab

include tools/tools.mk

lint: lint-verilator lint-slang header-test

lint-verilator:
	$(VERILATOR_LINT) --top-module bmcr_top -f rtl/bmcr.f

lint-slang:
	slang --top bmcr_top -f rtl/bmcr.f

header-test:
	mkdir -p $(BUILD)/sw
	cc -O2 -Wall -Werror -Isw -o $(BUILD)/sw/test_bmcr_regs sw/test_bmcr_regs.c
	$(BUILD)/sw/test_bmcr_regs

# every listed test under Verilator, line and branch coverage of the RTL and the cover points
coverage:
	dv/coverage/run.sh $(BUILD)/coverage $(SEED)

# one test under Verilator, from the same build as coverage
test-verilator:
	@test -n "$(TEST)" || { echo "test-verilator needs TEST=name"; exit 1; }
	dv/coverage/run.sh $(BUILD)/coverage $(SEED) $(TEST)

clean:
	rm -rf $(BUILD)
