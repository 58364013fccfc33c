SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

JOBS ?= $(shell nproc)
TOP := hnv_top
DESIGN_F := rtl/hnv.f
COMMON_F := rtl/hnv_common.f
COMMON_TOPS := hnv_fifo hnv_fifo_ram hnv_ram_sp hnv_ram_1r1w hnv_rr_arb hnv_reg_slice hnv_slot_pool
WAIVERS := rtl/lint_waivers.vlt

VERILATOR_LINT := verilator --lint-only -Wall --quiet $(WAIVERS)
SLANG := slang --quiet -Werror

# Stops the recipe when a listed input is missing, so a target never passes
# on a design that is not there.
require = for file in $(1); do \
	  test -f "$$file" || { echo "$@: $$file is missing" >&2; exit 1; }; done

.PHONY: all format lint lint-common lint-top elab test test-one coverage acceptance mutants model formal \
	synth unit-stat pnr pnr-step pnr-unit gate clean

all: lint test elab

# FORMAT
format:
	verible-verilog-format --inplace $$(find rtl dv -name '*.sv')

# LINT
lint: lint-common lint-top

lint-common:
	@$(call require,$(COMMON_F) $(WAIVERS))
	for top in $(COMMON_TOPS); do \
	  $(VERILATOR_LINT) -f $(COMMON_F) --top-module $$top; done
	$(SLANG) -f $(COMMON_F)
	$(SLANG) -D SYNTHESIS --ignore-unknown-modules -f $(COMMON_F)

lint-top:
	@$(call require,$(DESIGN_F) $(WAIVERS))
	$(VERILATOR_LINT) -f $(DESIGN_F) --top-module $(TOP)
	$(SLANG) -f $(DESIGN_F) --top $(TOP)
	$(SLANG) -D SYNTHESIS --ignore-unknown-modules -f $(DESIGN_F) --top $(TOP)

# ELABORATION
# Yosys reads the simulation view (SYNTHESIS undefined), in which every macro
# is an array of its own shape behind the same tiling logic. The macros have
# no Verilog model and their Liberty belongs to the flow, not to a clone.
# Concurrent assertions are dropped because the frontend does not read them.
ELAB_TOP ?= $(TOP)
ELAB_F ?= $(DESIGN_F)

elab:
	@$(call require,$(ELAB_F))
	mkdir -p build/elab
	TMPDIR=/tmp yosys -q -l build/elab/$(ELAB_TOP).log \
	  -p 'read_slang -U SYNTHESIS --ignore-assertions -f $(ELAB_F) --top $(ELAB_TOP)' \
	  -p 'hierarchy -check -top $(ELAB_TOP)' \
	  -p 'proc' \
	  -p 'flatten' \
	  -p 'select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr' \
	  -p 'check -assert' || \
	  { grep -iE -B2 -A6 'error|warning' build/elab/$(ELAB_TOP).log | head -60; exit 1; }
	@echo "elab: $(ELAB_TOP) has no latch, loop, undriven or multiply driven net"

# SIMULATION
test:
	python3 scripts/run_tests.py --jobs $(JOBS)

test-one:
	@test -n "$(T)" || { echo "usage: make test-one T='<test name> ...'" >&2; exit 1; }
	python3 scripts/run_tests.py --jobs $(JOBS) --only $(T)

# COVERAGE
# The tests of make test, built with line, branch and cover-point coverage.
# The instrumented build runs slower, hence the longer time-out.
coverage:
	@$(call require,dv/coverage_exclusions.txt)
	@command -v verilator_coverage >/dev/null || \
	  { echo "coverage: verilator_coverage is not installed" >&2; exit 1; }
	python3 scripts/run_tests.py --jobs $(JOBS) --coverage --timeout 1800

# ACCEPTANCE
# 200,000 random commands of the acceptance mix in ACCEPT_PARTS jobs of fixed
# seed, JOBS at a time. It runs outside CI.
ACCEPT_COMMANDS ?= 200000
ACCEPT_PARTS ?= 16

acceptance:
	python3 scripts/run_tests.py --jobs $(JOBS) --acceptance $(ACCEPT_COMMANDS) \
	  --parts $(ACCEPT_PARTS) --timeout 14400

# MUTATION
mutants:
	@$(call require,dv/mutants.tsv)
	python3 scripts/mutants.py run --jobs $(JOBS)

# MODEL CHECKING
MODELS := $(wildcard model/*.m)

model:
	@command -v rumur >/dev/null || { echo "model: rumur is not installed" >&2; exit 1; }
	@test -n "$(MODELS)" || { echo "model: no model/*.m" >&2; exit 1; }
	mkdir -p build/model
	failed=0; \
	for source in $(MODELS); do \
	  name=build/model/$$(basename $$source .m); \
	  if rumur --output $$name.c $$source && \
	     cc -O2 -mcx16 -o $$name $$name.c -lpthread && \
	     timeout 300 $$name > $$name.log 2>&1; then \
	    echo "PASS   $$source"; \
	  else \
	    echo "FAIL   $$source (see $$name.log)"; failed=1; \
	  fi; \
	done; \
	exit $$failed

# FORMAL
# sby takes the paths in [files] from its working directory, so every proof
# runs inside formal/. Anything but PASS fails, an undecided proof included.
# A PASS also needs an assertion in the prepared model, because sby passes a
# model that has none.
PROOFS := $(wildcard formal/*.sby)
FORMAL_TOOLS := sby yosys yosys-abc bitwuzla

formal:
	@for tool in $(FORMAL_TOOLS); do command -v $$tool >/dev/null || \
	  { echo "formal: $$tool is not installed" >&2; exit 1; }; done
	@test -n "$(PROOFS)" || { echo "formal: no formal/*.sby" >&2; exit 1; }
	mkdir -p build/formal
	failed=0; \
	for proof in $(PROOFS); do \
	  name=$$(basename $$proof .sby); \
	  start=$$(date +%s); \
	  status=0; \
	  (cd formal && TMPDIR=/tmp timeout 600 sby -f -d ../build/formal/$$name $$name.sby \
	    > ../build/formal/$$name.log 2>&1) || status=$$?; \
	  asserts=$$(grep -s -c '^ *cell [$$]assert ' build/formal/$$name/model/design_prep.il || true); \
	  if [ $$status -ne 0 ] || ! grep -q 'DONE (PASS, rc=0)' build/formal/$$name.log; then \
	    echo "FAIL   $$proof (see build/formal/$$name.log)"; failed=1; \
	  elif [ "$${asserts:-0}" -eq 0 ]; then \
	    echo "FAIL   $$proof has no assertion left to prove (see build/formal/$$name)"; failed=1; \
	  else \
	    echo "PASS   $$proof, $$asserts assertions ($$(( $$(date +%s) - start )) s)"; \
	  fi; \
	done; \
	exit $$failed

# SYNTHESIS AND LAYOUT
# SYN_TOP and SYN_F select a block, for example SYN_TOP=hnv_fifo_ram
# SYN_F=rtl/hnv_common.f. SYN_PARAMS sets top parameters as name value pairs.
# The queue state, the completion engine and the SQ arbiter are laid out with
# fewer queues, from the wrappers of syn/hnv_reduced.f
# (SYN_TOP=hnv_queue_state_reduced, hnv_cpl_engine_reduced or
# hnv_sq_arbiter_reduced), because SYN_PARAMS cannot carry a struct literal
# into the flow.
SYN_TOP ?= $(TOP)
SYN_F ?= $(DESIGN_F)
SYN_PARAMS ?=
empty :=
space := $(empty) $(empty)
SYN_VARIANT = $(subst $(space),_,$(strip $(SYN_TOP) $(SYN_PARAMS)))
FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(CURDIR)/build/syn FLOW_VARIANT=$(SYN_VARIANT) \
	SYN_TOP=$(SYN_TOP) SYN_F=$(SYN_F) SYN_PARAMS='$(SYN_PARAMS)'

synth:
	@test -n "$${FLOW_HOME:-}" -a -f "$${FLOW_HOME:-}/Makefile" || \
	  { echo "synth: FLOW_HOME does not point to the OpenROAD flow" >&2; exit 1; }
	@$(call require,$(SYN_F) syn/config.mk syn/constraints.sdc)
	$(FLOW) synth
	$(FLOW) run RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=1_timing
	@log=build/syn/logs/asap7/hnv/$(SYN_VARIANT)/1_timing.log; \
	grep -q '^synth_timing: done' $$log || { echo "synth: timing did not finish, see $$log" >&2; exit 1; }; \
	! grep -q 'STA-1140' $$log || { echo "synth: a Liberty file was refused, see $$log" >&2; exit 1; }; \
	grep '^synth_timing: .* slack' $$log; \
	awk '/^synth_timing: .* setup slack/ { seen = 1; if ($$NF !~ /^[0-9]+(\.[0-9]+)?$$/) bad = 1 } \
	  END { exit !(seen && !bad) }' $$log || \
	  { echo "synth: setup slack missing, negative or not a number (INF when no path is timed)" >&2; exit 1; }

# Cells, flops and macros per unit of hnv_top, stopped before technology
# mapping, so the cells are generic gates. Flops are mapped and exact.
unit-stat:
	@test -n "$${FLOW_HOME:-}" || { echo "unit-stat: FLOW_HOME is not set" >&2; exit 1; }
	@$(call require,$(SYN_F) syn/unit_stat.tcl syn/keep_units.tcl)
	mkdir -p build/syn
	DESIGN_NAME=$(SYN_TOP) SYN_F=$(SYN_F) HNV_ROOT=$(CURDIR) \
	  HNV_STAT=$(CURDIR)/build/syn/unit_stat.txt TMPDIR=/tmp \
	  yosys -q -l build/syn/unit_stat.log -c syn/unit_stat.tcl
	python3 syn/unit_table.py build/syn/unit_stat.txt

# make pnr lays out every unit of hnv_top alone (the whole block is past the
# 40,000 cells of the requirements), the three per-queue units at 33 queues
# through the wrappers of syn/hnv_reduced.f. scripts/pnr_units.py runs the
# units side by side within a memory budget, checks each with pnr-unit, runs
# its gate-level bench on the routed netlist, and fails when any unit fails.
# The whole-block netlist of make synth then runs GATE_TOP_TESTS (make gate
# SYN_TOP=hnv_top). make pnr SYN_TOP=<unit> (or PNR_UNITS=...) lays out the
# units named and skips the whole-block netlist.
PNR_ALL_UNITS := hnv_recovery hnv_host_port hnv_regs hnv_dispatch hnv_irq_coalesce \
	hnv_cmd_parser hnv_fw_queue hnv_seg_walk hnv_sq_fetch hnv_sq_arbiter_reduced \
	hnv_cpl_engine_reduced hnv_queue_state_reduced hnv_dma_c2h hnv_dma_h2c \
	hnv_desc_fetch hnv_ctx_table
PNR_UNITS ?= $(if $(filter command line,$(origin SYN_TOP)),$(SYN_TOP),$(PNR_ALL_UNITS))
PNR_FULL = $(if $(filter-out $(PNR_UNITS),$(PNR_ALL_UNITS)),,yes)
PNR_JOBS ?= 3
PNR_CORES ?= 2
PNR_ROUTE_CORES ?= $(shell nproc)
PNR_MEM_GB ?= 0

pnr:
	@test -n "$${FLOW_HOME:-}" -a -f "$${FLOW_HOME:-}/Makefile" || \
	  { echo "pnr: FLOW_HOME does not point to the OpenROAD flow" >&2; exit 1; }
	@$(call require,rtl/hnv.f syn/hnv_reduced.f syn/config.mk syn/constraints.sdc)
	status=0; \
	python3 scripts/pnr_units.py $(PNR_UNITS) \
	  $(if $(PNR_FULL),--all) \
	  --jobs $(PNR_JOBS) --cores $(PNR_CORES) --route-cores $(PNR_ROUTE_CORES) --mem-gb $(PNR_MEM_GB) || status=1; \
	if [ -n "$(PNR_FULL)" ]; then \
	  $(MAKE) --no-print-directory gate SYN_TOP=$(TOP) SYN_F=$(DESIGN_F) || status=1; \
	fi; \
	exit $$status

# One unit of SYN_TOP and SYN_F, to the step PNR_STEP of the flow
pnr-step:
	@test -n "$(PNR_STEP)" || { echo "pnr-step: PNR_STEP is not set" >&2; exit 1; }
	$(FLOW) $(PNR_STEP)

# One unit of SYN_TOP and SYN_F to the final report, timed at both corners
# with the extracted parasitics and checked by scripts/check_pnr.py
pnr-unit:
	@test -n "$${FLOW_HOME:-}" -a -f "$${FLOW_HOME:-}/Makefile" || \
	  { echo "pnr: FLOW_HOME does not point to the OpenROAD flow" >&2; exit 1; }
	@$(call require,$(SYN_F) syn/config.mk syn/constraints.sdc)
	$(FLOW) finish
	$(FLOW) run RUN_SCRIPT=$(CURDIR)/syn/final_timing.tcl RUN_LOG_NAME_STEM=6_timing
	@grep '^final_timing: .* slack' build/syn/logs/asap7/hnv/$(SYN_VARIANT)/6_timing.log
	python3 scripts/check_pnr.py build/syn/logs/asap7/hnv/$(SYN_VARIANT)

# GATE-LEVEL SIMULATION
# Icarus runs dv/gate/tb_gate_<name>.sv for each unit of GATE_UNITS on the
# netlist that make synth wrote for it, after the macro models have been
# compared with the RAM tile. Verilator then runs the same bench on the RTL
# of SYN_F, which must end on the same cycle. GATE_WORK and GATE_STAGE select
# another flow work area and stage, for example the routed 6_final of a
# layout, and GATE_NETLIST names the netlist of a single unit. For hnv_top
# the Icarus bench checks reset alone, and the top-level tests of
# GATE_TOP_TESTS then run in Verilator on one build of the same netlist, with
# its cells replaced by their Liberty functions, and on the RTL, and must end
# on the same cycle. The wrappers of syn/hnv_reduced.f have testbenches of
# their own (hnv_queue_state_reduced, hnv_cpl_engine_reduced and
# hnv_sq_arbiter_reduced) and run with SYN_F=syn/hnv_reduced.f.
GATE_UNITS ?= $(SYN_TOP)
GATE_WORK ?= build/syn
GATE_STAGE ?= 1_2_yosys
GATE_NETLIST ?=
GATE_DIR = $(if $(SYN_PARAMS),$(SYN_VARIANT),$$unit)

# PRP list, SGL, host errors, disable, reset, deletion, SQE fetch error,
# firmware transfers, coalescing and a full CQ, each under 65,000 cycles
GATE_TOP_TESTS ?= top_qd1_prp_list top_sgl top_errors_directed top_disable_late_b \
	top_reset_stale_tag top_delete_sq_in_flight top_sqe_fetch_error top_fw_routed_list \
	top_shared_vectors top_cq_full

gate:
	@test -n "$${FLOW_HOME:-}" || { echo "gate: FLOW_HOME is not set" >&2; exit 1; }
	@test -z "$(GATE_NETLIST)" -o $(words $(GATE_UNITS)) -eq 1 || \
	  { echo "gate: GATE_NETLIST goes with one unit" >&2; exit 1; }
	python3 scripts/gate_sim.py ram_models --rtl rtl/common/hnv_ram_tile.sv
	failed=0; \
	for unit in $(GATE_UNITS); do \
	  netlist=$(if $(GATE_NETLIST),$(GATE_NETLIST),$(GATE_WORK)/results/asap7/hnv/$(GATE_DIR)/$(GATE_STAGE).v); \
	  python3 scripts/gate_sim.py $$unit $$netlist --rtl-list $(SYN_F) \
	    --top-tests $(GATE_TOP_TESTS) || failed=1; \
	done; \
	exit $$failed

clean:
	rm -rf build
