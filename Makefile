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

# every listed test under Verilator, COV_JOBS at a time (all cores unless set), line and branch
# coverage of the RTL and the cover points
coverage:
	python3 dv/coverage/run.py $(BUILD)/coverage $(SEED)

# one test or a comma-separated list under Verilator, from the same build as coverage
test-verilator:
	@test -n "$(TEST)" || { echo "test-verilator needs TEST=name"; exit 1; }
	python3 dv/coverage/run.py $(BUILD)/coverage $(SEED) $(TEST)

clean:
	rm -rf $(BUILD)

# proofs: every dv/formal/*.sby must end in PASS; a failure, an error or a time-out fails the target
FORMAL_PROOFS ?= $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS ?= 4

.PHONY: formal

formal:
	@command -v sby > /dev/null || { echo "formal: sby not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/formal
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} sh -c '\
	  start=$$(date +%s); \
	  (cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(BUILD))/formal/{} {}.sby) \
	    > $(BUILD)/formal/{}.log 2>&1; \
	  status=$$(tail -1 $(BUILD)/formal/{}.log | grep -o "DONE ([A-Z]*" | cut -d"(" -f2); \
	  echo "formal {}: $${status:-NO RESULT} in $$(( $$(date +%s) - start )) s"' \
	  | tee $(BUILD)/formal/summary.txt
	@passed=$$(grep -c ': PASS in' $(BUILD)/formal/summary.txt); \
	total=$$(echo $(FORMAL_PROOFS) | wc -w); \
	echo "formal: $$passed of $$total proofs passed"; \
	[ "$$passed" -eq "$$total" ]
