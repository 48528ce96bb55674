# Azmidi-D2D build and check targets

SHELL := /bin/bash
JOBS ?= $(shell nproc)
BUILD := build
export TMPDIR ?= /tmp

RTL_INC := -Irtl/include
BUILDS := d2d c2c

.PHONY: all ci lint elab test mutants model clean soak coverage formal

all: lint elab test

# -Wno-UNUSEDPARAM: the shared include files declare constants that a module may not use
lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint $$b: verilator"; \
	  verilator --lint-only -Wall -Wno-UNUSEDPARAM $(RTL_INC) -f rtl/$$b.f --top-module azd_$${b}_top; \
	  echo "lint $$b: slang"; \
	  slang -q $(RTL_INC) -f rtl/$$b.f --top azd_$${b}_top; \
	  echo "lint $$b: iverilog -g2005"; \
	  mkdir -p $(BUILD)/lint; \
	  iverilog -g2005 $(RTL_INC) -c rtl/$$b.f -s azd_$${b}_top -o $(BUILD)/lint/$$b.vvp; \
	done; echo "lint passed"

elab:
	@set -e; mkdir -p $(BUILD)/elab; for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  yosys -q -l $(BUILD)/elab/$$b.log -p "read_slang $(RTL_INC) -f rtl/$$b.f --top azd_$${b}_top; \
	    hierarchy -check -top azd_$${b}_top; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert"; \
	done; echo "elab passed"

test:
	@python3 scripts/run_tests.py --jobs $(JOBS)

model:
	@$(MAKE) -C model

# the requirement's 500,000-cycle soak at 1e-6 with the full error model, outside CI
SOAK_CYCLES ?= 500000
soak:
	@python3 -c "import sys; sys.path.insert(0, 'scripts'); import run_tests as r; \
	  ok, log = r.compile_bench('top', r.ROOT / 'dv' / 'tb' / 'tb.f', $(JOBS)); sys.exit(0 if ok else 1)"
	@$(BUILD)/test/top/Vtb +test=top_soak +tunnel +seed=1 +soak=$(SOAK_CYCLES) +timeout=5000000 \
	  +make_target=soak +verilator+coverage+file+$(BUILD)/test/top/soak.dat \
	  | tee $(BUILD)/test/top/soak.log | grep -E "FIGURE|TEST|scoreboard"
	@grep -q "TEST PASSED" $(BUILD)/test/top/soak.log

clean:
	rm -rf $(BUILD)

# SymbiYosys proofs of dv/formal as file_task, two at a time, longest first; the formal
# include is the shipped one with the small widths of the proofs, and must follow it
FORMAL_PROOFS ?= replay_safety replay_cover lists_prove replay_halts replay_progress rowpool_prove guard_prove guard_cover lists_cover rowpool_cover
FORMAL_TIMEOUT ?= 420
FORMAL_WIDTHS := -e 's/AZD_BEAT_WORDS = 16;/AZD_BEAT_WORDS = 4;/' -e 's/AZD_POS_W = 4;/AZD_POS_W = 2;/' \
  -e 's/AZD_SEQ_W = 8;/AZD_SEQ_W = 4;/' -e 's/AZD_REPLAY_DEPTH = 256;/AZD_REPLAY_DEPTH = 16;/' \
  -e 's/AZD_POOL_ROWS = 512;/AZD_POOL_ROWS = 8;/' -e 's/AZD_POOL_ROW_W = 9;/AZD_POOL_ROW_W = 3;/'
# the list proof has its own include with two channels and a pool of two rows
FORMAL_LISTS_WIDTHS := $(subst AZD_POOL_ROWS = 8,AZD_POOL_ROWS = 2,$(subst AZD_POOL_ROW_W = 3,AZD_POOL_ROW_W = 1,$(FORMAL_WIDTHS))) \
  -e 's/AZD_SLICE_CHANNELS = 32;/AZD_SLICE_CHANNELS = 2;/' -e 's/AZD_TDEST_W = 5;/AZD_TDEST_W = 1;/'
FORMAL_RESULTS := $(FORMAL_PROOFS:%=$(BUILD)/formal/%.result)
formal:
	@sed $(FORMAL_WIDTHS) rtl/include/azd_defs.vh | cmp -s - dv/formal/include/azd_defs.vh || \
	  { echo "formal: dv/formal/include/azd_defs.vh does not follow rtl/include/azd_defs.vh"; exit 1; }
	@sed $(FORMAL_LISTS_WIDTHS) rtl/include/azd_defs.vh | cmp -s - dv/formal/lists_include/azd_defs.vh || \
	  { echo "formal: dv/formal/lists_include/azd_defs.vh does not follow rtl/include/azd_defs.vh"; exit 1; }
	@mkdir -p $(BUILD)/formal; rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -j 2 $(FORMAL_RESULTS)
	@status=0; for r in $(FORMAL_RESULTS); do cat $$r; grep -q " PASS " $$r || status=1; done; \
	  [ $$status = 0 ] && echo "formal passed" || { echo "formal failed"; exit 1; }

$(BUILD)/formal/%.result:
	@name=$*; dir=$(CURDIR)/$(BUILD)/formal/$$name; start=$$(date +%s); \
	  (cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $$dir $${name%%_*}.sby $${name#*_} > $$dir.log 2>&1); \
	  result=$$(awk '{print $$1}' $$dir/status 2>/dev/null); [ -n "$$result" ] || result=TIMEOUT; \
	  engine=$$(awk '/^\[engines\]/ {getline; print $$1 "-" $$2}' $$dir/config.sby 2>/dev/null); \
	  bound=$$(awk '$$1 == "mode" {m = $$2} $$1 == "depth" {d = $$2} \
	    END {print (m == "prove") ? (d == "" ? "unbounded" : "unbounded k=" d) : m " depth " (d == "" ? 20 : d)}' $$dir/config.sby 2>/dev/null); \
	  printf "formal %-22s %-16s %-16s %-8s %4d s\n" $${name%%_*}/$${name#*_} $$engine "$$bound" $$result \
	    $$(($$(date +%s) - start)) > $@

# one-line faults of dv/mutants.tsv, each applied to a copy and run against its test; a
# survivor's equivalence proof is run again
mutants:
	@python3 scripts/mutants.py run --jobs $(JOBS)

# line and branch coverage of rtl/ and the cover points of the test plan, merged from the data
# that every run of make test writes
COVERAGE_TARGET ?= 90
coverage:
	@python3 scripts/run_tests.py --report --target $(COVERAGE_TARGET)

# the continuous-integration set, as named in the README; make test starts first and runs beside the
# other stages, because its two top-level compiles are the longest step, and mutants get half the
# jobs; the test log is printed last so that its summary closes the log
CI_LOG := $(BUILD)/ci
ci:
	@mkdir -p $(CI_LOG); rm -f $(CI_LOG)/*; start=$$(date +%s); \
	  ( $(MAKE) --no-print-directory test > $(CI_LOG)/test.log 2>&1; echo $$? > $(CI_LOG)/test.status; \
	    echo "ci: test done at $$(($$(date +%s) - start)) s" > $(CI_LOG)/test.time ) & \
	  failed=""; for stage in lint elab formal mutants; do \
	    jobs=$(JOBS); [ $$stage = mutants ] && jobs=$$(( ($(JOBS) + 1) / 2 )); \
	    $(MAKE) --no-print-directory $$stage JOBS=$$jobs || failed="$$failed $$stage"; \
	    echo "ci: $$stage done at $$(($$(date +%s) - start)) s"; \
	  done; wait; cat $(CI_LOG)/test.time; \
	  [ "$$(cat $(CI_LOG)/test.status)" = 0 ] || failed="$$failed test"; \
	  $(MAKE) --no-print-directory coverage || failed="$$failed coverage"; \
	  echo "ci: coverage done at $$(($$(date +%s) - start)) s"; \
	  cat $(CI_LOG)/test.log; [ -z "$$failed" ] || { echo "ci failed in:$$failed"; exit 1; }

# synthesis and layout on ASAP7 through the OpenROAD flow ($(FLOW_HOME)), outside the per-landing set
SYN_TOP ?= azd_d2d_top
PNR_UNITS ?= azd_lane_tx
ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk
SYN_REPORTS = $(CURDIR)/build/syn/reports/asap7

.PHONY: synth pnr gate gate_test
synth:
	$(ORFS) DESIGN_NAME=$(SYN_TOP) NUM_CORES=4 synth
	$(ORFS) DESIGN_NAME=$(SYN_TOP) NUM_CORES=4 run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl
	@head -1 $(SYN_REPORTS)/$(SYN_TOP)/base/synth_timing.txt | grep -v "slack -"
	@tail -1 $(SYN_REPORTS)/$(SYN_TOP)/base/synth_timing.txt | grep PASS

# a unit is named alone or as unit:size, where the size picks a reduced configuration of
# syn/config.mk and the flow variant pnr_size
pnr:
	@set -e; for entry in $(PNR_UNITS); do \
	  u=$${entry%%:*}; v=pnr; [ "$$u" = "$$entry" ] || v=pnr_$${entry#*:}; \
	  $(ORFS) DESIGN_NAME=$$u FLOW_VARIANT=$$v NUM_CORES=4 finish; \
	  $(ORFS) DESIGN_NAME=$$u FLOW_VARIANT=$$v run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl; \
	  tail -1 $(SYN_REPORTS)/$$u/$$v/pnr_signoff.txt | grep -q PASS; \
	done

# gate-level checks of the synthesized C2C top (make synth SYN_TOP=azd_c2c_top) with the
# platform's cell models and the RAM models of syn/models
GATE_TOP := azd_c2c_top
GATE_NETLIST ?= $(CURDIR)/$(BUILD)/syn/results/asap7/$(GATE_TOP)/base/1_2_yosys.v
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS = $(GATE_NETLIST) $(wildcard syn/models/*.v) $(wildcard $(GATE_CELL_DIR)/*RVT*.v) \
  $(GATE_CELL_DIR)/empty.v
GATE_TEST ?= top_c2c_smoke
GATE_SEED ?= 1

# from unknown state in Icarus: reset, release, every control output known
gate:
	@test -f $(GATE_NETLIST) || { echo "TEST FAILED: no netlist $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(BUILD)/gate
	iverilog -g2012 $(RTL_INC) -s azd_gate_tb -o $(BUILD)/gate/known.vvp dv/gate/azd_gate_tb.v \
	  $(GATE_MODELS) 2> $(BUILD)/gate/known_compile.log || { cat $(BUILD)/gate/known_compile.log; exit 1; }
	vvp -n $(BUILD)/gate/known.vvp | tee $(BUILD)/gate/known.log
	@grep -q "TEST PASSED" $(BUILD)/gate/known.log && ! grep -q "TEST FAILED" $(BUILD)/gate/known.log

# one top-level test of the C2C list with the netlist in place of the top on both sides,
# through the bench variant that sees only the ports
gate_test:
	@test -f $(GATE_NETLIST) || { echo "TEST FAILED: no netlist $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(BUILD)/gate/top
	verilator --binary --assert --timing -O1 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
	  -Wno-style -Wno-SPECIFYIGN -MAKEFLAGS OPT_FAST=-O1 --top-module tb -j $(JOBS) \
	  -f dv/tb/tb_c2c_gate.f $(GATE_MODELS) -Mdir $(BUILD)/gate/top > $(BUILD)/gate/top/compile.log 2>&1 \
	  || { tail -20 $(BUILD)/gate/top/compile.log; exit 1; }
	$(BUILD)/gate/top/Vtb +test=$(GATE_TEST) +seed=$(GATE_SEED) +verilator+rand+reset+2 \
	  | tee $(BUILD)/gate/top/$(GATE_TEST).log | grep -E "TEST|scoreboard|not run"
	@grep -q "TEST PASSED" $(BUILD)/gate/top/$(GATE_TEST).log && \
	  ! grep -q "TEST FAILED" $(BUILD)/gate/top/$(GATE_TEST).log
