include tools/tools.mk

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

.PHONY: all ci lint test elab spike perf model sw tool-versions clean

all: ci

ci: lint test elab

# LINT
VERILATOR_LINT := verilator --lint-only -Wall --top-module kv_engine lint/verilator.vlt

lint:
	$(VERILATOR_LINT) -F $(RTL_LIST)
	$(VERILATOR_LINT) -F $(RTL_PNR_LIST)
	slang --quiet --top kv_engine -F $(RTL_LIST)
	slang --quiet --top kv_engine -F $(RTL_PNR_LIST)
	slang --quiet --top kv_engine -F $(RTL_LIST) -F rtl/chk/kv_chk.f

# SIMULATION
test: sw
	python3 scripts/regress.py $(TEST_LISTS) --seed $(SEED) --jobs $(JOBS) \
	  --build $(BUILD)/regress +MODE=$(MODE) +POLICY=$(POLICY)

# SYNTHESIS LINT
elab:
	mkdir -p $(BUILD)/elab
	cd $(BUILD)/elab && $(call ELAB_CMD,$(CURDIR)/$(RTL_LIST))
	cd $(BUILD)/elab && $(call ELAB_CMD,$(CURDIR)/$(RTL_PNR_LIST))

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

clean:
	rm -rf $(BUILD)
