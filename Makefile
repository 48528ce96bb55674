# Azmidi-D2D build and check targets

SHELL := /bin/bash
JOBS ?= $(shell nproc)
BUILD := build
export TMPDIR ?= /tmp

RTL_INC := -Irtl/include
BUILDS := d2d

.PHONY: all ci lint elab test model targets clean

all: lint elab test

lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint $$b: verilator"; \
	  verilator --lint-only -Wall $(RTL_INC) -f rtl/$$b.f --top-module azd_$${b}_top; \
	  echo "lint $$b: slang"; \
	  slang -q $(RTL_INC) -f rtl/$$b.f --top azd_$${b}_top; \
	  echo "lint $$b: iverilog -g2005"; \
	  mkdir -p $(BUILD)/lint; \
	  iverilog -g2005 $(RTL_INC) -c rtl/$$b.f -s azd_$${b}_top -o $(BUILD)/lint/$$b.vvp; \
	done; echo "lint passed"

elab:
	@set -e; mkdir -p $(BUILD)/elab; for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  yosys -q -l $(BUILD)/elab/$$b.log -p "read_slang $(RTL_INC) -F rtl/$$b.f --top azd_$${b}_top; \
	    hierarchy -check -top azd_$${b}_top; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert"; \
	done; echo "elab passed"

test:
	@python3 scripts/run_tests.py --jobs $(JOBS)

model:
	@$(MAKE) -C model

clean:
	rm -rf $(BUILD)

# the continuous-integration set, as named in the README
ci: lint elab test
