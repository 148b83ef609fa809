SEED ?= 1
TEST ?=
BUILD ?= build

VERILATOR_LINT = verilator --lint-only -Wall --timing -Irtl rtl/bmcr_lint.vlt

.PHONY: all lint lint-verilator lint-slang header-test clean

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

clean:
	rm -rf $(BUILD)

# proofs: every dv/formal/*.sby must end in PASS; a failure, an error or a time-out fails the target
FORMAL_PROOFS ?= $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_TIMEOUT ?= 1200

.PHONY: formal

formal:
	@command -v sby > /dev/null || { echo "formal: sby not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/formal
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  start=$$(date +%s); \
	  (cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(BUILD))/formal/$$proof $$proof.sby) \
	    > $(BUILD)/formal/$$proof.log 2>&1; \
	  status=$$(tail -1 $(BUILD)/formal/$$proof.log | grep -o 'DONE ([A-Z]*' | cut -d'(' -f2); \
	  echo "formal $$proof: $${status:-NO RESULT} in $$(( $$(date +%s) - start )) s"; \
	  [ "$$status" = PASS ] || failed=$$((failed + 1)); \
	done; \
	[ $$failed -eq 0 ] || { echo "formal: $$failed proofs did not pass" >&2; exit 1; }
