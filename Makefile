# The includes hold targets, so the default goal is named here.
.DEFAULT_GOAL := all

include tools/tools.mk
include tools/impl.mk

MODE    ?= smt1
POLICY  ?= rr
SEED    ?= 1
JOBS    ?= $(shell nproc)
NPROC   := $(shell nproc)
BUILD   := build

RTL_LIST     := rtl/kv_engine.f
RTL_PNR_LIST := rtl/kv_engine_pnr.f
TEST_LISTS   := dv/tests/unit.list dv/tests/top.list

export KV_SIM          = $(SIM_CMD)
export KV_SEED_OPT     = $(SIM_SEED_OPT)
export KV_TOP_OPT      = $(SIM_TOP_OPT)
export KV_FILES_OPT    = $(SIM_FILES_OPT)
export KV_DEFINE_OPT   = $(SIM_DEFINE_OPT)
export KV_ELAB_OPT     = $(SIM_ELAB_OPT)
export KV_RANDOM_INIT  = $(call SIM_RANDOM_INIT,{seed},{module})

.PHONY: all ci lint format test elab spike spike-all perf model formal formal-induction formal-deep mutants coverage gls sw tool-versions tools-present clean

all: ci

ci: lint test spike-all elab formal mutants coverage

# LINT
VERILATOR_LINT := verilator --lint-only -Wall --top-module kv_engine lint/verilator.vlt

lint:
	$(VERILATOR_LINT) -F $(RTL_LIST)
	$(VERILATOR_LINT) -F $(RTL_PNR_LIST)
	slang --quiet --top kv_engine -F $(RTL_LIST)
	slang --quiet --top kv_engine -F $(RTL_PNR_LIST)
	slang --quiet --top kv_engine -F $(RTL_LIST) -F rtl/chk/kv_chk.f

# FORMAT (outside CI)
format:
	verible-verilog-format --flagfile=lint/verible.flags --inplace rtl/*.sv rtl/chk/*.sv

# SIMULATION
# ONLY picks the tests whose names hold it, for a run during development.
ONLY ?=

test: sw
	python3 scripts/regress.py $(TEST_LISTS) --seed $(SEED) --jobs $(JOBS) --only "$(ONLY)" \
	  --build $(BUILD)/regress +MODE=$(MODE) +POLICY=$(POLICY)

# TARGET MEASUREMENTS
MISS      ?= 0
PERF_ONLY ?=

perf: sw
	python3 scripts/regress.py dv/tests/perf.list --seed $(SEED) --jobs $(JOBS) \
	  --build $(BUILD)/perf --only "$(PERF_ONLY)" --timeout 3600 \
	  +MODE=$(MODE) +POLICY=$(POLICY) +MISS_PCT=$(MISS); status=$$?; \
	for log in $(BUILD)/perf/*/sim.log; do \
	  echo "== $$log"; grep -h '^perf:\|^target:\|^events:' $$log; \
	done; exit $$status

# COMMIT LOG AGAINST THE REFERENCE SIMULATOR
THREADS ?= 1
PROG    ?= sw/qsort.elf
SPIKE_NAME = $(basename $(notdir $(PROG)))
SPIKE_MODE = $(if $(filter 4,$(THREADS)),smt4,$(if $(filter 2,$(THREADS)),smt2,smt1))
SPIKE_DIR  = $(BUILD)/spike/$(SPIKE_NAME)_$(THREADS)

spike: sw
	mkdir -p $(SPIKE_DIR)
	qemu-riscv64 -one-insn-per-tb -d cpu,fpu -D $(SPIKE_DIR)/emulator.log \
	  $(BUILD)/sw/$(SPIKE_NAME).elf
	cd $(SPIKE_DIR) && $(SIM_CMD) $(SIM_FILES_OPT) $(CURDIR)/rtl/kv_engine.f \
	  $(SIM_FILES_OPT) $(CURDIR)/rtl/chk/kv_chk.f $(SIM_FILES_OPT) $(CURDIR)/dv/tb/tb.f \
	  $(SIM_TOP_OPT) tb $(SIM_SEED_OPT) $(SEED) +TEST=spike \
	  +PROG=$(abspath $(BUILD))/sw/$(SPIKE_NAME).hex \
	  +MODE=$(SPIKE_MODE) +POLICY=$(POLICY) +COMMITLOG=engine_ +WATCHDOG=400000 > sim.log
	for t in $$(seq 0 $$(($(THREADS)-1))); do \
	  python3 scripts/commitlog.py $(SPIKE_DIR)/engine_$$t.log $(SPIKE_DIR)/emulator.log || exit 1; \
	done

# Every program on one thread and on four, as the CI runs them
spike-all: sw
	$(MAKE) -j $(JOBS) spike-qsort-1 spike-intmix-1 spike-fpmix-1 spike-qsort-4 spike-intmix-4 spike-fpmix-4

spike-%: sw
	$(MAKE) spike PROG=sw/$(word 1,$(subst -, ,$*)).elf THREADS=$(word 2,$(subst -, ,$*))

# SYNTHESIS LINT
elab:
	mkdir -p $(BUILD)/elab
	cd $(BUILD)/elab && $(call ELAB_CMD,$(CURDIR)/$(RTL_LIST))
	cd $(BUILD)/elab && $(call ELAB_CMD,$(CURDIR)/$(RTL_PNR_LIST))

# GATE-LEVEL SIMULATION (outside CI)
# The synthesized netlist of the reduced build with the PDK's cell models,
# every flop starting unknown: the reset check, then one top-level test.
GLS_NETLIST ?= $(CURDIR)/build/impl/pnr/synth/kv_engine.v
GLS_TEST    ?= tb_qsort
GLS_CELLS   := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_SOURCES  = $(SIM_DEFINE_OPT)KV_CFG_PNR $(SIM_GATE_OPT) $(CURDIR)/rtl/kv_pkg.sv \
               $(GLS_NETLIST) $(GLS_CELLS)
GLS_ARGS     = $(wordlist 4,100,$(shell grep '^$(GLS_TEST) ' dv/tests/top.list))

gls: sw
	test -s $(GLS_NETLIST)
	mkdir -p $(BUILD)/gls/xstart $(BUILD)/gls/$(GLS_TEST)
	cd $(BUILD)/gls/xstart && $(SIM_CMD) $(GLS_SOURCES) $(CURDIR)/dv/gls/tb_xstart.sv \
	  $(SIM_TOP_OPT) tb_xstart $(SIM_SEED_OPT) $(SEED) > sim.log 2>&1; status=$$?; \
	  tail -3 sim.log; [ $$status = 0 ] && grep -q '^TEST PASSED tb_xstart' sim.log
	cd $(BUILD)/gls/$(GLS_TEST) && $(SIM_CMD) $(GLS_SOURCES) $(SIM_FILES_OPT) $(CURDIR)/dv/tb/tb.f \
	  $(SIM_TOP_OPT) tb $(SIM_SEED_OPT) $(SEED) $(GLS_ARGS) > sim.log 2>&1; status=$$?; \
	  tail -3 sim.log; [ $$status = 0 ] && grep -q '^TEST PASSED $(GLS_TEST)' sim.log

# PROGRAMS
RISCV_PREFIX ?= riscv64-unknown-elf-
SW_CFLAGS := -march=rv64imfd -mabi=lp64d -O2 -ffp-contract=off -fno-tree-loop-distribute-patterns -static -nostdlib \
             -nostartfiles -fno-builtin -ffreestanding -Wl,--no-warn-rwx-segments
SW_PROGRAMS := $(basename $(notdir $(wildcard sw/*.c)))
SW_ELFS := $(addprefix $(BUILD)/sw/,$(addsuffix .elf,$(SW_PROGRAMS)))
SW_HEXES := $(SW_ELFS:.elf=.hex)

sw: $(SW_ELFS) $(SW_HEXES)

$(BUILD)/sw/%.elf: sw/%.c sw/crt0.S sw/link.ld
	mkdir -p $(dir $@)
	$(RISCV_PREFIX)gcc $(SW_CFLAGS) -T sw/link.ld -o $@ sw/crt0.S $<

$(BUILD)/sw/%.hex: $(BUILD)/sw/%.elf
	$(RISCV_PREFIX)objcopy -O verilog --verilog-data-width=8 $< $@

# FORMAL PROOFS
# FORMAL_JOBS tasks run at a time, each one solver process. The induction
# task takes two (base case and step), so it runs alone, apart from CI,
# because its step has not closed (make formal-induction).
FORMAL_TASKS := classes names classes_narrow names_narrow names_narrow_quiet reach reach_narrow
FORMAL_JOBS  := 2
FORMAL_DIR   := $(abspath $(BUILD))/formal

formal-induction:
	$(MAKE) formal FORMAL_TASKS=prove FORMAL_JOBS=1

# One cycle deeper than CI for the first invariant, kept out of CI for time
formal-deep:
	$(MAKE) formal FORMAL_TASKS=classes_narrow_deep

formal:
	mkdir -p $(FORMAL_DIR)
	cd $(FORMAL_DIR) && rm -f $(addsuffix .rc,$(FORMAL_TASKS)) $(addsuffix .log,$(FORMAL_TASKS))
	echo $(FORMAL_TASKS) | tr ' ' '\n' | xargs -P $(FORMAL_JOBS) -I {} sh -c \
	  'cd formal && sby -f kv_rename_inv.sby {} -d $(FORMAL_DIR)/{} \
	   > $(FORMAL_DIR)/{}.log 2>&1; echo $$? > $(FORMAL_DIR)/{}.rc'
	status=0; \
	for task in $(FORMAL_TASKS); do \
	  rc=$$(cat $(FORMAL_DIR)/$$task.rc 2>/dev/null || echo missing); \
	  tail -n 1 $(FORMAL_DIR)/$$task.log; \
	  grep -h 'summary: engine_0\|summary: Elapsed' $(FORMAL_DIR)/$$task.log; \
	  if [ "$$rc" != 0 ] || ! tail -n 1 $(FORMAL_DIR)/$$task.log | grep -q 'DONE (PASS'; then \
	    echo "formal task $$task did not pass (status $$rc)"; status=1; \
	  fi; \
	done; exit $$status

# COVERAGE
COVERAGE_ONLY       ?= ^tb_
COVERAGE_BUILD_JOBS ?= $(NPROC)

coverage: sw
	python3 scripts/coverage.py $(TEST_LISTS) --only '$(COVERAGE_ONLY)' --seed $(SEED) \
	  --jobs $(JOBS) --build-jobs $(COVERAGE_BUILD_JOBS) --build $(BUILD)/cov \
	  +MODE=$(MODE) +POLICY=$(POLICY)

# MUTANTS
# ROWS picks rows by id (M24,M56), for a run during development.
ROWS ?=

mutants: export KV_PROVE = $(MUTANT_PROOF_CMD)
mutants:
	python3 scripts/mutants.py run $(TEST_LISTS) --seed $(SEED) --jobs $(JOBS) --rows "$(ROWS)"

# PROTOCOL MODELS (outside CI)
MODELS := replay_pipe replay_msg
model_replay_pipe_OPTS := --deadlock-detection off
model_replay_msg_OPTS := --deadlock-detection stuck

model: $(addprefix $(BUILD)/model/,$(MODELS))
	for name in $(MODELS); do $(BUILD)/model/$$name || exit 1; done

$(BUILD)/model/%: model/%.m
	mkdir -p $(dir $@)
	rumur $(model_$*_OPTS) $< -o $@.c
	cc -O2 -mcx16 -o $@ $@.c -lpthread

tool-versions:
	$(TOOL_VERSIONS)

# Every command the CI targets call must be installed.
CI_COMMANDS := $(TOOL_COMMANDS) verilator slang sby yosys python3 \
               $(RISCV_PREFIX)gcc qemu-riscv64

tools-present:
	@for tool in $(CI_COMMANDS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

clean:
	rm -rf $(BUILD)
